// Return of the reserve after a delete whose new array was granted from it.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_restore
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // COMMAND
  input logic        start_i,       // commit answer of a delete whose copy came from the reserve
  // Only the old array and the request of the removal are read
  /* verilator lint_off UNUSEDSIGNAL */
  input array_edit_t rem_i,
  input alloc_rsp_t  rem_ptr_i,     // the block taken from the reserve
  /* verilator lint_on UNUSEDSIGNAL */
  input upd_req_t    anchor_i,      // commit write rebuilt with the old base
  input logic        alloc_idle_i,
  input logic        free_busy_i,   // the engine's free register still holds a free

  // CONTROL
  output logic       busy_o,
  output logic       rebase_o,  // the build shows the commit write with the old base
  output alloc_rsp_t old_ptr_o,

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  upd_rsp_t bus_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // ARRAY COPIER
  output logic      copy_valid_o,
  input  logic      copy_ready_i,
  output copy_req_t copy_req_o,
  input  logic      copy_done_i,

  // FREES
  output logic      free_valid_o,
  input  logic      free_take_i,
  output free_req_t free_req_o
);

  localparam int unsigned SpacingW = 6;

  typedef enum logic [3:0] {
    RsIdle,
    RsSpacing,
    RsCopy,
    RsCopyDone,
    RsWrite,
    RsWriteAnswer,
    RsFreeBlock,
    RsFreeTail,
    RsFreeWait,
    RsIdleWait
  } restore_state_e;

  restore_state_e state_q, state_d;
  logic      [SpacingW-1:0] spacing_q;
  logic                     bus_valid_q;
  upd_req_t                 bus_req_q;
  logic                     copy_valid_q;

  // BLOCKS
  logic                     is_result;
  logic      [  CountW-1:0] kept;  // elements of the new array
  logic                     has_tail;
  free_req_t                reserve_block;
  free_req_t                old_tail;

  assign is_result = rem_i.req.mem == MEM_RESULT;
  assign kept = rem_i.count - 1'b1;

  // A result array only gives back a pair when it held an odd number of entries
  assign has_tail = !is_result || rem_i.count[0];

  // The old array takes the reservation back, and its last element keeps its own share
  assign reserve_block = block(
      rem_i.req.mem, rem_ptr_i.stage, rem_ptr_i.addr, rem_i.req.size, rem_i.req.resv
  );
  assign old_tail = block(
      rem_i.req.mem,
      rem_ptr_i.stage,
      rem_i.src + AllocAddrW'(scale(
          kept, rem_i.elem
      )),
      AllocSizeW'(rem_i.elem),
      (rem_i.req.resv != '0) ? ResvW'(rem_i.elem) : '0
  );

  assign old_ptr_o = '{
      from_reserve: 1'b0,
      admitted: 1'b1,
      ok: 1'b1,
      stage: rem_ptr_i.stage,
      addr: rem_i.src
  };

  // ANSWERS
  logic rsp_write;

  assign rsp_write = bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcEngine) && bus_rsp_i.write;

  // SEQUENCE
  always_comb begin
    state_d      = state_q;
    rebase_o     = 1'b0;
    free_valid_o = 1'b0;
    free_req_o   = reserve_block;

    unique case (state_q)
      RsIdle: begin
        if (start_i) begin
          state_d = RsSpacing;
        end
      end

      // The old array may still be read until one lookup latency after the commit
      RsSpacing: begin
        if (spacing_q >= SpacingW'(LookupLatency)) begin
          state_d = RsCopy;
        end
      end

      RsCopy: begin
        if (copy_valid_q && copy_ready_i) begin
          state_d = RsCopyDone;
        end
      end

      RsCopyDone: begin
        if (copy_done_i) begin
          rebase_o = 1'b1;
          state_d  = RsWrite;
        end
      end

      RsWrite: begin
        if (bus_req_ready_i) begin
          state_d = RsWriteAnswer;
        end
      end

      RsWriteAnswer: begin
        if (rsp_write) begin
          state_d = RsFreeBlock;
        end
      end

      RsFreeBlock: begin
        free_valid_o = 1'b1;
        if (free_take_i) begin
          state_d = has_tail ? RsFreeTail : RsFreeWait;
        end
      end

      RsFreeTail: begin
        free_valid_o = 1'b1;
        free_req_o   = old_tail;
        if (free_take_i) begin
          state_d = RsFreeWait;
        end
      end

      // The reclamation queue shows the frees one cycle after it takes them
      RsFreeWait: begin
        if (!free_busy_i) begin
          state_d = RsIdleWait;
        end
      end

      RsIdleWait: begin
        if (alloc_idle_i) begin
          state_d = RsIdle;
        end
      end

      default: begin
        state_d = RsIdle;
      end
    endcase
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RsIdle;
      spacing_q    <= '0;
      bus_valid_q  <= 1'b0;
      copy_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (start_i) begin
        spacing_q <= SpacingW'(1);
      end else if (spacing_q < SpacingW'(LookupLatency)) begin
        spacing_q <= spacing_q + 1'b1;
      end

      if (state_q == RsSpacing && state_d == RsCopy) begin
        copy_valid_q <= 1'b1;
      end else if (copy_ready_i) begin
        copy_valid_q <= 1'b0;
      end

      if (rebase_o) begin
        bus_valid_q <= 1'b1;
      end else if (bus_req_ready_i) begin
        bus_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rebase_o) begin
      bus_req_q <= anchor_i;
    end
  end

  // OUTPUTS
  assign busy_o = (state_q != RsIdle);
  assign bus_req_valid_o = bus_valid_q;
  assign bus_req_o = bus_req_q;
  assign copy_valid_o = copy_valid_q;
  assign copy_req_o = '{
          mem: rem_i.req.mem,
          stage: rem_ptr_i.stage,
          src_stage: rem_ptr_i.stage,
          src_addr: rem_ptr_i.addr,
          dst_addr: rem_i.src,
          count: kept,
          elem_size: rem_i.elem,
          edit: EDIT_NONE,
          edit_index: '0,
          insert_data: '0
      };

  // ASSERTIONS
  `PYS_ASSERT(start_idle_a, start_i |-> (state_q == RsIdle), clk_i, rst_ni)
  `PYS_ASSERT(copy_hold_a, (copy_valid_o && !copy_ready_i) |=> copy_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(bus_hold_a, (bus_req_valid_o && !bus_req_ready_i) |=> (bus_req_valid_o && $stable
                          (bus_req_o)), clk_i, rst_ni)
  `PYS_ASSERT(copy_after_spacing_a, copy_valid_o |-> (spacing_q >= SpacingW'(LookupLatency)),
              clk_i, rst_ni)
  `PYS_ASSERT(done_expected_a, (busy_o && copy_done_i) |-> (state_q == RsCopyDone), clk_i, rst_ni)
  `PYS_ASSERT(write_alone_a, bus_req_valid_o |-> (state_q == RsWrite), clk_i, rst_ni)
  `PYS_ASSERT(middle_removal_a, start_i |-> (rem_i.count >= CountW'(2)) && rem_i.need, clk_i,
              rst_ni)
  `PYS_ASSERT(old_base_rewritten_a, rebase_o |-> anchor_i.write && (anchor_i.src == UpdSrcEngine),
              clk_i, rst_ni)
  `PYS_COVER(restore_c, (state_q == RsIdleWait) && alloc_idle_i, clk_i, rst_ni)
  `PYS_COVER(result_tail_c, (state_q == RsFreeTail) && is_result, clk_i, rst_ni)

endmodule
