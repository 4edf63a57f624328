// Reclamation queue that holds deferred frees for one pipeline latency.
`include "pys_lpm_assert.svh"

module pys_lpm_reclaim
  import pys_lpm_pkg::*;
#(
  parameter int unsigned Depth = 32,
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned QueueLevelW = PtrW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // FREES FROM THE ENGINE
  input  logic      free_valid_i,
  output logic      free_ready_o,
  input  free_req_t free_req_i,

  // FREES TO THE BUDDY ENGINE
  output logic      out_valid_o,
  input  logic      out_ready_i,
  output free_req_t out_req_o,

  output logic                   empty_o,
  output logic [QueueLevelW-1:0] level_o   // deferred frees waiting
);

  localparam int unsigned AgeW = 7;  // one lap must be longer than LookupLatency
  localparam logic [AgeW-1:0] RipeAge = AgeW'(LookupLatency);
  localparam logic [QueueLevelW-1:0] FullLevel = QueueLevelW'(Depth);

  if ((Depth & (Depth - 1)) != 0 || Depth < 2) begin : gen_depth_check
    $error("pys_lpm_reclaim Depth must be a power of two of at least 2");
  end

  logic                        open_q;  // clear in reset so that no free is taken

  // IMMEDIATE SLOT
  logic                        immediate_valid_q;
  free_req_t                   immediate_req_q;

  // DEFERRED QUEUE
  free_req_t                   entry_q                                            [Depth];
  logic      [       AgeW-1:0] stamp_q                                            [Depth];
  logic      [      Depth-1:0] ripe_q;
  logic      [       PtrW-1:0] write_ptr_q;
  logic      [       PtrW-1:0] read_ptr_q;
  logic      [QueueLevelW-1:0] level_q;
  logic      [       AgeW-1:0] timer_q;

  logic                        push_deferred;
  logic                        push_immediate;
  logic                        pop_deferred;
  logic                        pop_immediate;
  logic                        head_ripe;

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
  assign level_o = level_q;

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      immediate_valid_q <= 1'b0;
      write_ptr_q       <= '0;
      read_ptr_q        <= '0;
      level_q           <= '0;
      timer_q           <= '0;
      ripe_q            <= '0;
    end else begin
      open_q  <= 1'b1;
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
        req = entry_q[PtrW'(32'(read_ptr_q)+i)];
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

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CountW = 32;
  localparam int unsigned WaitW = $clog2(LookupLatency + 2 * Depth + 2) + 1;
  // A deferred free may leave one cycle after the lookups issued with it.
  localparam logic [WaitW-1:0] MinWait = WaitW'(LookupLatency + 1);
  // Each entry ahead, and an immediate free between two pops, adds a cycle.
  localparam logic [WaitW-1:0] MaxWait = WaitW'(LookupLatency + 1 + 2 * Depth);

  logic                   free_taken;
  logic                   deferred_taken;
  logic                   out_taken;
  logic                   deferred_left;
  logic                   immediate_left;
  logic                   tracked_left;
  logic      [CountW-1:0] deferred_in_q;  // deferred frees taken since reset
  logic      [CountW-1:0] deferred_out_q;  // deferred frees released since reset
  logic                   slot_held_q;
  free_req_t              slot_req_q;
  logic      [ WaitW-1:0] slot_wait_q;  // cycles held in the current ready run
  logic                   tracking_q;
  logic      [CountW-1:0] tracked_count_q;  // deferred count of the tracked free
  free_req_t              tracked_req_q;
  logic      [ WaitW-1:0] tracked_age_q;  // cycles since the tracked free was taken
  logic      [ WaitW-1:0] tracked_wait_q;  // cycles held in the current ready run

  // Classify by the port fields so that the checks do not reuse the queue state.
  assign free_taken     = free_valid_i && free_ready_o;
  assign deferred_taken = free_taken && free_req_i.deferred;
  assign out_taken      = out_valid_o && out_ready_i;
  assign deferred_left  = out_taken && out_req_o.deferred;
  assign immediate_left = out_taken && !out_req_o.deferred;
  assign tracked_left   = tracking_q && deferred_left && deferred_out_q == tracked_count_q;

  // Reference counts and slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_in_q  <= '0;
      deferred_out_q <= '0;
      slot_held_q    <= 1'b0;
      slot_req_q     <= '0;
      slot_wait_q    <= '0;
    end else begin
      if (deferred_taken) begin
        deferred_in_q <= deferred_in_q + 1'b1;
      end
      if (deferred_left) begin
        deferred_out_q <= deferred_out_q + 1'b1;
      end

      if (free_taken && !free_req_i.deferred) begin
        slot_held_q <= 1'b1;
        slot_req_q  <= free_req_i;
        slot_wait_q <= WaitW'(1);
      end else if (immediate_left) begin
        slot_held_q <= 1'b0;
      end else if (slot_held_q && !out_ready_i) begin
        slot_wait_q <= WaitW'(1);
      end else if (slot_held_q && slot_wait_q != '1) begin
        slot_wait_q <= slot_wait_q + 1'b1;
      end
    end
  end

  // Tracked deferred free
  // The next deferred free is tracked from the first push in or after the
  // cycle in which the previous one leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      tracked_count_q <= '0;
      tracked_req_q   <= '0;
      tracked_age_q   <= '0;
      tracked_wait_q  <= '0;
    end else begin
      if (deferred_taken && (!tracking_q || tracked_left)) begin
        tracking_q      <= 1'b1;
        tracked_count_q <= deferred_in_q;
        tracked_req_q   <= free_req_i;
        tracked_age_q   <= WaitW'(1);
        tracked_wait_q  <= WaitW'(1);
      end else if (tracked_left) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        if (tracked_age_q != '1) begin
          tracked_age_q <= tracked_age_q + 1'b1;
        end
        if (!out_ready_i) begin
          tracked_wait_q <= WaitW'(1);
        end else if (tracked_wait_q != '1) begin
          tracked_wait_q <= tracked_wait_q + 1'b1;
        end
      end
    end
  end
`endif

  // ASSERTIONS
  `PYS_ASSERT(in_known_a, !$isunknown(free_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(in_stable_a, free_valid_i && !free_ready_o |=> $stable(free_req_i), clk_i, rst_ni)
  `PYS_ASSERT(in_hold_a, free_valid_i && !free_ready_o |=> free_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(level_range_a, level_q <= FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_overflow_a, push_deferred |-> level_q != FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_underflow_a, pop_deferred |-> level_q != '0, clk_i, rst_ni)
  `PYS_ASSERT(tracked_same_a, tracked_left |-> out_req_o == tracked_req_q, clk_i, rst_ni)
  `PYS_ASSERT(slot_same_a, immediate_left |-> slot_held_q && out_req_o == slot_req_q, clk_i, rst_ni)
  `PYS_ASSERT(deferred_held_a, deferred_left |-> deferred_out_q != deferred_in_q, clk_i, rst_ni)
  `PYS_ASSERT(deferred_ripe_a, tracked_left |-> tracked_age_q >= MinWait, clk_i, rst_ni)
  `PYS_ASSERT(ready_when_slot_full_a, !(free_ready_o && !free_req_i.deferred && slot_held_q),
              clk_i, rst_ni)
  `PYS_ASSERT(empty_a, empty_o == (deferred_in_q == deferred_out_q && !slot_held_q), clk_i, rst_ni)
  `PYS_ASSERT(
      released_in_time_a,
      out_ready_i |-> (!tracking_q || tracked_wait_q <= MaxWait) && (!slot_held_q || slot_wait_q <= MaxWait),
      clk_i, rst_ni)
  `PYS_COVER(full_c, level_q == FullLevel, clk_i, rst_ni)

endmodule
