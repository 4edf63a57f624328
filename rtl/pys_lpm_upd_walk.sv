// Node, parent and leaf rows read by the update walk, and the decoders that work on them.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_walk
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e              state_i,
  input cmd_t                    cmd_i,
  // Only the pointers and collapse fields of the walk record are read
  /* verilator lint_off UNUSEDSIGNAL */
  input walk_t                   walk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    parent_bitmap_i,
  input logic       [       7:0] cur_pos_i,        // prefix position in the node
  input logic       [       7:0] cur_byte_i,       // child index in the node
  input logic       [       7:0] parent_byte_i,    // child index in the parent
  input logic       [LevelW-1:0] split_level_i,
  input logic                    rsp_read_i,
  // Only the read data of an answer is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input upd_rsp_t                bus_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    capture_i,        // the plan is captured
  input logic                    descend_i,
  input plan_e                   plan_i,           // plan being captured
  input logic       [ LeafW-1:0] leaf_i,           // stored leaf on the path

  // ROWS
  output logic [    LeafW-1:0] rsp_data_o,       // answer shifted to the unit read
  output logic [     RowW-1:0] node_o,
  output logic [     RowW-1:0] parent_o,
  output logic [     RowW-1:0] conv_o,           // converted node before its edit
  output logic [    LeafW-1:0] collapse_leaf_o,
  output logic [PairLeafW-1:0] bottom_leaf_o,

  // DECODE
  output node_facts_t              node_facts_o,
  output node_facts_t              parent_facts_o,
  output logic                     leaf_same_o,
  output logic        [  RowW-1:0] leaf_new_hop_o,
  output logic        [  RowW-1:0] new_leaf_o,
  output logic        [LevelW-1:0] split_level_o,
  output bottom_t                  split_bottom_o
);

  // REGISTERS
  logic [     RowW-1:0] node_q;
  logic [     RowW-1:0] parent_q;
  logic [     RowW-1:0] conv_q;
  logic [    LeafW-1:0] collapse_leaf_q;
  logic [PairLeafW-1:0] bottom_leaf_q;

  // ANSWER COLUMN
  logic [     RowW-1:0] rsp_data;

  always_comb begin
    logic [3:0] column;
    column   = (state_i == StLeafWait) ? walk_i.leaf_ptr.addr[3:0] : walk_i.node_ptr.addr[3:0];
    rsp_data = bus_rsp_i.rdata >> (UnitW * 32'(column));
  end

  // NODE FACTS
  pys_lpm_upd_node_info u_node_info (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .node_i  (node_q),
    .bitmap_i(walk_i.node_ptr.code == CODE_BITMAP),
    .pos_i   (cur_pos_i),
    .index_i (cur_byte_i),
    .facts_o (node_facts_o)
  );

  pys_lpm_upd_node_info u_parent_info (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .node_i  (parent_q),
    .bitmap_i(parent_bitmap_i),
    .pos_i   (8'd1),
    .index_i (parent_byte_i),
    .facts_o (parent_facts_o)
  );

  // LIST TO BITMAP
  // The conversion takes two cycles. Its quarter counts are taken in StInfo
  // from node_q, which holds until the next node read, and conv_q in StDecode.
  bitmap_node_t conv_node;

  pys_lpm_upd_list_conv u_list_conv (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .count_i (state_i == StInfo),
    .list_i  (list_node_t'(node_q[$bits(list_node_t)-1:0])),
    .family_i(cmd_i.family),
    .bitmap_o(conv_node)
  );

  // STORED LEAF
  logic [PairLeafW-1:0] split_leaf;

  pys_lpm_upd_split u_split (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .check_i      ((state_i == StLeafDecode) && (cmd_i.op == OP_INSERT)),
    .leaf_i       (leaf_i),
    .cmd_i        (cmd_i),
    .leaf_root_i  (walk_i.leaf_root),
    .level_i      (walk_i.level),
    .split_level_i(split_level_i),
    .same_o       (leaf_same_o),
    .new_hop_o    (leaf_new_hop_o),
    .new_leaf_o   (new_leaf_o),
    .split_level_o(split_level_o),
    .bottom_o     (split_bottom_o),
    .bottom_leaf_o(split_leaf)
  );

  // REMAINING ROUTE OF A COLLAPSE
  logic [LeafW-1:0] collapse_leaf;

  pys_lpm_upd_collapse u_collapse (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .check_i ((state_i == StCollapseWait) && rsp_read_i),
    .family_i(cmd_i.family),
    .key_i   (cmd_i.prefix),
    .level_i (walk_i.level),
    .child_i (walk_i.collapse_child),
    .pos_i   (walk_i.collapse_pos),
    .column_i(walk_i.leaf_ptr.addr[3:0]),
    .lane_i  (walk_i.hop_index[2:0]),
    .rdata_i (bus_rsp_i.rdata),
    .leaf_o  (collapse_leaf)
  );

  // ROW REGISTERS
  always_ff @(posedge clk_i) begin
    if ((state_i == StNodeWait) && rsp_read_i) begin
      node_q <= (walk_i.node_ptr.code == CODE_BITMAP) ? rsp_data :
          RowW'(rsp_data[$bits(list_node_t)-1:0]);
    end
    if (capture_i && descend_i) begin
      parent_q <= node_q;
    end
    if ((state_i == StDecode) && (plan_i == PlanConvert)) begin
      conv_q <= RowW'(conv_node);
    end
    if (state_i == StLeafDecode) begin
      bottom_leaf_q <= split_leaf;
    end
    if ((state_i == StCollapseWait) && rsp_read_i) begin
      collapse_leaf_q <= collapse_leaf;
    end
  end

  // OUTPUTS
  assign rsp_data_o      = rsp_data[LeafW-1:0];
  assign node_o          = node_q;
  assign parent_o        = parent_q;
  assign conv_o          = conv_q;
  assign collapse_leaf_o = collapse_leaf_q;
  assign bottom_leaf_o   = bottom_leaf_q;

  // ASSERTIONS
  `PYS_ASSERT(node_answer_known_a, ((state_i == StNodeWait) && rsp_read_i) |-> !$isunknown
                                   (walk_i.node_ptr.code), clk_i, rst_ni)

endmodule
