// Reclamation queue that holds deferred frees for one pipeline latency.
`include "pys_lpm_assert.svh"

module pys_lpm_reclaim
  import pys_lpm_pkg::*;
#(
  parameter int unsigned Depth = 32,
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned QueueLevelW = PtrW + 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // FREES FROM THE ENGINE
  input  logic              free_valid_i,
  output logic              free_ready_o,
  input  free_req_t         free_req_i,

  // FREES TO THE BUDDY ENGINE
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output free_req_t         out_req_o,

  output logic              empty_o
);

  localparam int unsigned AgeW = 7;  // one lap must be longer than LookupLatency
  localparam logic [AgeW-1:0] RipeAge = AgeW'(LookupLatency);
  localparam logic [QueueLevelW-1:0] FullLevel = QueueLevelW'(Depth);

  if ((Depth & (Depth - 1)) != 0 || Depth < 2) begin : gen_depth_check
    $error("pys_lpm_reclaim Depth must be a power of two of at least 2");
  end

  logic      open_q;  // clear in reset so that no free is taken

  // IMMEDIATE SLOT
  logic      immediate_valid_q;
  free_req_t immediate_req_q;

  // DEFERRED QUEUE
  free_req_t            entry_q [Depth];
  logic [AgeW-1:0]      stamp_q [Depth];
  logic [Depth-1:0]     ripe_q;
  logic [PtrW-1:0]      write_ptr_q;
  logic [PtrW-1:0]      read_ptr_q;
  logic [QueueLevelW-1:0] level_q;
  logic [AgeW-1:0]      timer_q;

  logic push_deferred;
  logic push_immediate;
  logic pop_deferred;
  logic pop_immediate;
  logic head_ripe;

  // HANDSHAKES
  assign free_ready_o = open_q && (free_req_i.deferred ? (level_q != FullLevel) : !immediate_valid_q);
  assign push_deferred = free_valid_i && free_ready_o && free_req_i.deferred;
  assign push_immediate = free_valid_i && free_ready_o && !free_req_i.deferred;

  // Immediate frees were never published, so they overtake the deferred ones.
  assign head_ripe = (level_q != '0) && ripe_q[read_ptr_q];
  assign out_valid_o = immediate_valid_q || head_ripe;
  assign out_req_o = immediate_valid_q ? immediate_req_q : entry_q[read_ptr_q];
  assign pop_immediate = out_ready_i && immediate_valid_q;
  assign pop_deferred = out_ready_i && !immediate_valid_q && head_ripe;

  assign empty_o = !immediate_valid_q && (level_q == '0);

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      immediate_valid_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
      timer_q <= '0;
      ripe_q <= '0;
    end else begin
      open_q <= 1'b1;
      timer_q <= timer_q + 1'b1;

      if (push_immediate) begin
        immediate_valid_q <= 1'b1;
      end else if (pop_immediate) begin
        immediate_valid_q <= 1'b0;
      end

      if (push_deferred) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_deferred) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_deferred && !pop_deferred) begin
        level_q <= level_q + 1'b1;
      end else if (pop_deferred && !push_deferred) begin
        level_q <= level_q - 1'b1;
      end

      // The age passes RipeAge exactly once per lap, and ripe stays set after.
      for (int unsigned i = 0; i < Depth; i++) begin
        if (push_deferred && (PtrW'(i) == write_ptr_q)) begin
          ripe_q[i] <= 1'b0;
        end else if (AgeW'(timer_q - stamp_q[i]) == RipeAge) begin
          ripe_q[i] <= 1'b1;
        end
      end
    end
  end

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    if (push_immediate) begin
      immediate_req_q <= free_req_i;
    end
    if (push_deferred) begin
      entry_q[write_ptr_q] <= free_req_i;
      stamp_q[write_ptr_q] <= timer_q;
    end
  end

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // Units or entries waiting here for one memory (0 to 19 banks, 20 results)
  function automatic int unsigned held(input int unsigned memory);
    int unsigned total;
    // verilator lint_off UNUSEDSIGNAL
    free_req_t   req;  // only the memory, bank and size count here
    // verilator lint_on UNUSEDSIGNAL
    total = 0;
    for (int unsigned i = 0; i <= Depth; i++) begin
      if (i == Depth) begin
        req = immediate_req_q;
        if (!immediate_valid_q) begin
          continue;
        end
      end else begin
        if (i >= 32'(level_q)) begin
          continue;
        end
        req = entry_q[PtrW'(32'(read_ptr_q) + i)];
      end
      if (req.mem == MEM_RESULT && memory == NumStages) begin
        total += 32'(req.size) + 32'(req.size[0]);
      end else if (req.mem == MEM_BANK && memory == 32'(req.stage)) begin
        total += 32'(req.size);
      end
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(in_known_a, !$isunknown(free_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(in_stable_a, free_valid_i && !free_ready_o |=> $stable(free_req_i), clk_i, rst_ni)
  `PYS_ASSERT(in_hold_a, free_valid_i && !free_ready_o |=> free_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(level_range_a, level_q <= FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_overflow_a, push_deferred |-> level_q != FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_underflow_a, pop_deferred |-> level_q != '0, clk_i, rst_ni)
  `PYS_COVER(full_c, level_q == FullLevel, clk_i, rst_ni)

endmodule
