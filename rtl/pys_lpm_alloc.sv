// Node and result memory allocator with the reclamation queue.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc
  import pys_lpm_pkg::*;
#(
  localparam int unsigned ReclaimDepth  = 32,
  localparam int unsigned ReclaimLevelW = $clog2(ReclaimDepth) + 1
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // ALLOCATION
  input  logic       alloc_valid_i,
  output logic       alloc_ready_o,
  input  alloc_req_t alloc_req_i,
  output logic       alloc_rsp_valid_o,
  output alloc_rsp_t alloc_rsp_o,

  // FREES
  input  logic      free_valid_i,
  output logic      free_ready_o,
  input  free_req_t free_req_i,

  // UPDATE PORTS, ONE PER MEMORY
  output logic     [AllocMems-1:0] mem_req_valid_o,
  input  logic     [AllocMems-1:0] mem_req_ready_i,
  output upd_req_t [AllocMems-1:0] mem_req_o,
  input  logic     [AllocMems-1:0] mem_rsp_valid_i,
  input  upd_rsp_t [AllocMems-1:0] mem_rsp_i,

  // STATUS
  output logic                           sweep_done_o,
  output logic                           idle_o,
  output logic [    NumStages-1:0][15:0] bank_free_units_o,
  output logic [   ResultIdxW-1:0]       result_free_entries_o,
  output logic [ReclaimLevelW-1:0]       reclaim_level_o,
  output logic                           error_o
);

  localparam int unsigned NumMems = AllocMems;
  localparam int unsigned NumOrders = 1 << OrderW;
  localparam int unsigned CountW = ResultPairW + 1;
  localparam int unsigned BlockAddrW = ResultPairW;
  localparam int unsigned CursorW = BlockAddrW + 2;
  localparam int unsigned FreeEndW = AllocAddrW + 1;
  localparam int unsigned ReservedW = 20;
  localparam int unsigned SpareW = 18;

  logic                                       reclaim_valid;
  logic                                       reclaim_ready;
  free_req_t                                  reclaim_req;
  logic                                       reclaim_empty;
  logic                                       front_busy;
  logic                                       hold_refill;
  logic      [   NumMems-1:0]                 drain;
  logic      [   NumMems-1:0]                 seq_alloc_valid;
  logic      [   NumMems-1:0]                 seq_alloc_ready;
  logic      [    OrderW-1:0]                 seq_order;
  logic      [AllocSizeW-1:0]                 seq_need;
  logic      [   NumMems-1:0]                 seq_answer_valid;
  logic      [   NumMems-1:0]                 seq_answer_ok;
  logic      [   NumMems-1:0]                 seq_answer_cut;
  logic                                       seq_reserve_ok;
  logic      [   NumMems-1:0][BlockAddrW-1:0] seq_answer_addr;
  logic      [   NumMems-1:0]                 seq_free_valid;
  logic      [   NumMems-1:0]                 seq_free_ready;
  logic      [   CursorW-1:0]                 seq_free_end;
  logic      [   CursorW-1:0]                 seq_free_left;
  logic      [   NumMems-1:0][ NumOrders-1:0] list_valid;
  logic      [   NumMems-1:0][ NumOrders-1:0] ready_orders;
  logic      [   NumMems-1:0][    CountW-1:0] free_count;
  logic      [   NumMems-1:0][    CountW-1:0] big_count;
  logic      [   NumMems-1:0][    CountW-1:0] usable_count;
  logic      [   NumMems-1:0][    CountW-1:0] report_count;
  logic      [ NumStages-1:0][ ReservedW-1:0] reserved;
  logic      [ NumStages-1:0][    SpareW-1:0] spare;
  logic                                       grant;
  logic      [    StageW-1:0]                 grant_stage;
  logic      [     ResvW-1:0]                 grant_resv;
  logic                                       free_counted;
  logic                                       resv_underflow;
  logic      [   NumMems-1:0]                 seq_quiet;
  logic      [   NumMems-1:0]                 seq_drained;
  logic      [   NumMems-1:0]                 seq_swept;
  logic                                       sweep_done;
  logic      [   NumMems-1:0]                 seq_error;
  free_req_t                                  free_req;
  logic                                       free_outside;
  logic      [  FreeEndW-1:0]                 free_end;
  logic                                       error_q;

  // FREES OUTSIDE THE MEMORY
  // Such a free enters the queue with size zero, which the front end takes and ignores
  always_comb begin
    free_end = FreeEndW'(free_req_i.addr) + FreeEndW'(free_req_i.size);
    unique case (free_req_i.mem)
      MEM_BANK: free_outside = (32'(free_req_i.stage) >= NumStages) || (32'(free_end) > BankUnits);
      MEM_RESULT: free_outside = free_req_i.addr[0] || (32'(free_end) > ResultEntries);
      MEM_ROOT: free_outside = 1'b0;
      default: free_outside = 1'b1;
    endcase
    free_outside = free_outside && (free_req_i.size != '0);
    free_req     = free_req_i;
    if (free_outside) begin
      free_req.size = '0;
    end
  end

  // RECLAMATION QUEUE
  pys_lpm_reclaim #(
    .Depth(ReclaimDepth)
  ) u_reclaim (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(free_valid_i),
    .free_ready_o(free_ready_o),
    .free_req_i  (free_req),
    .out_valid_o (reclaim_valid),
    .out_ready_i (reclaim_ready),
    .out_req_o   (reclaim_req),
    .empty_o     (reclaim_empty),
    .level_o     (reclaim_level_o)
  );

  // RESERVATIONS
  // Only a free that reaches a bank's lists lowers its count
  assign free_counted = free_valid_i && free_ready_o && (free_req_i.mem == MEM_BANK)
                     && (free_req_i.size != '0) && !free_outside;

  pys_lpm_alloc_resv u_resv (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grant_i       (grant),
    .grant_stage_i (grant_stage),
    .grant_resv_i  (grant_resv),
    .free_i        (free_counted),
    .free_stage_i  (free_req_i.stage),
    .free_resv_i   (free_req_i.resv),
    .usable_count_i(usable_count[NumStages-1:0]),
    .reserved_o    (reserved),
    .spare_o       (spare),
    .underflow_o   (resv_underflow)
  );

  // FRONT END
  pys_lpm_alloc_front u_front (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_ready_o     (alloc_ready_o),
    .alloc_req_i       (alloc_req_i),
    .alloc_rsp_valid_o (alloc_rsp_valid_o),
    .alloc_rsp_o       (alloc_rsp_o),
    .spare_i           (spare),
    .grant_o           (grant),
    .grant_stage_o     (grant_stage),
    .grant_resv_o      (grant_resv),
    .queued_i          (free_valid_i && free_ready_o),
    .rc_valid_i        (reclaim_valid),
    .rc_ready_o        (reclaim_ready),
    .rc_req_i          (reclaim_req),
    .seq_alloc_valid_o (seq_alloc_valid),
    .seq_alloc_ready_i (seq_alloc_ready),
    .seq_order_o       (seq_order),
    .seq_need_o        (seq_need),
    .seq_reserve_ok_o  (seq_reserve_ok),
    .seq_answer_valid_i(seq_answer_valid),
    .seq_answer_ok_i   (seq_answer_ok),
    .seq_answer_cut_i  (seq_answer_cut),
    .seq_answer_addr_i (seq_answer_addr),
    .seq_free_valid_o  (seq_free_valid),
    .seq_free_ready_i  (seq_free_ready),
    .seq_free_end_o    (seq_free_end),
    .seq_free_left_o   (seq_free_left),
    .hold_refill_o     (hold_refill),
    .drain_o           (drain),
    .list_valid_i      (list_valid),
    .ready_orders_i    (ready_orders),
    .free_count_i      (free_count),
    .big_count_i       (big_count),
    .drained_i         (seq_drained),
    .sweep_done_i      (sweep_done),
    .busy_o            (front_busy)
  );

  // MEMORY SEQUENCERS
  for (genvar m = 0; m < NumMems; m++) begin : g_mem
    pys_lpm_alloc_seq #(
      .MemIndex(m)
    ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (seq_alloc_valid[m]),
      .alloc_ready_o (seq_alloc_ready[m]),
      .alloc_order_i (seq_order),
      .alloc_need_i  (seq_need),
      .reserve_ok_i  (seq_reserve_ok),
      .answer_valid_o(seq_answer_valid[m]),
      .answer_ok_o   (seq_answer_ok[m]),
      .answer_cut_o  (seq_answer_cut[m]),
      .answer_addr_o (seq_answer_addr[m]),
      .free_valid_i  (seq_free_valid[m]),
      .free_ready_o  (seq_free_ready[m]),
      .free_end_i    (seq_free_end),
      .free_left_i   (seq_free_left),
      .hold_refill_i (hold_refill),
      .drain_i       (drain[m]),
      .list_valid_o  (list_valid[m]),
      .ready_orders_o(ready_orders[m]),
      .free_count_o  (free_count[m]),
      .big_count_o   (big_count[m]),
      .usable_count_o(usable_count[m]),
      .report_count_o(report_count[m]),
      .quiet_o       (seq_quiet[m]),
      .drained_o     (seq_drained[m]),
      .sweep_done_o  (seq_swept[m]),
      .error_o       (seq_error[m]),
      .req_valid_o   (mem_req_valid_o[m]),
      .req_ready_i   (mem_req_ready_i[m]),
      .req_o         (mem_req_o[m]),
      .rsp_valid_i   (mem_rsp_valid_i[m]),
      .rsp_i         (mem_rsp_i[m])
    );
  end

  // STATUS
  assign sweep_done   = &seq_swept;
  assign sweep_done_o = sweep_done;
  assign idle_o       = sweep_done && !front_busy && (&seq_quiet) && reclaim_empty;

  for (genvar b = 0; b < NumStages; b++) begin : gen_bank_free
    assign bank_free_units_o[b] = report_count[b][15:0];
  end
  assign result_free_entries_o = ResultIdxW'({report_count[NumStages], 1'b0});

  // INTERNAL ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= (free_valid_i && free_ready_o && free_outside) || resv_underflow
              || (seq_error != '0);
    end
  end

  assign error_o = error_q;

`ifndef SYNTHESIS
  bit error_allowed;
  initial error_allowed = $test$plusargs("internal_error_allowed");
`endif

  // Bank counts stop at 32,768 and fit 16 bits
  logic unused_count_bits;
  always_comb begin
    unused_count_bits = 1'b0;
    for (int unsigned b = 0; b < NumStages; b++) begin
      unused_count_bits ^= ^report_count[b][CountW-1:16];
    end
    unused_count_bits ^= ^usable_count[NumStages];
  end

  // Read by the testbench backdoor only
  logic unused_reserved;
  assign unused_reserved = ^reserved;

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  import "DPI-C" function void pys_lpm_scope_register(
    input string       path,
    input string       kind,
    input int unsigned depth,
    input int unsigned width
  );
  export "DPI-C" function pys_lpm_alloc_free_units;
  export "DPI-C" function pys_lpm_alloc_head;
  export "DPI-C" function pys_lpm_alloc_held_units;
  export "DPI-C" function pys_lpm_alloc_queued_units;
  export "DPI-C" function pys_lpm_alloc_ready;
  export "DPI-C" function pys_lpm_alloc_ready_units;
  export "DPI-C" function pys_lpm_alloc_allow_error;
  export "DPI-C" function pys_lpm_alloc_reserved;

  // Per-memory views gathered from the sequencers
  logic [NumMems-1:0][NumOrders-1:0][BlockAddrW-1:0] view_head_addr;
  logic [NumMems-1:0][         31:0]                 view_held;
  logic [NumMems-1:0][         31:0]                 view_ready_held;
  logic [NumMems-1:0][          2:0]                 view_ready_valid;
  logic [NumMems-1:0][          2:0][BlockAddrW-1:0] view_ready_addr;

  for (genvar m = 0; m < NumMems; m++) begin : g_view
    assign view_head_addr[m]   = g_mem[m].u_seq.u_links.head_addr_q;
    assign view_held[m]        = g_mem[m].u_seq.held();
    assign view_ready_held[m]  = g_mem[m].u_seq.u_ready.held();
    assign view_ready_valid[m] = g_mem[m].u_seq.u_ready.valid_q;
    assign view_ready_addr[m]  = g_mem[m].u_seq.u_ready.addr_q;
  end

  // Memory 0 to 19 is a bank in units, 20 the result memory in entries
  function automatic void pys_lpm_alloc_free_units(input int unsigned memory,
                                                   output int unsigned unit_count);
    unit_count = 0;
    if (memory < NumStages) begin
      unit_count = 32'(free_count[memory]);
    end else if (memory == NumStages) begin
      unit_count = 32'(free_count[NumStages]) * 2;
    end
  endfunction

  // Head of the free list of one order, in units or in result pairs
  function automatic void pys_lpm_alloc_head(input int unsigned memory, input int unsigned order,
                                             output bit valid, output int unsigned addr);
    valid = 1'b0;
    addr  = 0;
    if (memory < NumMems && order < NumOrders) begin
      valid = list_valid[memory][order];
      addr  = 32'(view_head_addr[memory][order]);
    end
  endfunction

  function automatic void pys_lpm_alloc_held_units(input int unsigned memory,
                                                   output int unsigned unit_count);
    unit_count = u_reclaim.held(memory);
    if (memory < NumStages) begin
      unit_count += view_held[memory];
    end else if (memory == NumStages) begin
      unit_count += 2 * view_held[memory];
    end
  endfunction

  // Part of the held units still in the reclamation queue
  function automatic void pys_lpm_alloc_queued_units(input int unsigned memory,
                                                     output int unsigned unit_count);
    unit_count = u_reclaim.held(memory);
  endfunction

  // Ready block in one slot, in units or in result pairs
  function automatic void pys_lpm_alloc_ready(input int unsigned memory, input int unsigned index,
                                              output bit valid, output int unsigned addr,
                                              output int unsigned order);
    valid = 1'b0;
    addr  = 0;
    order = 0;
    if (memory < NumMems && index < 3) begin
      valid = view_ready_valid[memory][index];
      addr  = 32'(view_ready_addr[memory][index]);
      order = 2 * index;
    end
  endfunction

  // Part of the held units that sits in ready blocks, which stay held while idle
  function automatic void pys_lpm_alloc_ready_units(input int unsigned memory,
                                                    output int unsigned unit_count);
    unit_count = 0;
    if (memory < NumMems) begin
      unit_count = view_ready_held[memory] * ((memory == NumStages) ? 2 : 1);
    end
  endfunction

  // Reserved count and spare of one bank
  function automatic void pys_lpm_alloc_reserved(
      input int unsigned memory, output int unsigned reserved_units, output int spare_units);
    reserved_units = 0;
    spare_units    = 0;
    if (memory < NumStages) begin
      reserved_units = 32'(reserved[memory]);
      spare_units    = 32'($signed(spare[memory]));
    end
  endfunction

  // Lets a test provoke internal errors without failing error_unprovoked_a
  function automatic void pys_lpm_alloc_allow_error(input bit allowed);
    error_allowed = allowed;
  endfunction

  initial pys_lpm_scope_register($sformatf("%m"), "alloc", 0, 0);
`endif

  // ASSERTIONS
  `PYS_ASSERT(error_unprovoked_a, !error_o || error_allowed, clk_i, rst_ni)
  `PYS_ASSERT(alloc_hold_a, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable
                            (alloc_req_i), clk_i, rst_ni)
  `PYS_ASSERT(alloc_closed_a, !sweep_done |-> !alloc_ready_o, clk_i, rst_ni)
  `PYS_ASSERT(free_hold_a, free_valid_i && !free_ready_o |=> free_valid_i && $stable(free_req_i),
              clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(alloc_valid_known_a, alloc_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(free_valid_known_a, free_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(port_valid_known_a, mem_req_valid_o, clk_i, rst_ni)

endmodule
