// Leaf that stands for the one route left in a collapsing chain of nodes.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_collapse
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock, reset and check_i serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 check_i,   // a route read is answered
  // verilator lint_on UNUSEDSIGNAL
  input  family_e              family_i,
  input  logic    [  KeyW-1:0] key_i,
  input  logic    [LevelW-1:0] level_i,   // level of the node that held the route
  input  logic                 child_i,   // the route is a leaf child, else a prefix
  input  logic    [       7:0] pos_i,
  input  logic    [       3:0] column_i,  // unit column of the leaf child
  input  logic    [       2:0] lane_i,    // result lane of the prefix
  input  logic    [  RowW-1:0] rdata_i,
  output logic    [ LeafW-1:0] leaf_o
);

  // PREFIX OF THE NODE POSITION
  logic [     2:0] rel;
  logic [     6:0] bits;
  logic [LenW-1:0] len;
  logic [KeyW-1:0] prefix;

  always_comb begin
    rel = '0;
    for (int b = 1; b < 8; b++) begin
      if (pos_i[b]) begin
        rel = 3'(b);
      end
    end
  end

  assign bits = pos_i[6:0] & ~(7'h7f << rel);
  assign len  = {1'b0, level_i, 3'b000} + 8'd1 + LenW'(rel);

  always_comb begin
    logic [KeyW-1:0] path_mask;
    logic [     7:0] shift;
    path_mask = ~({KeyW{1'b1}} >> ({1'b0, level_i, 3'b000} + 8'd1));
    shift     = 8'(KeyW - 1) - {1'b0, level_i, 3'b000} - 8'(rel);
    prefix    = (key_i & path_mask) | (KeyW'(bits) << shift);
  end

  // LEAF
  always_comb begin
    logic   [   LeafW-1:0] unit_data;
    logic   [NextHopW-1:0] hop;
    leaf4_t                leaf4;
    leaf6_t                leaf6;
    unit_data = LeafW'(rdata_i >> (UnitW * 32'(column_i)));
    hop       = NextHopW'(rdata_i >> (NextHopW * 32'(lane_i)));
    leaf4     = '{prefix: prefix[KeyW-1-:32], len: len[5:0], spare: '0, nh: hop};
    leaf6     = '{prefix: prefix, len: len, spare: '0, nh: hop};
    if (child_i) begin
      leaf_o = (family_i == FAM_IPV6) ? unit_data[LeafW-1:0] : LeafW'(unit_data[UnitW-1:0]);
    end else begin
      leaf_o = (family_i == FAM_IPV6) ? LeafW'(leaf6) : LeafW'(leaf4);
    end
  end

  `PYS_ASSERT(position_nonzero_a, (check_i && !child_i) |-> (pos_i != '0), clk_i, rst_ni)
  `PYS_ASSERT(ipv4_length_a, (check_i && !child_i && (family_i == FAM_IPV4)) |-> (len <= 8'd32),
              clk_i, rst_ni)

endmodule
