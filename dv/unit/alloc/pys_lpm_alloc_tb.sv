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
  input  logic [StageW-1:0]            alloc_stage_pref_i,
  input  logic [NumStages-1:0]         alloc_stage_mask_i,
  input  logic [1:0]                   alloc_policy_i,
  input  logic [AllocSizeW-1:0]        alloc_size_i,
  input  logic [ResvW-1:0]             alloc_resv_i,
  input  logic                         alloc_covered_i,
  input  logic                         alloc_reserve_ok_i,
  output logic                         alloc_rsp_valid_o,
  output logic                         alloc_rsp_ok_o,
  output logic                         alloc_rsp_admitted_o,
  output logic                         alloc_rsp_from_reserve_o,
  output logic [StageW-1:0]            alloc_rsp_stage_o,
  output logic [AllocAddrW-1:0]        alloc_rsp_addr_o,

  // FREES
  input  logic                         free_valid_i,
  output logic                         free_ready_o,
  input  logic [1:0]                   free_mem_i,
  input  logic [StageW-1:0]            free_stage_i,
  input  logic [AllocAddrW-1:0]        free_addr_i,
  input  logic [AllocSizeW-1:0]        free_size_i,
  input  logic [ResvW-1:0]             free_resv_i,
  input  logic                         free_deferred_i,

  // UPDATE PORTS, ONE PER MEMORY
  output logic [AllocMems-1:0]             mem_req_valid_o,
  input  logic [AllocMems-1:0]             mem_req_ready_i,
  output logic [AllocMems*2-1:0]           mem_req_mem_o,
  output logic [AllocMems*StageW-1:0]      mem_req_stage_o,
  output logic [AllocMems-1:0]             mem_req_write_o,
  output logic [AllocMems*UpdRowW-1:0]     mem_req_row_o,
  output logic [AllocMems*UnitsPerRow-1:0] mem_req_mask_o,
  output logic [AllocMems*RowW-1:0]        mem_req_wdata_o,
  output logic [AllocMems*UpdSrcW-1:0]     mem_req_src_o,
  input  logic [AllocMems-1:0]             mem_rsp_valid_i,
  input  logic [AllocMems-1:0]             mem_rsp_write_i,
  input  logic [AllocMems*RowW-1:0]        mem_rsp_rdata_i,

  // STATUS
  output logic                         sweep_done_o,
  output logic                         idle_o,
  output logic [NumStages*16-1:0]      bank_free_units_o,
  output logic [ResultIdxW-1:0]        result_free_entries_o,
  output logic [5:0]                   reclaim_level_o,
  output logic                         error_o
);

  alloc_req_t                 alloc_req;
  alloc_rsp_t                 alloc_rsp;
  free_req_t                  free_req;
  upd_req_t [AllocMems-1:0]   mem_req;
  upd_rsp_t [AllocMems-1:0]   mem_rsp;
  logic [NumStages-1:0][15:0] bank_free_units;

  // REQUEST PACKING
  always_comb begin
    alloc_req = '0;
    alloc_req.mem = mem_e'(alloc_mem_i);
    alloc_req.stage_lo = alloc_stage_lo_i;
    alloc_req.stage_hi = alloc_stage_hi_i;
    alloc_req.stage_pref = alloc_stage_pref_i;
    alloc_req.stage_mask = alloc_stage_mask_i;
    alloc_req.policy = place_e'(alloc_policy_i);
    alloc_req.size = alloc_size_i;
    alloc_req.resv = alloc_resv_i;
    alloc_req.covered = alloc_covered_i;
    alloc_req.reserve_ok = alloc_reserve_ok_i;
    free_req.mem = mem_e'(free_mem_i);
    free_req.stage = free_stage_i;
    free_req.addr = free_addr_i;
    free_req.size = free_size_i;
    free_req.resv = free_resv_i;
    free_req.deferred = free_deferred_i;
    for (int m = 0; m < AllocMems; m++) begin
      mem_rsp[m].src = UpdSrcAlloc;
      mem_rsp[m].write = mem_rsp_write_i[m];
      mem_rsp[m].rdata = mem_rsp_rdata_i[m*RowW+:RowW];
    end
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
    .mem_req_valid_o       (mem_req_valid_o),
    .mem_req_ready_i       (mem_req_ready_i),
    .mem_req_o             (mem_req),
    .mem_rsp_valid_i       (mem_rsp_valid_i),
    .mem_rsp_i             (mem_rsp),
    .sweep_done_o          (sweep_done_o),
    .idle_o                (idle_o),
    .bank_free_units_o     (bank_free_units),
    .result_free_entries_o (result_free_entries_o),
    .reclaim_level_o       (reclaim_level_o),
    .error_o               (error_o)
  );

  // RESPONSE UNPACKING
  assign alloc_rsp_ok_o = alloc_rsp.ok;
  assign alloc_rsp_admitted_o = alloc_rsp.admitted;
  assign alloc_rsp_from_reserve_o = alloc_rsp.from_reserve;
  assign alloc_rsp_stage_o = alloc_rsp.stage;
  assign alloc_rsp_addr_o = alloc_rsp.addr;
  for (genvar m = 0; m < AllocMems; m++) begin : g_port
    assign mem_req_mem_o[m*2+:2] = mem_req[m].mem;
    assign mem_req_stage_o[m*StageW+:StageW] = mem_req[m].stage;
    assign mem_req_write_o[m] = mem_req[m].write;
    assign mem_req_row_o[m*UpdRowW+:UpdRowW] = mem_req[m].row;
    assign mem_req_mask_o[m*UnitsPerRow+:UnitsPerRow] = mem_req[m].mask;
    assign mem_req_wdata_o[m*RowW+:RowW] = mem_req[m].wdata;
    assign mem_req_src_o[m*UpdSrcW+:UpdSrcW] = mem_req[m].src;
  end
  assign bank_free_units_o = bank_free_units;

endmodule
