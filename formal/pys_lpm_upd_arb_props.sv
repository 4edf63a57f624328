// Formal wrapper of the update bus arbiter.
module pys_lpm_upd_arb_props
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumSrc = 3,
  localparam int unsigned WaitW = 3,
  localparam int unsigned DataW = 4
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic     [NumSrc-1:0]               req_valid_i,
  input upd_req_t [NumSrc-1:0]               req_raw_i,
  input logic     [NumStages-1:0]            bank_up_ready_i,
  input logic     [NumStages-1:0][DataW-1:0] bank_rdata_raw_i,
  input logic                                root_up_ready_i,
  input logic     [DataW-1:0]                root_rdata_raw_i,
  input logic                                result_up_ready_i,
  input logic     [DataW-1:0]                result_rdata_raw_i
);

  // NARROW DATA
  // Write and read data are free in their low DataW bits only and zero above.
  // Every bit goes through the same mux, and full widths make the proof too slow.
  upd_req_t [NumSrc-1:0]                req;
  logic [NumStages-1:0][RowW-1:0]       bank_rdata;
  logic [RootW-1:0]                     root_rdata;
  logic [ResultLanes*NextHopW-1:0]      result_rdata;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      req[k] = req_raw_i[k];
      req[k].wdata = RowW'(req_raw_i[k].wdata[DataW-1:0]);
    end
    for (int s = 0; s < NumStages; s++) begin
      bank_rdata[s] = RowW'(bank_rdata_raw_i[s]);
    end
  end

  assign root_rdata = RootW'(root_rdata_raw_i);
  assign result_rdata = (ResultLanes * NextHopW)'(result_rdata_raw_i);

  logic [NumSrc-1:0]    req_ready;
  logic [NumSrc-1:0]    rsp_valid;
  upd_rsp_t             rsp;
  logic [NumStages-1:0] bank_up_valid;
  logic                 root_up_valid;
  logic                 result_up_valid;
  logic                 up_write;
  logic [UpdRowW-1:0]   up_row;
  logic [UnitsPerRow-1:0] up_mask;
  logic [RowW-1:0]      up_wdata;

  pys_lpm_upd_arb u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .rsp_valid_o      (rsp_valid),
    .rsp_o            (rsp),
    .bank_up_valid_o  (bank_up_valid),
    .bank_up_ready_i  (bank_up_ready_i),
    .bank_rdata_i     (bank_rdata),
    .root_up_valid_o  (root_up_valid),
    .root_up_ready_i  (root_up_ready_i),
    .root_rdata_i     (root_rdata),
    .result_up_valid_o(result_up_valid),
    .result_up_ready_i(result_up_ready_i),
    .result_rdata_i   (result_rdata),
    .up_write_o       (up_write),
    .up_row_o         (up_row),
    .up_mask_o        (up_mask),
    .up_wdata_o       (up_wdata)
  );

  // RESET
  logic started_q = 1'b0;
  logic active_q = 1'b0;  // the arbiter takes nothing in the first cycle after reset

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    active_q <= started_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // TARGET OF EACH MASTER
  logic [NumSrc-1:0] target_ready;
  logic [NumSrc-1:0] taken;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      target_ready[k] = (req[k].mem == MEM_BANK && 32'(req[k].stage) < NumStages
                         && bank_up_ready_i[req[k].stage])
                     || (req[k].mem == MEM_ROOT && root_up_ready_i)
                     || (req[k].mem == MEM_RESULT && result_up_ready_i);
      taken[k] = req_valid_i[k] && req_ready[k];
    end
  end

  // TAKEN REQUEST
  upd_req_t          taken_req;
  logic              any_taken;
  logic [UpdSrcW-1:0] taken_src;
  logic [RowW-1:0]   target_rdata;

  always_comb begin
    taken_req = '0;
    taken_src = '0;
    for (int k = 0; k < NumSrc; k++) begin
      if (taken[k]) begin
        taken_req = req[k];
        taken_src = UpdSrcW'(k);
      end
    end
  end

  assign any_taken = |taken;

  // The answer carries the read data of the target in the cycle after the take.
  logic [NumSrc-1:0] taken_q;
  logic              any_taken_q;
  logic [UpdSrcW-1:0] taken_src_q;
  logic              taken_write_q;
  mem_e              taken_mem_q;
  logic [StageW-1:0] taken_stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
      any_taken_q <= 1'b0;
    end else begin
      taken_q <= taken;
      any_taken_q <= any_taken;
      taken_src_q <= taken_src;
      taken_write_q <= taken_req.write;
      taken_mem_q <= taken_req.mem;
      taken_stage_q <= taken_req.stage;
    end
  end

  always_comb begin
    unique case (taken_mem_q)
      MEM_ROOT:   target_rdata = RowW'(root_rdata);
      MEM_RESULT: target_rdata = RowW'(result_rdata);
      default:    target_rdata = bank_rdata[taken_stage_q];
    endcase
  end

  // WAIT COUNTERS
  // A master counts the cycles it has been eligible and not served.
  logic [NumSrc-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSrc; k++) begin
      if (!rst_ni || !(active_q && req_valid_i[k] && target_ready[k]) || req_ready[k]) begin
        wait_q[k] <= '0;
      end else if (wait_q[k] != '1) begin
        wait_q[k] <= wait_q[k] + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic [NumStages+1:0] target_valid;

  assign target_valid = {bank_up_valid, root_up_valid, result_up_valid};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      one_grant_a: assert ((req_ready & (req_ready - 1'b1)) == '0);
      one_target_a: assert ((target_valid & (target_valid - 1'b1)) == '0);
      root_valid_a: assert (root_up_valid == (any_taken && taken_req.mem == MEM_ROOT));
      result_valid_a: assert (result_up_valid == (any_taken && taken_req.mem == MEM_RESULT));
      fields_routed_a: assert (!any_taken
                               || (up_write == taken_req.write && up_row == taken_req.row
                                   && up_mask == taken_req.mask && up_wdata == taken_req.wdata));
      answer_next_a: assert (rsp_valid == taken_q);
      answer_fields_a: assert (!any_taken_q
                               || (rsp.src == taken_src_q && rsp.write == taken_write_q
                                   && rsp.rdata == target_rdata));
    end
  end

  for (genvar k = 0; k < NumSrc; k++) begin : g_src
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ready_rule_a: assert (!req_ready[k] || (req_valid_i[k] && target_ready[k]));
        served_in_time_a: assert (wait_q[k] < WaitW'(NumSrc));
      end
    end
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_bank
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        bank_valid_a: assert (bank_up_valid[s]
                              == (any_taken && taken_req.mem == MEM_BANK
                                  && 32'(taken_req.stage) == s));
      end
    end
  end

endmodule
