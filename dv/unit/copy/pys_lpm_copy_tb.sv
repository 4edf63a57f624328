// Unit testbench top: node banks, root table, result memory, update bus and array copier.
`include "pys_lpm_assert.svh"

module pys_lpm_copy_tb
  import pys_lpm_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // LOOKUP SIDE
  input  logic [NumStages-1:0]                bank_lk_valid_i,
  input  logic [RowAddrW-1:0]                 bank_lk_row_i,
  output logic [NumStages-1:0][RowW-1:0]      bank_rdata_o,
  input  logic                                root_lk_valid_i,
  input  logic [RootIdxW-1:0]                 root_lk_index_i,
  output logic [RootW-1:0]                    root_rdata_o,
  input  logic                                result_lk_valid_i,
  input  logic [ResultIdxW-1:0]               result_lk_index_i,
  output logic [NextHopW-1:0]                 result_lk_rdata_o,

  // COPY REQUEST
  input  logic                                copy_valid_i,
  output logic                                copy_ready_o,
  input  logic [1:0]                          copy_mem_i,
  input  logic [StageW-1:0]                   copy_stage_i,
  input  logic [StageW-1:0]                   copy_src_stage_i,
  input  logic [AllocAddrW-1:0]               copy_src_i,
  input  logic [AllocAddrW-1:0]               copy_dst_i,
  input  logic [8:0]                          copy_count_i,
  input  logic [4:0]                          copy_elem_i,
  input  logic [1:0]                          copy_edit_i,
  input  logic [8:0]                          copy_edit_index_i,
  input  logic [RowW-1:0]                     copy_insert_i,
  output logic                                done_o,

  // DIRECT MASTERS (ENGINE AND ALLOCATOR SLOTS)
  input  logic [1:0]                          m_valid_i,
  output logic [1:0]                          m_ready_o,
  input  logic [1:0][1:0]                     m_mem_i,
  input  logic [1:0][StageW-1:0]              m_stage_i,
  input  logic [1:0]                          m_write_i,
  input  logic [1:0][UpdRowW-1:0]             m_row_i,
  input  logic [1:0][UnitsPerRow-1:0]         m_mask_i,
  input  logic [1:0][RowW-1:0]                m_wdata_i,

  // BUS MONITOR
  output logic [2:0]                          rsp_valid_o,
  output logic [2:0][UpdSrcW-1:0]             rsp_src_o,
  output logic [2:0]                          rsp_write_o,
  output logic [2:0][RowW-1:0]                rsp_rdata_o,
  output logic [NumStages-1:0]                bank_up_ready_o,
  output logic                                root_up_ready_o,
  output logic                                result_up_ready_o,
  output logic [NumStages-1:0]                bank_up_stall_o,
  output logic                                root_up_stall_o,
  output logic                                result_up_stall_o,
  output logic                                cp_valid_o,
  output logic                                cp_ready_o,
  output logic                                cp_write_o,
  output logic [1:0]                          cp_mem_o,
  output logic [StageW-1:0]                   cp_stage_o,
  output logic [UpdRowW-1:0]                  cp_row_o,
  output logic [UnitsPerRow-1:0]              cp_mask_o,
  output logic [RowW-1:0]                     cp_wdata_o
);

  localparam int unsigned NumSrc = 3;
  localparam int unsigned MemIdxBits = $clog2(AllocMems);
  localparam int unsigned NumTargets = NumStages + 2;
  localparam int unsigned ResultTarget = NumStages;
  localparam int unsigned RootTarget = NumStages + 1;

  copy_req_t                                   copy_req;
  logic     [    NumSrc-1:0]                   req_valid;
  logic     [    NumSrc-1:0]                   req_ready;
  upd_req_t [    NumSrc-1:0]                   req;
  upd_rsp_t [    NumSrc-1:0]                   rsp;
  logic     [ AllocMems-1:0]                   alloc_valid;
  logic     [ AllocMems-1:0]                   alloc_ready;
  upd_req_t [ AllocMems-1:0]                   alloc_req;
  logic     [ AllocMems-1:0]                   alloc_rsp_valid;
  upd_rsp_t [ AllocMems-1:0]                   alloc_rsp;
  upd_bus_t                                    upd_bus;
  upd_link_t [ AllocMems-1:0]                  upd_link;
  logic     [NumTargets-1:0]                   mem_up_valid;
  logic     [NumTargets-1:0]                   mem_up_ready;
  logic     [ AllocMems-1:0]                   mem_up_link;
  logic     [NumTargets-1:0][     UpdSrcW-1:0] mem_up_tag;
  logic     [NumTargets-1:0]                   mem_rsp_valid;
  logic     [NumTargets-1:0][     UpdSrcW-1:0] mem_rsp_tag;
  logic     [NumTargets-1:0]                   mem_rsp_write;
  logic     [NumTargets-1:0][        RowW-1:0] mem_rdata;
  logic     [ResultLanes*NextHopW-1:0]         result_up_rdata;
  logic     [   MemIdxBits-1:0]                alloc_target;

  // STIMULUS PACKING
  always_comb begin
    copy_req             = '0;
    copy_req.mem         = mem_e'(copy_mem_i);
    copy_req.stage       = copy_stage_i;
    copy_req.src_stage   = copy_src_stage_i;
    copy_req.src_addr    = copy_src_i;
    copy_req.dst_addr    = copy_dst_i;
    copy_req.count       = copy_count_i;
    copy_req.elem_size   = copy_elem_i;
    copy_req.edit        = edit_e'(copy_edit_i);
    copy_req.edit_index  = copy_edit_index_i;
    copy_req.insert_data = copy_insert_i;
  end

  always_comb begin
    req_valid[UpdSrcEngine] = m_valid_i[0];
    req_valid[UpdSrcAlloc]  = m_valid_i[1];
    for (int m = 0; m < 2; m++) begin
      upd_req_t direct;
      direct       = '0;
      direct.mem   = mem_e'(m_mem_i[m]);
      direct.stage = m_stage_i[m];
      direct.write = m_write_i[m];
      direct.row   = m_row_i[m];
      direct.mask  = m_mask_i[m];
      direct.wdata = m_wdata_i[m];
      direct.src   = (m == 0) ? UpdSrcEngine : UpdSrcAlloc;
      if (m == 0) begin
        req[UpdSrcEngine] = direct;
      end else begin
        req[UpdSrcAlloc] = direct;
      end
    end
  end

  // The allocator slot reaches the port of the memory it targets. The
  // testbench keeps it to one memory at a time and off the root table, as the
  // allocator sequencers are.
  assign alloc_target = (req[UpdSrcAlloc].mem == MEM_RESULT) ? MemIdxBits'(ResultTarget) :
      MemIdxBits'(req[UpdSrcAlloc].stage);

  always_comb begin
    alloc_valid = '0;
    alloc_valid[alloc_target] = req_valid[UpdSrcAlloc] && (req[UpdSrcAlloc].mem != MEM_ROOT);
    for (int m = 0; m < AllocMems; m++) begin
      alloc_req[m] = req[UpdSrcAlloc];
    end
  end

  assign req_ready[UpdSrcAlloc] = alloc_ready[alloc_target];

  always_comb begin
    rsp_valid_o[UpdSrcAlloc] = (alloc_rsp_valid != '0);
    rsp[UpdSrcAlloc] = '0;
    for (int m = 0; m < AllocMems; m++) begin
      if (alloc_rsp_valid[m]) begin
        rsp[UpdSrcAlloc] = alloc_rsp[m];
      end
    end
  end

  assign m_ready_o = {req_ready[UpdSrcAlloc], req_ready[UpdSrcEngine]};

  // COPIER
  pys_lpm_copy u_copy (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .copy_valid_i(copy_valid_i),
    .copy_ready_o(copy_ready_o),
    .copy_i      (copy_req),
    .done_o      (done_o),
    .req_valid_o (req_valid[UpdSrcCopy]),
    .req_ready_i (req_ready[UpdSrcCopy]),
    .req_o       (req[UpdSrcCopy]),
    .rsp_valid_i (rsp_valid_o[UpdSrcCopy]),
    .rsp_i       (rsp[UpdSrcCopy])
  );

  // UPDATE PATHS
  pys_lpm_upd_arb u_arb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .eng_req_valid_i  (req_valid[UpdSrcEngine]),
    .eng_req_ready_o  (req_ready[UpdSrcEngine]),
    .eng_req_i        (req[UpdSrcEngine]),
    .eng_rsp_valid_o  (rsp_valid_o[UpdSrcEngine]),
    .eng_rsp_o        (rsp[UpdSrcEngine]),
    .copy_req_valid_i (req_valid[UpdSrcCopy]),
    .copy_req_ready_o (req_ready[UpdSrcCopy]),
    .copy_req_i       (req[UpdSrcCopy]),
    .copy_rsp_valid_o (rsp_valid_o[UpdSrcCopy]),
    .copy_rsp_o       (rsp[UpdSrcCopy]),
    .alloc_req_valid_i(alloc_valid),
    .alloc_req_ready_o(alloc_ready),
    .alloc_req_i      (alloc_req),
    .alloc_rsp_valid_o(alloc_rsp_valid),
    .alloc_rsp_o      (alloc_rsp),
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

  // MEMORIES
  for (genvar s = 0; s < NumStages; s++) begin : g_bank
    pys_lpm_node_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_valid_i    (bank_lk_valid_i[s]),
      .lk_row_i      (bank_lk_row_i),
      .up_valid_i    (mem_up_valid[s]),
      .up_ready_o    (mem_up_ready[s]),
      .up_link_i     (mem_up_link[s]),
      .up_tag_i      (mem_up_tag[s]),
      .bus_write_i   (upd_bus.write),
      .bus_row_i     (upd_bus.row[RowAddrW-1:0]),
      .bus_mask_i    (upd_bus.mask),
      .bus_wdata_i   (upd_bus.wdata),
      .link_write_i  (upd_link[s].write),
      .link_row_i    (upd_link[s].row[RowAddrW-1:0]),
      .link_mask_i   (upd_link[s].mask),
      .link_word_i   (upd_link[s].word),
      .up_rsp_valid_o(mem_rsp_valid[s]),
      .up_rsp_tag_o  (mem_rsp_tag[s]),
      .up_rsp_write_o(mem_rsp_write[s]),
      .up_stall_o    (bank_up_stall_o[s]),
      .rdata_o       (bank_rdata_o[s])
    );
    assign mem_rdata[s] = bank_rdata_o[s];
  end

  pys_lpm_root_table u_root (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (root_lk_valid_i),
    .lk_index_i    (root_lk_index_i),
    .up_valid_i    (mem_up_valid[RootTarget]),
    .up_ready_o    (mem_up_ready[RootTarget]),
    .up_tag_i      (mem_up_tag[RootTarget]),
    .bus_write_i   (upd_bus.write),
    .bus_index_i   (upd_bus.row[RootIdxW-1:0]),
    .bus_wdata_i   (upd_bus.wdata[RootW-1:0]),
    .up_rsp_valid_o(mem_rsp_valid[RootTarget]),
    .up_rsp_tag_o  (mem_rsp_tag[RootTarget]),
    .up_rsp_write_o(mem_rsp_write[RootTarget]),
    .up_stall_o    (root_up_stall_o),
    .rdata_o       (root_rdata_o)
  );

  pys_lpm_result_mem u_result (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (result_lk_valid_i),
    .lk_index_i    (result_lk_index_i),
    .lk_rdata_o    (result_lk_rdata_o),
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
    .up_stall_o    (result_up_stall_o),
    .up_rdata_o    (result_up_rdata)
  );

  assign mem_rdata[ResultTarget] = RowW'(result_up_rdata);
  assign mem_rdata[RootTarget]   = RowW'(root_rdata_o);

  // MONITOR
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      rsp_src_o[k]   = rsp[k].src;
      rsp_write_o[k] = rsp[k].write;
      rsp_rdata_o[k] = rsp[k].rdata;
    end
  end

  assign bank_up_ready_o   = mem_up_ready[NumStages-1:0];
  assign root_up_ready_o   = mem_up_ready[RootTarget];
  assign result_up_ready_o = mem_up_ready[ResultTarget];
  assign cp_valid_o  = req_valid[UpdSrcCopy];
  assign cp_ready_o  = req_ready[UpdSrcCopy];
  assign cp_write_o  = req[UpdSrcCopy].write;
  assign cp_mem_o    = req[UpdSrcCopy].mem;
  assign cp_stage_o  = req[UpdSrcCopy].stage;
  assign cp_row_o    = req[UpdSrcCopy].row;
  assign cp_mask_o   = req[UpdSrcCopy].mask;
  assign cp_wdata_o  = req[UpdSrcCopy].wdata;

endmodule
