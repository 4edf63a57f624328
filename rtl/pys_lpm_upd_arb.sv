// Update access bus: round-robin arbiter and router from the update masters to the memories.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_arb
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumSrc = 3  // engine, copier, allocator
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // MASTERS
  input  logic     [NumSrc-1:0] req_valid_i,
  output logic     [NumSrc-1:0] req_ready_o,
  input  upd_req_t [NumSrc-1:0] req_i,
  output logic     [NumSrc-1:0] rsp_valid_o,
  output upd_rsp_t              rsp_o,

  // NODE BANKS
  output logic [NumStages-1:0]           bank_up_valid_o,
  input  logic [NumStages-1:0]           bank_up_ready_i,
  input  logic [NumStages-1:0][RowW-1:0] bank_rdata_i,

  // ROOT TABLE
  output logic             root_up_valid_o,
  input  logic             root_up_ready_i,
  input  logic [RootW-1:0] root_rdata_i,

  // RESULT MEMORY
  output logic                            result_up_valid_o,
  input  logic                            result_up_ready_i,
  input  logic [ResultLanes*NextHopW-1:0] result_rdata_i,

  // SHARED REQUEST FIELDS
  output logic                   up_write_o,
  output logic [    UpdRowW-1:0] up_row_o,
  output logic [UnitsPerRow-1:0] up_mask_o,
  output logic [       RowW-1:0] up_wdata_o
);

  localparam int unsigned SrcIdxW = $clog2(NumSrc);

  logic     [   NumSrc-1:0] target_ready;
  logic     [   NumSrc-1:0] eligible;
  logic     [   NumSrc-1:0] grant;
  logic     [  SrcIdxW-1:0] grant_index;
  logic     [  SrcIdxW-1:0] next_index;
  logic     [  SrcIdxW-1:0] rr_first_q;  // tried first in this cycle
  logic                     active_q;
  upd_req_t                 chosen;
  logic                     taken;

  logic     [   NumSrc-1:0] rsp_valid_q;
  logic     [  SrcIdxW-1:0] rsp_src_q;
  logic                     rsp_write_q;
  logic     [NumStages-1:0] rsp_bank_q;
  logic                     rsp_root_q;
  logic                     rsp_result_q;

  // TARGET READY PER SOURCE
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      unique case (req_i[k].mem)
        MEM_BANK:
        target_ready[k] = (32'(req_i[k].stage) < NumStages) && bank_up_ready_i[req_i[k].stage];
        MEM_ROOT: target_ready[k] = root_up_ready_i;
        MEM_RESULT: target_ready[k] = result_up_ready_i;
        default: target_ready[k] = 1'b0;
      endcase
      eligible[k] = active_q && req_valid_i[k] && target_ready[k];
    end
  end

  // ROUND-ROBIN PICK
  // Only sources whose target is free this cycle compete, so a busy bank
  // never holds up a request to another memory.
  function automatic logic [SrcIdxW-1:0] rr_source(input logic [SrcIdxW-1:0] first,
                                                   input int unsigned step);
    int unsigned index;
    index = 32'(first) + step;
    if (index >= NumSrc) begin
      index = index - NumSrc;
    end
    return SrcIdxW'(index);
  endfunction

  always_comb begin
    grant       = '0;
    grant_index = '0;
    for (int step = NumSrc - 1; step >= 0; step--) begin
      if (eligible[rr_source(rr_first_q, step)]) begin
        grant                              = '0;
        grant[rr_source(rr_first_q, step)] = 1'b1;
        grant_index                        = rr_source(rr_first_q, step);
      end
    end
  end

  assign taken       = |grant;
  assign req_ready_o = grant;
  assign next_index  = (grant_index == SrcIdxW'(NumSrc - 1)) ? '0 : grant_index + 1'b1;

  // No request is taken in reset or in the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_first_q <= '0;
    end else if (taken) begin
      rr_first_q <= next_index;
    end
  end

  // REQUEST ROUTING
  always_comb begin
    chosen = '0;
    for (int k = 0; k < NumSrc; k++) begin
      chosen = chosen | (req_i[k] & {$bits(upd_req_t) {grant[k]}});
    end
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      bank_up_valid_o[s] = taken && (chosen.mem == MEM_BANK) && (32'(chosen.stage) == s);
    end
  end

  assign root_up_valid_o   = taken && (chosen.mem == MEM_ROOT);
  assign result_up_valid_o = taken && (chosen.mem == MEM_RESULT);
  assign up_write_o        = chosen.write;
  assign up_row_o          = chosen.row;
  assign up_mask_o         = chosen.mask;
  assign up_wdata_o        = chosen.wdata;

  // ANSWER IN THE NEXT CYCLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= '0;
      rsp_src_q    <= '0;
      rsp_write_q  <= 1'b0;
      rsp_bank_q   <= '0;
      rsp_root_q   <= 1'b0;
      rsp_result_q <= 1'b0;
    end else begin
      rsp_valid_q  <= grant;
      rsp_bank_q   <= bank_up_valid_o;
      rsp_root_q   <= root_up_valid_o;
      rsp_result_q <= result_up_valid_o;
      if (taken) begin
        rsp_src_q   <= grant_index;
        rsp_write_q <= chosen.write;
      end
    end
  end

  always_comb begin
    rsp_o.src   = UpdSrcW'(rsp_src_q);
    rsp_o.write = rsp_write_q;
    rsp_o.rdata = '0;
    for (int s = 0; s < NumStages; s++) begin
      rsp_o.rdata = rsp_o.rdata | (bank_rdata_i[s] & {RowW{rsp_bank_q[s]}});
    end
    rsp_o.rdata = rsp_o.rdata | RowW'(root_rdata_i & {RootW{rsp_root_q}});
    rsp_o.rdata = rsp_o.rdata | RowW'(result_rdata_i & {(ResultLanes * NextHopW) {rsp_result_q}});
  end

  assign rsp_valid_o = rsp_valid_q;

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned WaitW = $clog2(NumSrc) + 1;

  logic     [ NumSrc-1:0]            accepted;
  logic                              any_accepted;
  /* verilator lint_off UNUSEDSIGNAL */
  upd_req_t                          accepted_req;  // src is checked against the master index
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [UpdSrcW-1:0]            accepted_src;
  logic     [ NumSrc-1:0]            target_free;
  logic                              settled_q;  // clear in the first cycle after reset
  logic                              answer_due_q;
  logic     [UpdSrcW-1:0]            answer_src_q;
  logic                              answer_write_q;
  mem_e                              answer_mem_q;
  logic     [ StageW-1:0]            answer_stage_q;
  logic     [   RowW-1:0]            answer_rdata;
  logic     [ NumSrc-1:0][WaitW-1:0] wait_q;  // cycles eligible and not served

  always_comb begin
    accepted_req = '0;
    accepted_src = '0;
    for (int k = 0; k < NumSrc; k++) begin
      accepted[k] = req_valid_i[k] && req_ready_o[k];
      target_free[k] = (req_i[k].mem == MEM_BANK && 32'(req_i[k].stage) < NumStages
                        && bank_up_ready_i[req_i[k].stage])
                    || (req_i[k].mem == MEM_ROOT && root_up_ready_i)
                    || (req_i[k].mem == MEM_RESULT && result_up_ready_i);
      if (accepted[k]) begin
        accepted_req = req_i[k];
        accepted_src = UpdSrcW'(k);
      end
    end
  end

  assign any_accepted = |accepted;

  always_comb begin
    unique case (answer_mem_q)
      MEM_ROOT:   answer_rdata = RowW'(root_rdata_i);
      MEM_RESULT: answer_rdata = RowW'(result_rdata_i);
      default:    answer_rdata = bank_rdata_i[answer_stage_q];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q      <= 1'b0;
      answer_due_q   <= 1'b0;
      answer_src_q   <= '0;
      answer_write_q <= 1'b0;
      answer_mem_q   <= MEM_BANK;
      answer_stage_q <= '0;
      wait_q         <= '0;
    end else begin
      settled_q      <= 1'b1;
      answer_due_q   <= any_accepted;
      answer_src_q   <= accepted_src;
      answer_write_q <= accepted_req.write;
      answer_mem_q   <= accepted_req.mem;
      answer_stage_q <= accepted_req.stage;
      for (int k = 0; k < NumSrc; k++) begin
        if (!(settled_q && req_valid_i[k] && target_free[k]) || req_ready_o[k]) begin
          wait_q[k] <= '0;
        end else if (wait_q[k] != '1) begin
          wait_q[k] <= wait_q[k] + 1'b1;
        end
      end
    end
  end
`endif

  // ASSERTIONS
  for (genvar k = 0; k < NumSrc; k++) begin : g_src_check
    `PYS_ASSERT_KNOWN(req_valid_known_a, req_valid_i[k], clk_i, rst_ni)
    `PYS_ASSERT(req_hold_a,
                (req_valid_i[k] && !req_ready_o[k]) |=> (req_valid_i[k] && $stable(req_i[k])),
                clk_i, rst_ni)
    `PYS_ASSERT(req_src_a, req_valid_i[k] |-> (32'(req_i[k].src) == k), clk_i, rst_ni)
    `PYS_ASSERT(req_mem_a, req_valid_i[k] |-> (req_i[k].mem != 2'd3), clk_i, rst_ni)
    `PYS_ASSERT(
        req_stage_a,
        (req_valid_i[k] && (req_i[k].mem == MEM_BANK)) |-> (32'(req_i[k].stage) < NumStages), clk_i,
        rst_ni)
    `PYS_ASSERT(ready_rule_a, req_ready_o[k] |-> (req_valid_i[k] && target_ready[k]), clk_i, rst_ni)
    `PYS_ASSERT(rr_turn_a, (eligible[k] && (32'(rr_first_q) == k)) |-> req_ready_o[k], clk_i,
                rst_ni)
    `PYS_ASSERT(answer_next_a, (req_valid_i[k] && req_ready_o[k]) |=> rsp_valid_o[k], clk_i, rst_ni)
    `PYS_ASSERT(answer_only_a, !(req_valid_i[k] && req_ready_o[k]) |=> !rsp_valid_o[k], clk_i,
                rst_ni)
    `PYS_ASSERT(served_in_time_a, wait_q[k] < WaitW'(NumSrc), clk_i, rst_ni)
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_bank_check
    `PYS_ASSERT(bank_ready_a, bank_up_valid_o[s] |-> bank_up_ready_i[s], clk_i, rst_ni)
    `PYS_ASSERT(bank_valid_a,
                bank_up_valid_o[s]
                  == (any_accepted && accepted_req.mem == MEM_BANK && 32'(accepted_req.stage) == s),
                clk_i, rst_ni)
  end

  `PYS_ASSERT(one_grant_a, $onehot0(req_ready_o), clk_i, rst_ni)
  `PYS_ASSERT(root_ready_a, root_up_valid_o |-> root_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(result_ready_a, result_up_valid_o |-> result_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(one_target_a, $onehot0({bank_up_valid_o, root_up_valid_o, result_up_valid_o}), clk_i,
              rst_ni)
  `PYS_ASSERT(rr_first_range_a, 32'(rr_first_q) < NumSrc, clk_i, rst_ni)
  `PYS_ASSERT(root_valid_a, root_up_valid_o == (any_accepted && accepted_req.mem == MEM_ROOT),
              clk_i, rst_ni)
  `PYS_ASSERT(result_valid_a,
              result_up_valid_o == (any_accepted && accepted_req.mem == MEM_RESULT), clk_i, rst_ni)
  `PYS_ASSERT(
      fields_routed_a,
      any_accepted |-> up_write_o == accepted_req.write && up_row_o == accepted_req.row && up_mask_o == accepted_req.mask && up_wdata_o == accepted_req.wdata,
      clk_i, rst_ni)
  `PYS_ASSERT(
      answer_fields_a,
      answer_due_q |-> rsp_o.src == answer_src_q && rsp_o.write == answer_write_q && rsp_o.rdata == answer_rdata,
      clk_i, rst_ni)

endmodule
