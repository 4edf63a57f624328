// Result memory of eight entry lanes with a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_result_mem
  import pys_lpm_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // LOOKUP PORT
  input  logic                  lk_valid_i,
  input  logic [ResultIdxW-1:0] lk_index_i,
  output logic [  NextHopW-1:0] lk_rdata_o,

  // UPDATE PORT
  input  logic                            up_valid_i,
  output logic                            up_ready_o,
  input  logic                            up_write_i,
  input  logic [      ResultRowAddrW-1:0] up_row_i,
  input  logic [         ResultLanes-1:0] up_mask_i,
  input  logic [ResultLanes*NextHopW-1:0] up_wdata_i,
  output logic [ResultLanes*NextHopW-1:0] up_rdata_o
);

  localparam int unsigned LaneW = $clog2(ResultLanes);

  logic                      up_take;
  logic [   ResultLanes-1:0] lane_req;
  logic                      lane_we;
  logic [ResultRowAddrW-1:0] lane_addr;
  logic [         LaneW-1:0] lk_lane;
  logic [         LaneW-1:0] lk_lane_q;

  // PORT SELECT
  // A lookup enables only the lane of its entry.
  assign up_ready_o = !lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;
  assign lane_we    = up_take && up_write_i;
  assign lk_lane    = lk_index_i[LaneW-1:0];
  assign lane_addr  = lk_valid_i ? lk_index_i[ResultIdxW-1:LaneW] : up_row_i;

  always_comb begin
    for (int k = 0; k < ResultLanes; k++) begin
      lane_req[k] = (lk_valid_i && (32'(lk_lane) == k))
                 || (up_take && (!up_write_i || up_mask_i[k]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_lane_q <= '0;
    end else if (lk_valid_i) begin
      lk_lane_q <= lk_lane;
    end
  end

  // LANE RAMS
  for (genvar k = 0; k < ResultLanes; k++) begin : g_lane
    pys_lpm_ram_sp #(
      .Depth(ResultRows),
      .Width(NextHopW)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (lane_req[k]),
      .we_i   (lane_we),
      .addr_i (lane_addr),
      .wdata_i(up_wdata_i[k*NextHopW+:NextHopW]),
      .rdata_o(up_rdata_o[k*NextHopW+:NextHopW])
    );
  end

  assign lk_rdata_o = up_rdata_o[lk_lane_q*NextHopW+:NextHopW];

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lk_valid_known_a, lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_valid_known_a, up_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(one_port_a, !(lk_valid_i && up_take), clk_i, rst_ni)
  `PYS_ASSERT(write_mask_a, (up_take && up_write_i) |-> (up_mask_i != '0), clk_i, rst_ni)
  `PYS_ASSERT(write_one_cycle_a, (up_take && up_write_i) |-> (lane_req == up_mask_i), clk_i, rst_ni)
  `PYS_ASSERT(lk_index_range_a, lk_valid_i |-> (32'(lk_index_i) < ResultEntries), clk_i, rst_ni)

endmodule
