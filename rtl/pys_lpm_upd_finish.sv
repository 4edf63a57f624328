// Completion and block frees of the update engine after a commit or a refused allocation.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_finish
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // ENGINE VIEW
  input upd_state_e                     state_i,
  // Only the status, frees and path bounds of the plan are read
  /* verilator lint_off UNUSEDSIGNAL */
  input plan_t                          plan_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input node_ptr_t  [    MaxLevels-1:0] path_ptr_i,
  input free_req_t  [AllocLogDepth-1:0] log_i,
  input logic       [      LogIdxW-1:0] log_count_i,
  input family_e                        family_i,
  input logic       [              4:0] leaf_units_i,
  input logic       [     VersionW-1:0] version_i,
  input logic       [         TagW-1:0] tag_i,
  input logic                           cpl_done_i,           // completion already taken
  input logic       [  ShrinkFrees-1:0] shrink_free_valid_i,  // arrays of a shrink or a move
  input free_req_t  [  ShrinkFrees-1:0] shrink_free_i,
  input logic                           keep_old_i,           // a restore reuses the old array
  input logic                           extra_valid_i,        // frees of a restore
  input free_req_t                      extra_i,

  // SEQUENCING
  input  logic start_frees_i,  // free what the commit unlinked
  input  logic skip_frees_i,   // complete without frees
  input  logic fail_start_i,   // give back the blocks taken so far
  output logic frees_done_o,
  output logic fail_done_o,
  output logic extra_take_o,
  output logic cpl_take_o,

  // BLOCK GIVEN BACK DURING ALLOCATION
  input  logic      giveback_valid_i,
  input  free_req_t giveback_i,
  output logic      giveback_take_o,

  // ALLOCATOR
  output logic      free_valid_o,
  input  logic      free_ready_i,
  output free_req_t free_req_o,

  // COMPLETIONS
  output logic cpl_valid_o,
  input  logic cpl_ready_i,
  output cpl_t cpl_o
);

  // REGISTERS
  logic      [FreeSlotW-1:0] free_slot_q;
  logic      [     LevelW:0] free_level_q;
  logic      [  LogIdxW-1:0] free_index_q;
  logic                      free_valid_q;
  free_req_t                 free_req_q;
  logic                      cpl_valid_q;
  cpl_t                      cpl_q;

  // FREES AFTER A COMMIT
  localparam logic [FreeSlotW-1:0] SlotsDone = FreeSlotW'(FixedFrees + ShrinkFrees);

  logic [3:0] shrink_slot;

  assign shrink_slot = 4'(free_slot_q - FreeSlotW'(FixedFrees));

  logic      finish_free_valid;
  free_req_t finish_free;
  logic      path_left;

  assign path_left = plan_i.path_free && (free_level_q <= {1'b0, plan_i.path_hi});

  // The array that a restore copies back into is freed only in part, by the restore
  logic old_array;

  assign old_array = keep_old_i && (free_slot_q < FreeSlotW'(FixedFrees))
                  && (plan_i.fix[free_slot_q[1:0]].mem == plan_i.rem.req.mem)
                  && (plan_i.fix[free_slot_q[1:0]].stage == plan_i.rem.req.stage_lo)
                  && (plan_i.fix[free_slot_q[1:0]].addr == plan_i.rem.src);

  always_comb begin
    node_ptr_t ptr;
    ptr               = path_ptr_i[free_level_q[LevelW-1:0]];
    finish_free_valid = 1'b0;
    finish_free       = plan_i.fix[0];
    if (free_slot_q < FreeSlotW'(FixedFrees)) begin
      finish_free_valid = plan_i.fix_valid[free_slot_q[1:0]] && !old_array;
      finish_free       = plan_i.fix[free_slot_q[1:0]];
    end else if (free_slot_q < SlotsDone) begin
      finish_free_valid = shrink_free_valid_i[shrink_slot];
      finish_free       = shrink_free_i[shrink_slot];
    end else begin
      finish_free_valid = path_left;
      finish_free = block(MEM_BANK, ptr.stage, AllocAddrW'(ptr.addr),
                          AllocSizeW'(code_units(ptr.code, leaf_units_i)));
      // A level-0 node stands alone, and every deeper node is an element of an internal array
      if (free_level_q == '0) begin
        finish_free.resv = (ptr.code == CODE_LIST) ? ResvW'(RootListResv) : '0;
      end else begin
        finish_free.resv = array_resv(family_i, ptr.code, finish_free.size);
      end
    end
  end

  // FREE SELECT
  logic      free_free;
  logic      free_take;
  logic      free_load;
  logic      extra_load;
  logic      giveback_load;
  free_req_t free_next;
  logic      cpl_take;

  assign free_take = free_valid_q && free_ready_i;
  assign free_free = !free_valid_q || free_ready_i;
  assign cpl_take  = cpl_valid_q && cpl_ready_i;

  always_comb begin
    free_load = 1'b0;
    free_next = finish_free;
    if (extra_load) begin
      free_load = 1'b1;
      free_next = extra_i;
    end else if (giveback_load) begin
      free_load = 1'b1;
      free_next = giveback_i;
    end else if (state_i == StFinish) begin
      free_load = finish_free_valid && free_free;
    end else if (state_i == StFailFree) begin
      free_load          = (free_index_q < log_count_i) && free_free;
      free_next          = log_i[free_index_q];
      free_next.deferred = 1'b0;
    end
  end

  assign giveback_load = giveback_valid_i && (state_i != StFinish) && free_free;

  // Frees of a restore follow every free of the commit
  assign extra_load = (state_i == StFinish) && !finish_free_valid && (free_slot_q == SlotsDone)
                   && extra_valid_i && free_free;

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_slot_q  <= '0;
      free_level_q <= '0;
      free_index_q <= '0;
      free_valid_q <= 1'b0;
      free_req_q   <= '0;
      cpl_valid_q  <= 1'b0;
      cpl_q        <= '0;
    end else begin
      if (free_load) begin
        free_valid_q <= 1'b1;
        free_req_q   <= free_next;
      end else if (free_take) begin
        free_valid_q <= 1'b0;
      end
      if (cpl_take) begin
        cpl_valid_q <= 1'b0;
      end

      if (start_frees_i) begin
        free_slot_q  <= '0;
        free_level_q <= plan_i.path_lo;
      end else if (skip_frees_i) begin
        free_slot_q <= SlotsDone;
      end else if (state_i == StFinish) begin
        if (free_slot_q < SlotsDone) begin
          if ((!finish_free_valid || free_load) && (free_slot_q == FreeSlotW'(FixedFrees - 1))
              && (shrink_free_valid_i == '0)) begin
            free_slot_q <= SlotsDone;
          end else if (!finish_free_valid || free_load) begin
            free_slot_q <= free_slot_q + 1'b1;
          end
        end else if (free_load && !extra_load) begin
          free_level_q <= free_level_q + 1'b1;
        end
      end

      if (fail_start_i) begin
        free_index_q <= '0;
      end else if ((state_i == StFailFree) && free_load && !giveback_load) begin
        free_index_q <= free_index_q + 1'b1;
      end

      if ((state_i == StFinish) && !cpl_valid_q && !cpl_done_i && !keep_old_i) begin
        cpl_valid_q <= 1'b1;
        cpl_q       <= '{version: version_i, spare: '0, status: plan_i.status, tag: tag_i};
      end
    end
  end

  // OUTPUTS
  assign frees_done_o = (free_slot_q == SlotsDone) && !path_left && free_free;
  assign fail_done_o  = (free_index_q >= log_count_i) && free_free && !free_load
                     && !giveback_valid_i;
  assign giveback_take_o = giveback_load;
  assign cpl_take_o   = cpl_take;
  assign extra_take_o = extra_load;
  assign free_valid_o = free_valid_q;
  assign free_req_o   = free_req_q;
  assign cpl_valid_o  = cpl_valid_q;
  assign cpl_o        = cpl_q;

  // ASSERTIONS
  `PYS_ASSERT(free_hold_a, (free_valid_o && !free_ready_i) |=> (free_valid_o && $stable(free_req_o)
                           ), clk_i, rst_ni)
  `PYS_ASSERT(cpl_hold_a, (cpl_valid_o && !cpl_ready_i) |=> (cpl_valid_o && $stable(cpl_o)), clk_i,
              rst_ni)
  `PYS_ASSERT(
      deferred_free_after_commit_a,
      (free_valid_o && free_req_o.deferred) |-> ((state_i == StFinish) || (state_i == StIdle)),
      clk_i, rst_ni)

endmodule
