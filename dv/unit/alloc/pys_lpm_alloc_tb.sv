// Flat-port wrapper that lets the C++ testbench drive the allocator.
module pys_lpm_alloc_tb
  import pys_lpm_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // ALLOCATION
  input  logic                         alloc_valid_i,
  output logic                         alloc_ready_o,
  input  logic [1:0]                   alloc_mem_i,
  input  logic [StageW-1:0]            alloc_stage_lo_i,
  input  logic [StageW-1:0]            alloc_stage_hi_i,
  input  logic                         alloc_policy_i,
  input  logic [AllocSizeW-1:0]        alloc_size_i,
  input  logic                         alloc_reserve_ok_i,
  output logic                         alloc_rsp_valid_o,
  output logic                         alloc_rsp_ok_o,
  output logic [StageW-1:0]            alloc_rsp_stage_o,
  output logic [AllocAddrW-1:0]        alloc_rsp_addr_o,

  // FREES
  input  logic                         free_valid_i,
  output logic                         free_ready_o,
  input  logic [1:0]                   free_mem_i,
  input  logic [StageW-1:0]            free_stage_i,
  input  logic [AllocAddrW-1:0]        free_addr_i,
  input  logic [AllocSizeW-1:0]        free_size_i,
  input  logic                         free_deferred_i,

  // UPDATE ACCESS BUS
  output logic                         bus_req_valid_o,
  input  logic                         bus_req_ready_i,
  output logic [1:0]                   bus_mem_o,
  output logic [StageW-1:0]            bus_stage_o,
  output logic                         bus_write_o,
  output logic [UpdRowW-1:0]           bus_row_o,
  output logic [UnitsPerRow-1:0]       bus_mask_o,
  output logic [RowW-1:0]              bus_wdata_o,
  output logic [UpdSrcW-1:0]           bus_src_o,
  input  logic                         bus_rsp_valid_i,
  input  logic [UpdSrcW-1:0]           bus_rsp_src_i,
  input  logic                         bus_rsp_write_i,
  input  logic [RowW-1:0]              bus_rsp_rdata_i,

  // STATUS
  output logic                         sweep_done_o,
  output logic                         idle_o,
  output logic [NumStages*16-1:0]      bank_free_units_o,
  output logic [ResultIdxW-1:0]        result_free_entries_o
);

  alloc_req_t                 alloc_req;
  alloc_rsp_t                 alloc_rsp;
  free_req_t                  free_req;
  upd_req_t                   bus_req;
  upd_rsp_t                   bus_rsp;
  logic [NumStages-1:0][15:0] bank_free_units;

  // REQUEST PACKING
  always_comb begin
    alloc_req = '0;
    alloc_req.mem = mem_e'(alloc_mem_i);
    alloc_req.stage_lo = alloc_stage_lo_i;
    alloc_req.stage_hi = alloc_stage_hi_i;
    alloc_req.policy = place_e'(alloc_policy_i);
    alloc_req.size = alloc_size_i;
    alloc_req.reserve_ok = alloc_reserve_ok_i;
    free_req.mem = mem_e'(free_mem_i);
    free_req.stage = free_stage_i;
    free_req.addr = free_addr_i;
    free_req.size = free_size_i;
    free_req.deferred = free_deferred_i;
    bus_rsp.src = bus_rsp_src_i;
    bus_rsp.write = bus_rsp_write_i;
    bus_rsp.rdata = bus_rsp_rdata_i;
  end

  pys_lpm_alloc u_alloc (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .alloc_valid_i         (alloc_valid_i),
    .alloc_ready_o         (alloc_ready_o),
    .alloc_req_i           (alloc_req),
    .alloc_rsp_valid_o     (alloc_rsp_valid_o),
    .alloc_rsp_o           (alloc_rsp),
    .free_valid_i          (free_valid_i),
    .free_ready_o          (free_ready_o),
    .free_req_i            (free_req),
    .bus_req_valid_o       (bus_req_valid_o),
    .bus_req_ready_i       (bus_req_ready_i),
    .bus_req_o             (bus_req),
    .bus_rsp_valid_i       (bus_rsp_valid_i),
    .bus_rsp_i             (bus_rsp),
    .sweep_done_o          (sweep_done_o),
    .idle_o                (idle_o),
    .bank_free_units_o     (bank_free_units),
    .result_free_entries_o (result_free_entries_o)
  );

  // RESPONSE UNPACKING
  assign alloc_rsp_ok_o = alloc_rsp.ok;
  assign alloc_rsp_stage_o = alloc_rsp.stage;
  assign alloc_rsp_addr_o = alloc_rsp.addr;
  assign bus_mem_o = bus_req.mem;
  assign bus_stage_o = bus_req.stage;
  assign bus_write_o = bus_req.write;
  assign bus_row_o = bus_req.row;
  assign bus_mask_o = bus_req.mask;
  assign bus_wdata_o = bus_req.wdata;
  assign bus_src_o = bus_req.src;
  assign bank_free_units_o = bank_free_units;

endmodule
