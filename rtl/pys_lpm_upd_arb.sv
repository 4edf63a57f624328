// Update access bus: round-robin arbiter and router from the update masters to the memories.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_arb
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumSrc = 3  // engine, copier, allocator
) (
  input  logic                                     clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // MASTERS
  input  logic     [NumSrc-1:0]                    req_valid_i,
  output logic     [NumSrc-1:0]                    req_ready_o,
  input  upd_req_t [NumSrc-1:0]                    req_i,
  output logic     [NumSrc-1:0]                    rsp_valid_o,
  output upd_rsp_t                                 rsp_o,

  // NODE BANKS
  output logic     [NumStages-1:0]                 bank_up_valid_o,
  input  logic     [NumStages-1:0]                 bank_up_ready_i,
  input  logic     [NumStages-1:0][RowW-1:0]       bank_rdata_i,

  // ROOT TABLE
  output logic                                     root_up_valid_o,
  input  logic                                     root_up_ready_i,
  input  logic     [RootW-1:0]                     root_rdata_i,

  // RESULT MEMORY
  output logic                                     result_up_valid_o,
  input  logic                                     result_up_ready_i,
  input  logic     [ResultLanes*NextHopW-1:0]      result_rdata_i,

  // SHARED REQUEST FIELDS
  output logic                                     up_write_o,
  output logic     [UpdRowW-1:0]                   up_row_o,
  output logic     [UnitsPerRow-1:0]               up_mask_o,
  output logic     [RowW-1:0]                      up_wdata_o
);

  localparam int unsigned SrcIdxW = $clog2(NumSrc);

  logic [NumSrc-1:0]    target_ready;
  logic [NumSrc-1:0]    eligible;
  logic [NumSrc-1:0]    grant;
  logic [SrcIdxW-1:0]   grant_index;
  logic [SrcIdxW-1:0]   next_index;
  logic [SrcIdxW-1:0]   rr_first_q;  // tried first in this cycle
  logic                 active_q;
  upd_req_t             chosen;
  logic                 taken;

  logic [NumSrc-1:0]    rsp_valid_q;
  logic [SrcIdxW-1:0]   rsp_src_q;
  logic                 rsp_write_q;
  logic [NumStages-1:0] rsp_bank_q;
  logic                 rsp_root_q;
  logic                 rsp_result_q;

  // TARGET READY PER SOURCE
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      unique case (req_i[k].mem)
        MEM_BANK:   target_ready[k] = (32'(req_i[k].stage) < NumStages)
                                 && bank_up_ready_i[req_i[k].stage];
        MEM_ROOT:   target_ready[k] = root_up_ready_i;
        MEM_RESULT: target_ready[k] = result_up_ready_i;
        default:    target_ready[k] = 1'b0;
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
        grant       = '0;
        grant[rr_source(rr_first_q, step)] = 1'b1;
        grant_index = rr_source(rr_first_q, step);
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
      chosen = chosen | (req_i[k] & {$bits(upd_req_t){grant[k]}});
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
    rsp_o.rdata = rsp_o.rdata
                | RowW'(result_rdata_i & {(ResultLanes * NextHopW){rsp_result_q}});
  end

  assign rsp_valid_o = rsp_valid_q;

  // ASSERTIONS
  for (genvar k = 0; k < NumSrc; k++) begin : g_src_check
    `PYS_ASSERT_KNOWN(req_valid_known_a, req_valid_i[k], clk_i, rst_ni)
    `PYS_ASSERT(req_hold_a,
                (req_valid_i[k] && !req_ready_o[k]) |=> (req_valid_i[k] && $stable(req_i[k])),
                clk_i, rst_ni)
    `PYS_ASSERT(req_src_a, req_valid_i[k] |-> (32'(req_i[k].src) == k), clk_i, rst_ni)
    `PYS_ASSERT(req_mem_a, req_valid_i[k] |-> (req_i[k].mem != 2'd3), clk_i, rst_ni)
    `PYS_ASSERT(req_stage_a,
                (req_valid_i[k] && (req_i[k].mem == MEM_BANK))
                  |-> (32'(req_i[k].stage) < NumStages),
                clk_i, rst_ni)
    `PYS_ASSERT(ready_rule_a, req_ready_o[k] |-> (req_valid_i[k] && target_ready[k]), clk_i, rst_ni)
    `PYS_ASSERT(rr_turn_a, (eligible[k] && (32'(rr_first_q) == k)) |-> req_ready_o[k],
                clk_i, rst_ni)
    `PYS_ASSERT(answer_next_a, (req_valid_i[k] && req_ready_o[k]) |=> rsp_valid_o[k],
                clk_i, rst_ni)
    `PYS_ASSERT(answer_only_a, !(req_valid_i[k] && req_ready_o[k]) |=> !rsp_valid_o[k],
                clk_i, rst_ni)
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_bank_check
    `PYS_ASSERT(bank_ready_a, bank_up_valid_o[s] |-> bank_up_ready_i[s], clk_i, rst_ni)
  end

  `PYS_ASSERT(one_grant_a, $onehot0(req_ready_o), clk_i, rst_ni)
  `PYS_ASSERT(root_ready_a, root_up_valid_o |-> root_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(result_ready_a, result_up_valid_o |-> result_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(one_target_a,
              $onehot0({bank_up_valid_o, root_up_valid_o, result_up_valid_o}),
              clk_i, rst_ni)
  `PYS_ASSERT(rr_first_range_a, 32'(rr_first_q) < NumSrc, clk_i, rst_ni)

endmodule
