// Node and result memory allocator with the reclamation queue.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc
  import pys_lpm_pkg::*;
(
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

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  input  upd_rsp_t bus_rsp_i,

  // STATUS
  output logic                        sweep_done_o,
  output logic                        idle_o,
  output logic [ NumStages-1:0][15:0] bank_free_units_o,
  output logic [ResultIdxW-1:0]       result_free_entries_o
);

  localparam int unsigned NumMems = NumStages + 1;
  localparam int unsigned CountW = ResultPairW + 1;
  localparam int unsigned ReclaimDepth = 32;

  logic                                sweep_done;
  logic                                quiet;
  logic                                reclaim_valid;
  logic                                reclaim_ready;
  free_req_t                           reclaim_req;
  logic                                reclaim_empty;
  logic      [NumMems-1:0][CountW-1:0] free_count;

  // RECLAMATION QUEUE
  pys_lpm_reclaim #(
    .Depth(ReclaimDepth)
  ) u_reclaim (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(free_valid_i),
    .free_ready_o(free_ready_o),
    .free_req_i  (free_req_i),
    .out_valid_o (reclaim_valid),
    .out_ready_i (reclaim_ready),
    .out_req_o   (reclaim_req),
    .empty_o     (reclaim_empty)
  );

  // BUDDY ENGINE
  pys_lpm_alloc_buddy u_buddy (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_ready_o    (alloc_ready_o),
    .alloc_req_i      (alloc_req_i),
    .alloc_rsp_valid_o(alloc_rsp_valid_o),
    .alloc_rsp_o      (alloc_rsp_o),
    .free_valid_i     (reclaim_valid),
    .free_ready_o     (reclaim_ready),
    .free_req_i       (reclaim_req),
    .bus_req_valid_o  (bus_req_valid_o),
    .bus_req_ready_i  (bus_req_ready_i),
    .bus_req_o        (bus_req_o),
    .bus_rsp_valid_i  (bus_rsp_valid_i),
    .bus_rsp_i        (bus_rsp_i),
    .sweep_done_o     (sweep_done),
    .quiet_o          (quiet),
    .free_count_o     (free_count)
  );

  // STATUS
  assign sweep_done_o = sweep_done;
  assign idle_o       = sweep_done && quiet && reclaim_empty;

  for (genvar b = 0; b < NumStages; b++) begin : gen_bank_free
    assign bank_free_units_o[b] = free_count[b][15:0];
  end
  assign result_free_entries_o = ResultIdxW'({free_count[NumStages], 1'b0});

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
  export "DPI-C" function pys_lpm_alloc_head_bit;
  export "DPI-C" function pys_lpm_alloc_ready;
  export "DPI-C" function pys_lpm_alloc_ready_units;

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
    if (memory < NumMems && order < 16) begin
      valid = u_buddy.head_valid_q[memory][order];
      addr  = 32'(u_buddy.head_addr_q[memory][order]);
    end
  endfunction

  function automatic void pys_lpm_alloc_held_units(input int unsigned memory,
                                                   output int unsigned unit_count);
    unit_count = u_reclaim.held(memory);
    if (memory == NumStages) begin
      unit_count += 2 * u_buddy.held(memory);
    end else begin
      unit_count += u_buddy.held(memory);
    end
  endfunction

  // Free-head bit of a unit, or of a result pair
  function automatic void pys_lpm_alloc_head_bit(input int unsigned memory, input int unsigned addr,
                                                 output bit value);
    value = u_buddy.u_head_bits.head_bit(memory, addr);
  endfunction

  // Ready block in one slot, in units or in result pairs
  function automatic void pys_lpm_alloc_ready(input int unsigned memory, input int unsigned index,
                                              output bit valid, output int unsigned addr,
                                              output int unsigned order);
    u_buddy.u_ready.slot(memory, index, valid, addr, order);
  endfunction

  // Part of the held units that sits in ready blocks, which stay held while idle
  function automatic void pys_lpm_alloc_ready_units(input int unsigned memory,
                                                    output int unsigned unit_count);
    unit_count = u_buddy.u_ready.held(memory);
    if (memory == NumStages) begin
      unit_count *= 2;
    end
  endfunction

  initial pys_lpm_scope_register($sformatf("%m"), "alloc", 0, 0);
`endif

  // ASSERTIONS
  `PYS_ASSERT(alloc_hold_a, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable
                            (alloc_req_i), clk_i, rst_ni)
  `PYS_ASSERT(alloc_closed_a, !sweep_done |-> !alloc_ready_o, clk_i, rst_ni)
  `PYS_ASSERT(free_hold_a, free_valid_i && !free_ready_o |=> free_valid_i && $stable(free_req_i),
              clk_i, rst_ni)
  `PYS_ASSERT(bus_hold_a, bus_req_valid_o && !bus_req_ready_i |=> bus_req_valid_o && $stable
                          (bus_req_o), clk_i, rst_ni)
  `PYS_ASSERT(bus_src_a, bus_req_valid_o |-> bus_req_o.src == UpdSrcAlloc, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(alloc_valid_known_a, alloc_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(free_valid_known_a, free_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(bus_valid_known_a, bus_req_valid_o, clk_i, rst_ni)

endmodule
