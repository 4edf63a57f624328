// Result memory of eight entry lanes with a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_result_mem
  import pys_lpm_pkg::*;
#(
  parameter int unsigned UpTagW = UpdSrcW
) (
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
  input  logic              up_valid_i,
  output logic              up_ready_o,
  input  logic              up_link_i,
  input  logic [UpTagW-1:0] up_tag_i,

  // BUS ROW
  input logic                            bus_write_i,
  input logic [      ResultRowAddrW-1:0] bus_row_i,
  input logic [         ResultLanes-1:0] bus_mask_i,
  input logic [ResultLanes*NextHopW-1:0] bus_wdata_i,

  // LINK PORT
  input logic                      link_write_i,
  input logic [ResultRowAddrW-1:0] link_row_i,
  input logic [   ResultLanes-1:0] link_mask_i,
  input logic [    2*NextHopW-1:0] link_word_i,   // even lane in bits [19:0]

  // UPDATE RESPONSE
  output logic                            up_rsp_valid_o,
  output logic [              UpTagW-1:0] up_rsp_tag_o,
  output logic                            up_rsp_write_o,
  output logic                            up_stall_o,      // held request refused for a lookup
  output logic [ResultLanes*NextHopW-1:0] up_rdata_o
);

  localparam int unsigned LaneW = $clog2(ResultLanes);

  // UPDATE REGISTER
  // Each lane keeps its own copy of the held row and data, so no register
  // drives more than the 24 macros of one lane.
  logic held_q;
  logic held_write_q;
  logic [UpTagW-1:0] held_tag_q;
  logic [ResultLanes-1:0] lane_pend_q;  // lane takes part in the held request
  logic [ResultLanes-1:0] lane_write_q;
  logic [ResultLanes-1:0][ResultRowAddrW-1:0] lane_row_q;
  logic [ResultLanes-1:0][NextHopW-1:0] lane_wdata_q;

  logic up_take;
  logic up_write;
  logic [ResultRowAddrW-1:0] up_row;
  logic [ResultLanes-1:0] up_mask;
  logic perform;
  logic rsp_valid_q;
  logic rsp_write_q;
  logic [UpTagW-1:0] rsp_tag_q;
  logic [LaneW-1:0] lk_lane;
  logic [LaneW-1:0] lk_lane_q;
  logic [ResultRowAddrW-1:0] lk_row;

  // PORT SELECT
  assign perform    = held_q && !lk_valid_i;
  assign up_ready_o = !held_q || !lk_valid_i;
  assign up_stall_o = held_q && lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;
  assign up_write   = up_link_i ? link_write_i : bus_write_i;
  assign up_row     = up_link_i ? link_row_i : bus_row_i;
  assign up_mask    = up_link_i ? link_mask_i : bus_mask_i;
  assign lk_lane    = lk_index_i[LaneW-1:0];
  assign lk_row     = lk_index_i[ResultIdxW-1:LaneW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_write_q <= 1'b0;
      held_tag_q   <= '0;
      lane_pend_q  <= '0;
      lane_write_q <= '0;
    end else if (up_take) begin
      held_q       <= 1'b1;
      held_write_q <= up_write;
      held_tag_q   <= up_tag_i;
      lane_pend_q  <= up_write ? up_mask : '1;
      lane_write_q <= up_write ? up_mask : '0;
    end else if (perform) begin
      held_q       <= 1'b0;
      lane_pend_q  <= '0;
      lane_write_q <= '0;
    end
  end

  // A lane loads only the requests it takes part in, which also keeps
  // synthesis from merging the copies.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < ResultLanes; k++) begin
      if (up_take && (!up_write || up_mask[k])) begin
        lane_row_q[k] <= up_row;
      end
      if (up_take && up_write && up_mask[k]) begin
        lane_wdata_q[k] <= up_link_i ? link_word_i[(k%2)*NextHopW+:NextHopW]
                                     : bus_wdata_i[k*NextHopW+:NextHopW];
      end
    end
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_write_q <= 1'b0;
      rsp_tag_q   <= '0;
    end else begin
      rsp_valid_q <= perform;
      if (perform) begin
        rsp_write_q <= held_write_q;
        rsp_tag_q   <= held_tag_q;
      end
    end
  end

  assign up_rsp_valid_o = rsp_valid_q;
  assign up_rsp_write_o = rsp_write_q;
  assign up_rsp_tag_o   = rsp_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_lane_q <= '0;
    end else if (lk_valid_i) begin
      lk_lane_q <= lk_lane;
    end
  end

  // LANE RAMS
  // A lookup enables only the lane of its entry.
  for (genvar k = 0; k < ResultLanes; k++) begin : g_lane
    logic                      lane_req;
    logic                      lane_we;
    logic [ResultRowAddrW-1:0] lane_addr;

    assign lane_req  = lk_valid_i ? (32'(lk_lane) == k) : lane_pend_q[k];
    assign lane_we   = !lk_valid_i && lane_write_q[k];
    assign lane_addr = lk_valid_i ? lk_row : lane_row_q[k];

    pys_lpm_ram_sp #(
      .Depth(ResultRows),
      .Width(NextHopW)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (lane_req),
      .we_i   (lane_we),
      .addr_i (lane_addr),
      .wdata_i(lane_wdata_q[k]),
      .rdata_o(up_rdata_o[k*NextHopW+:NextHopW])
    );
  end

  assign lk_rdata_o = up_rdata_o[lk_lane_q*NextHopW+:NextHopW];

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lk_valid_known_a, lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_valid_known_a, up_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_link_known_a, up_valid_i && up_link_i, clk_i, rst_ni)
  `PYS_ASSERT(write_mask_a, (up_take && up_write) |-> (up_mask != '0), clk_i, rst_ni)
  `PYS_ASSERT(ready_rule_a, up_ready_o == (!held_q || !lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(stall_rule_a, up_stall_o == (held_q && lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(pend_only_held_a, !held_q |-> (lane_pend_q == '0), clk_i, rst_ni)
  `PYS_ASSERT(held_has_lane_a, held_q |-> (lane_pend_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(response_after_perform_a, perform |=> up_rsp_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(response_only_a, !perform |=> !up_rsp_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(lk_index_range_a, lk_valid_i |-> (32'(lk_index_i) < ResultEntries), clk_i, rst_ni)

  for (genvar k = 0; k < ResultLanes; k++) begin : g_lane_check
    `PYS_ASSERT(perform_lanes_a,
                perform
                |-> g_lane[k].u_ram.req_i == (!held_write_q || lane_write_q[k])
                    && g_lane[k].u_ram.we_i == (held_write_q && lane_write_q[k])
                    && g_lane[k].u_ram.addr_i == lane_row_q[k],
                clk_i, rst_ni)
    `PYS_ASSERT(lookup_lane_a,
                lk_valid_i
                |-> g_lane[k].u_ram.req_i == (32'(lk_lane) == k)
                    && !g_lane[k].u_ram.we_i
                    && g_lane[k].u_ram.addr_i == lk_row,
                clk_i, rst_ni)
    `PYS_ASSERT(idle_lane_a, !lk_valid_i && !perform |-> !g_lane[k].u_ram.req_i, clk_i, rst_ni)
  end

endmodule
