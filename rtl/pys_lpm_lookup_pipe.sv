// Lookup pipeline from the lookup input to the result output.
`include "pys_lpm_assert.svh"

module pys_lpm_lookup_pipe
  import pys_lpm_pkg::*;
  import pys_lpm_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP AND RESULT
  input  logic     lkp_valid_i,
  input  lkp_req_t lkp_req_i,
  output logic     res_valid_o,
  output lkp_rsp_t res_o,

  // ROOT TABLE
  output logic                root_rd_valid_o,
  output logic [RootIdxW-1:0] root_rd_index_o,
  input  logic [   RootW-1:0] root_rd_data_i,

  // NODE BANKS
  output logic [NumStages-1:0]               bank_rd_valid_o,
  output logic [NumStages-1:0][RowAddrW-1:0] bank_rd_row_o,
  input  logic [NumStages-1:0][    RowW-1:0] bank_rd_data_i,

  // RESULT MEMORY
  output logic                  result_rd_valid_o,
  output logic [ResultIdxW-1:0] result_rd_index_o,
  input  logic [  NextHopW-1:0] result_rd_data_i
);

  // Slot s holds the lookup entering walk stage s, slot NumStages the one leaving the walk
  logic        slot_valid        [NumStages+1];
  logic        slot_read         [NumStages+1];
  walk_state_t slot_state        [NumStages+1];
  logic        slot_pending_valid[NumStages+1];
  pending_t    slot_pending      [NumStages+1];

  // INTAKE AND ROOT
  pys_lpm_intake u_intake (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lkp_valid_i    (lkp_valid_i),
    .lkp_req_i      (lkp_req_i),
    .root_rd_valid_o(root_rd_valid_o),
    .root_rd_index_o(root_rd_index_o),
    .root_rd_data_i (root_rd_data_i),
    .valid_o        (slot_valid[0]),
    .read_o         (slot_read[0]),
    .state_o        (slot_state[0])
  );

  assign slot_pending_valid[0] = 1'b0;
  assign slot_pending[0]       = '0;

  // WALK STAGES
  for (genvar s = 0; s < NumStages; s++) begin : gen_stage
    pys_lpm_walk_stage #(
      .Stage(s)
    ) u_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (slot_valid[s]),
      .read_i         (slot_read[s]),
      .state_i        (slot_state[s]),
      .pending_valid_i(slot_pending_valid[s]),
      .pending_i      (slot_pending[s]),
      .bank_rd_valid_o(bank_rd_valid_o[s]),
      .bank_rd_row_o  (bank_rd_row_o[s]),
      .bank_rd_data_i (bank_rd_data_i[s]),
      .valid_o        (slot_valid[s+1]),
      .read_o         (slot_read[s+1]),
      .state_o        (slot_state[s+1]),
      .pending_valid_o(slot_pending_valid[s+1]),
      .pending_o      (slot_pending[s+1])
    );
  end

  // RESULT
  pys_lpm_result_stage u_result (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .valid_i          (slot_valid[NumStages]),
    .state_i          (slot_state[NumStages]),
    .pending_valid_i  (slot_pending_valid[NumStages]),
    .pending_i        (slot_pending[NumStages]),
    .result_rd_valid_o(result_rd_valid_o),
    .result_rd_index_o(result_rd_index_o),
    .result_rd_data_i (result_rd_data_i),
    .res_valid_o      (res_valid_o),
    .res_o            (res_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow of the lookup valid, cleared by reset like the pipeline itself
  logic [LookupLatency-1:0] latency_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_shadow_q <= '0;
    end else begin
      latency_shadow_q <= {latency_shadow_q[LookupLatency-2:0], lkp_valid_i};
    end
  end
`endif

  `PYS_ASSERT(latency_a, res_valid_o == latency_shadow_q[LookupLatency-1], clk_i, rst_ni)
  `PYS_ASSERT(no_read_past_walk_a, !slot_read[NumStages], clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(bank_rd_valid_known_a, bank_rd_valid_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(root_rd_valid_known_a, root_rd_valid_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(result_rd_valid_known_a, result_rd_valid_o, clk_i, rst_ni)

endmodule
