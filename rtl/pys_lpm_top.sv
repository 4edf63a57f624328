// Route lookup block: lookup pipeline, node memories, update engine and registers.
`include "pys_lpm_assert.svh"

module pys_lpm_top
  import pys_lpm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP
  input logic            lkp_valid_i,
  input logic            lkp_family_i,
  input logic [VrfW-1:0] lkp_vrf_i,
  input logic [KeyW-1:0] lkp_addr_i,
  input logic [TagW-1:0] lkp_tag_i,

  // RESULT
  output logic                res_valid_o,
  output logic [    TagW-1:0] res_tag_o,
  output logic [NextHopW-1:0] res_next_hop_o,
  output logic [    LenW-1:0] res_length_o,
  output logic [         1:0] res_status_o,

  // COMMANDS
  input  logic             s_axis_cmd_tvalid_i,
  output logic             s_axis_cmd_tready_o,
  input  logic [AxisW-1:0] s_axis_cmd_tdata_i,
  input  logic             s_axis_cmd_tlast_i,

  // COMPLETIONS
  output logic             m_axis_cpl_tvalid_o,
  input  logic             m_axis_cpl_tready_i,
  output logic [AxisW-1:0] m_axis_cpl_tdata_o,
  output logic             m_axis_cpl_tlast_o,

  // APB4
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,
  output logic        irq_o,

  // STATUS
  output logic [VersionW-1:0] table_version_o
);

  // LOOKUP PIPELINE
  lkp_req_t                                lkp_req;
  lkp_rsp_t                                res;
  logic                                    root_rd_valid;
  logic     [  RootIdxW-1:0]               root_rd_index;
  logic     [     RootW-1:0]               root_rdata;
  logic     [ NumStages-1:0]               bank_rd_valid;
  logic     [ NumStages-1:0][RowAddrW-1:0] bank_rd_row;
  logic     [ NumStages-1:0][    RowW-1:0] bank_rdata;
  logic                                    result_rd_valid;
  logic     [ResultIdxW-1:0]               result_rd_index;
  logic     [  NextHopW-1:0]               result_rdata;

  assign lkp_req.family = family_e'(lkp_family_i);
  assign lkp_req.vrf    = lkp_vrf_i;
  assign lkp_req.addr   = lkp_addr_i;
  assign lkp_req.tag    = lkp_tag_i;

  pys_lpm_lookup_pipe u_lookup (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lkp_valid_i      (lkp_valid_i),
    .lkp_req_i        (lkp_req),
    .res_valid_o      (res_valid_o),
    .res_o            (res),
    .root_rd_valid_o  (root_rd_valid),
    .root_rd_index_o  (root_rd_index),
    .root_rd_data_i   (root_rdata),
    .bank_rd_valid_o  (bank_rd_valid),
    .bank_rd_row_o    (bank_rd_row),
    .bank_rd_data_i   (bank_rdata),
    .result_rd_valid_o(result_rd_valid),
    .result_rd_index_o(result_rd_index),
    .result_rd_data_i (result_rdata)
  );

  assign res_tag_o      = res.tag;
  assign res_next_hop_o = res.next_hop;
  assign res_length_o   = res.length;
  assign res_status_o   = res.status;

  // UPDATE ACCESS PATHS
  // Memory t is bank t below 20, the result memory at 20 and the root table at 21
  localparam int unsigned NumUpdTargets = NumStages + 2;
  localparam int unsigned ResultTarget = NumStages;
  localparam int unsigned RootTarget = NumStages + 1;

  logic                                             eng_bus_req_valid;
  logic                                             eng_bus_req_ready;
  upd_req_t                                         eng_bus_req;
  logic                                             eng_bus_rsp_valid;
  upd_rsp_t                                         eng_bus_rsp;
  logic                                             copy_bus_req_valid;
  logic                                             copy_bus_req_ready;
  upd_req_t                                         copy_bus_req;
  logic                                             copy_bus_rsp_valid;
  upd_rsp_t                                         copy_bus_rsp;
  logic     [           AllocMems-1:0]              alloc_req_valid;
  logic     [           AllocMems-1:0]              alloc_req_ready;
  upd_req_t [           AllocMems-1:0]              alloc_req_port;
  logic     [           AllocMems-1:0]              alloc_rsp_port_valid;
  upd_rsp_t [           AllocMems-1:0]              alloc_rsp_port;
  upd_bus_t                                         upd_bus;
  upd_link_t [          AllocMems-1:0]              upd_link;
  logic     [       NumUpdTargets-1:0]              mem_up_valid;
  logic     [       NumUpdTargets-1:0]              mem_up_ready;
  logic     [           AllocMems-1:0]              mem_up_link;
  logic     [       NumUpdTargets-1:0][UpdSrcW-1:0] mem_up_tag;
  logic     [       NumUpdTargets-1:0]              mem_rsp_valid;
  logic     [       NumUpdTargets-1:0][UpdSrcW-1:0] mem_rsp_tag;
  logic     [       NumUpdTargets-1:0]              mem_rsp_write;
  logic     [       NumUpdTargets-1:0][   RowW-1:0] mem_rdata;
  logic     [       NumUpdTargets-1:0]              mem_stall;
  logic     [ResultLanes*NextHopW-1:0]              result_up_rdata;

  pys_lpm_upd_arb u_arb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .eng_req_valid_i  (eng_bus_req_valid),
    .eng_req_ready_o  (eng_bus_req_ready),
    .eng_req_i        (eng_bus_req),
    .eng_rsp_valid_o  (eng_bus_rsp_valid),
    .eng_rsp_o        (eng_bus_rsp),
    .copy_req_valid_i (copy_bus_req_valid),
    .copy_req_ready_o (copy_bus_req_ready),
    .copy_req_i       (copy_bus_req),
    .copy_rsp_valid_o (copy_bus_rsp_valid),
    .copy_rsp_o       (copy_bus_rsp),
    .alloc_req_valid_i(alloc_req_valid),
    .alloc_req_ready_o(alloc_req_ready),
    .alloc_req_i      (alloc_req_port),
    .alloc_rsp_valid_o(alloc_rsp_port_valid),
    .alloc_rsp_o      (alloc_rsp_port),
    .bus_o            (upd_bus),
    .link_o           (upd_link),
    .mem_up_valid_o   (mem_up_valid),
    .mem_up_ready_i   (mem_up_ready),
    .mem_up_link_o    (mem_up_link),
    .mem_up_tag_o     (mem_up_tag),
    .mem_rsp_valid_i  (mem_rsp_valid),
    .mem_rsp_tag_i    (mem_rsp_tag),
    .mem_rsp_write_i  (mem_rsp_write),
    .mem_rdata_i      (mem_rdata)
  );

  for (genvar stage = 0; stage < NumStages; stage++) begin : g_bank_rdata
    assign mem_rdata[stage] = bank_rdata[stage];
  end
  assign mem_rdata[ResultTarget] = RowW'(result_up_rdata);
  assign mem_rdata[RootTarget]   = RowW'(root_rdata);

  // NODE BANKS
  for (genvar stage = 0; stage < NumStages; stage++) begin : g_bank
    pys_lpm_node_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_valid_i    (bank_rd_valid[stage]),
      .lk_row_i      (bank_rd_row[stage]),
      .up_valid_i    (mem_up_valid[stage]),
      .up_ready_o    (mem_up_ready[stage]),
      .up_link_i     (mem_up_link[stage]),
      .up_tag_i      (mem_up_tag[stage]),
      .bus_write_i   (upd_bus.write),
      .bus_row_i     (upd_bus.row[RowAddrW-1:0]),
      .bus_mask_i    (upd_bus.mask),
      .bus_wdata_i   (upd_bus.wdata),
      .link_write_i  (upd_link[stage].write),
      .link_row_i    (upd_link[stage].row[RowAddrW-1:0]),
      .link_mask_i   (upd_link[stage].mask),
      .link_word_i   (upd_link[stage].word),
      .up_rsp_valid_o(mem_rsp_valid[stage]),
      .up_rsp_tag_o  (mem_rsp_tag[stage]),
      .up_rsp_write_o(mem_rsp_write[stage]),
      .up_stall_o    (mem_stall[stage]),
      .rdata_o       (bank_rdata[stage])
    );
  end

  // ROOT TABLE
  pys_lpm_root_table u_root (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (root_rd_valid),
    .lk_index_i    (root_rd_index),
    .up_valid_i    (mem_up_valid[RootTarget]),
    .up_ready_o    (mem_up_ready[RootTarget]),
    .up_tag_i      (mem_up_tag[RootTarget]),
    .bus_write_i   (upd_bus.write),
    .bus_index_i   (upd_bus.row[RootIdxW-1:0]),
    .bus_wdata_i   (upd_bus.wdata[RootW-1:0]),
    .up_rsp_valid_o(mem_rsp_valid[RootTarget]),
    .up_rsp_tag_o  (mem_rsp_tag[RootTarget]),
    .up_rsp_write_o(mem_rsp_write[RootTarget]),
    .up_stall_o    (mem_stall[RootTarget]),
    .rdata_o       (root_rdata)
  );

  // RESULT MEMORY
  pys_lpm_result_mem u_result (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (result_rd_valid),
    .lk_index_i    (result_rd_index),
    .lk_rdata_o    (result_rdata),
    .up_valid_i    (mem_up_valid[ResultTarget]),
    .up_ready_o    (mem_up_ready[ResultTarget]),
    .up_link_i     (mem_up_link[ResultTarget]),
    .up_tag_i      (mem_up_tag[ResultTarget]),
    .bus_write_i   (upd_bus.write),
    .bus_row_i     (upd_bus.row[ResultRowAddrW-1:0]),
    .bus_mask_i    (upd_bus.mask[ResultLanes-1:0]),
    .bus_wdata_i   (upd_bus.wdata[ResultLanes*NextHopW-1:0]),
    .link_write_i  (upd_link[ResultTarget].write),
    .link_row_i    (upd_link[ResultTarget].row[ResultRowAddrW-1:0]),
    .link_mask_i   (upd_link[ResultTarget].mask[ResultLanes-1:0]),
    .link_word_i   (upd_link[ResultTarget].word[2*NextHopW-1:0]),
    .up_rsp_valid_o(mem_rsp_valid[ResultTarget]),
    .up_rsp_tag_o  (mem_rsp_tag[ResultTarget]),
    .up_rsp_write_o(mem_rsp_write[ResultTarget]),
    .up_stall_o    (mem_stall[ResultTarget]),
    .up_rdata_o    (result_up_rdata)
  );

  // ARRAY COPIER
  logic      copy_valid;
  logic      copy_ready;
  copy_req_t copy_req;
  logic      copy_done;

  pys_lpm_copy u_copy (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .copy_valid_i(copy_valid),
    .copy_ready_o(copy_ready),
    .copy_i      (copy_req),
    .done_o      (copy_done),
    .req_valid_o (copy_bus_req_valid),
    .req_ready_i (copy_bus_req_ready),
    .req_o       (copy_bus_req),
    .rsp_valid_i (copy_bus_rsp_valid),
    .rsp_i       (copy_bus_rsp)
  );

  // ALLOCATOR
  localparam int unsigned ReclaimLevelW = pys_lpm_reg_pkg::StatusReclaimLevelWidth;

  logic                                 alloc_valid;
  logic                                 alloc_ready;
  alloc_req_t                           alloc_req;
  logic                                 alloc_rsp_valid;
  alloc_rsp_t                           alloc_rsp;
  logic                                 free_valid;
  logic                                 free_ready;
  free_req_t                            free_req;
  logic                                 sweep_done;
  logic                                 alloc_idle;
  logic                                 alloc_error;
  logic       [    NumStages-1:0][15:0] bank_free_units;
  logic       [   ResultIdxW-1:0]       result_free_entries;
  logic       [ReclaimLevelW-1:0]       reclaim_level;

  pys_lpm_alloc u_alloc (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .alloc_valid_i        (alloc_valid),
    .alloc_ready_o        (alloc_ready),
    .alloc_req_i          (alloc_req),
    .alloc_rsp_valid_o    (alloc_rsp_valid),
    .alloc_rsp_o          (alloc_rsp),
    .free_valid_i         (free_valid),
    .free_ready_o         (free_ready),
    .free_req_i           (free_req),
    .mem_req_valid_o      (alloc_req_valid),
    .mem_req_ready_i      (alloc_req_ready),
    .mem_req_o            (alloc_req_port),
    .mem_rsp_valid_i      (alloc_rsp_port_valid),
    .mem_rsp_i            (alloc_rsp_port),
    .sweep_done_o         (sweep_done),
    .idle_o               (alloc_idle),
    .bank_free_units_o    (bank_free_units),
    .result_free_entries_o(result_free_entries),
    .reclaim_level_o      (reclaim_level),
    .error_o              (alloc_error)
  );

  // COMMAND AND COMPLETION QUEUES
  logic       cmd_valid;
  logic       cmd_ready;
  cmd_t       cmd;
  logic [2:0] cmd_level;
  logic       cpl_valid;
  logic       cpl_ready;
  cpl_t       cpl;
  logic [3:0] cpl_level;

  pys_lpm_cmd_in u_cmd (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enable_i           (sweep_done),
    .s_axis_cmd_tvalid_i(s_axis_cmd_tvalid_i),
    .s_axis_cmd_tready_o(s_axis_cmd_tready_o),
    .s_axis_cmd_tdata_i (s_axis_cmd_tdata_i),
    .s_axis_cmd_tlast_i (s_axis_cmd_tlast_i),
    .cmd_valid_o        (cmd_valid),
    .cmd_ready_i        (cmd_ready),
    .cmd_o              (cmd),
    .level_o            (cmd_level)
  );

  pys_lpm_cpl_out u_cpl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cpl_valid_i        (cpl_valid),
    .cpl_ready_o        (cpl_ready),
    .cpl_i              (cpl),
    .m_axis_cpl_tvalid_o(m_axis_cpl_tvalid_o),
    .m_axis_cpl_tready_i(m_axis_cpl_tready_i),
    .m_axis_cpl_tdata_o (m_axis_cpl_tdata_o),
    .m_axis_cpl_tlast_o (m_axis_cpl_tlast_o),
    .level_o            (cpl_level)
  );

  // UPDATE ENGINE
  logic engine_busy;
  logic engine_commit;
  logic engine_cpl_event;
  logic engine_stall;
  logic engine_error;

  pys_lpm_upd_engine u_engine (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cmd_valid_i      (cmd_valid),
    .cmd_ready_o      (cmd_ready),
    .cmd_i            (cmd),
    .cpl_valid_o      (cpl_valid),
    .cpl_ready_i      (cpl_ready),
    .cpl_o            (cpl),
    .bus_req_valid_o  (eng_bus_req_valid),
    .bus_req_ready_i  (eng_bus_req_ready),
    .bus_req_o        (eng_bus_req),
    .bus_rsp_valid_i  (eng_bus_rsp_valid),
    .bus_rsp_i        (eng_bus_rsp),
    .alloc_valid_o    (alloc_valid),
    .alloc_ready_i    (alloc_ready),
    .alloc_req_o      (alloc_req),
    .alloc_rsp_valid_i(alloc_rsp_valid),
    .alloc_rsp_i      (alloc_rsp),
    .free_valid_o     (free_valid),
    .free_ready_i     (free_ready),
    .free_req_o       (free_req),
    .alloc_idle_i     (alloc_idle),
    .copy_valid_o     (copy_valid),
    .copy_ready_i     (copy_ready),
    .copy_req_o       (copy_req),
    .copy_done_i      (copy_done),
    .version_o        (table_version_o),
    .busy_o           (engine_busy),
    .commit_o         (engine_commit),
    .cpl_event_o      (engine_cpl_event),
    .stall_o          (engine_stall),
    .error_o          (engine_error)
  );

  // RESULT FAMILY
  // The result record carries no family, so the lookup family is delayed
  // by the pipeline latency for the per-family counters.
  logic [LookupLatency-1:0] family_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      family_delay_q <= '0;
    end else begin
      family_delay_q <= {family_delay_q[LookupLatency-2:0], lkp_family_i};
    end
  end

  // REGISTER BLOCK
  logic cpl_taken;

  assign cpl_taken = cpl_valid && cpl_ready;

  pys_lpm_regs u_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .psel_i               (psel_i),
    .penable_i            (penable_i),
    .pwrite_i             (pwrite_i),
    .paddr_i              (paddr_i),
    .pwdata_i             (pwdata_i),
    .pstrb_i              (pstrb_i),
    .pprot_i              (pprot_i),
    .prdata_o             (prdata_o),
    .pready_o             (pready_o),
    .pslverr_o            (pslverr_o),
    .irq_o                (irq_o),
    .res_valid_i          (res_valid_o),
    .res_family_i         (family_e'(family_delay_q[LookupLatency-1])),
    .res_status_i         (res.status),
    .cpl_event_i          (cpl_taken),
    .cpl_status_i         (cpl.status),
    .cpl_tag_i            (cpl.tag),
    .engine_busy_i        (engine_busy),
    .engine_error_i       (engine_error),
    .version_i            (table_version_o),
    .cmd_level_i          (cmd_level),
    .cpl_level_i          (cpl_level),
    .reclaim_level_i      (reclaim_level),
    .sweep_done_i         (sweep_done),
    .alloc_idle_i         (alloc_idle),
    .alloc_error_i        (alloc_error),
    .bank_free_units_i    (bank_free_units),
    .result_free_entries_i(result_free_entries),
    .mem_stall_i          (mem_stall)
  );

  // Completions are counted at the queue and stalls at the memories, not from these
  // verilator lint_off UNUSEDSIGNAL
  logic unused_status;
  assign unused_status = ^{engine_commit, engine_cpl_event, engine_stall};
  // verilator lint_on UNUSEDSIGNAL

  // CHECKS
  `PYS_ASSERT(result_known_a, res_valid_o |-> !$isunknown({res_tag_o, res_next_hop_o, res_length_o,
                                                           res_status_o}), clk_i, rst_ni)
  `PYS_ASSERT(cpl_known_a, m_axis_cpl_tvalid_o |-> !$isunknown(m_axis_cpl_tdata_o), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(control_known_a, {res_valid_o, s_axis_cmd_tready_o, m_axis_cpl_tvalid_o,
                                      pready_o, irq_o}, clk_i, rst_ni)

endmodule
