// Path registers of the update walk, with its row decoders, plan decision and walk checks.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_path
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e state_i,
  input cmd_t       cmd_i,
  input walk_t      walk_i,
  input plan_t      plan_i,
  input logic       no_shrink_i,
  input logic       rsp_read_i,
  input upd_rsp_t   bus_rsp_i,

  // DECISION
  output logic       capture_o,
  output upd_state_e state_o,
  output plan_t      plan_o,
  output walk_t      walk_o,
  output bottom_t    split_bottom_o,
  output logic       error_o,         // the walk met a node that no committed table holds

  // PATH
  output node_ptr_t                   parent_ptr_o,
  output node_facts_t                 facts_o,
  output node_ptr_t   [MaxLevels-1:0] path_ptr_o,
  output logic        [          7:0] cur_pos_o,
  output logic        [          7:0] cur_byte_o,

  // ROWS
  output logic [     RowW-1:0] node_o,
  output logic [     RowW-1:0] parent_o,
  output logic [     RowW-1:0] conv_o,
  output logic [    LeafW-1:0] collapse_leaf_o,
  output logic [PairLeafW-1:0] bottom_leaf_o,
  output logic [     RowW-1:0] new_leaf_o,
  output logic [     RowW-1:0] new_hop_o
);

  // REGISTERS
  node_ptr_t                   parent_ptr_q;
  node_facts_t                 facts_q;
  node_facts_t                 parent_facts_q;
  logic        [   LevelW-1:0] split_level_q;
  logic                        leaf_same_q;
  node_ptr_t   [MaxLevels-1:0] path_ptr_q;
  logic        [MaxLevels-1:0] path_single_q;
  logic        [          7:0] cur_pos_q;
  logic        [          7:0] cur_byte_q;
  logic        [          7:0] parent_byte_q;
  logic        [    LeafW-1:0] leaf_q;

  // KEY POSITION
  logic        [          7:0] cur_byte;
  logic        [          7:0] parent_byte;
  logic        [          2:0] cur_rel;
  logic        [          7:0] cur_pos;

  assign cur_byte    = key_byte(cmd_i.prefix, walk_i.level);
  assign parent_byte = key_byte(cmd_i.prefix, walk_i.level - 1'b1);
  assign cur_rel     = 3'(cmd_i.len - {1'b0, walk_i.level, 3'b000} - 8'd1);
  assign cur_pos     = prefix_pos(cur_byte, cur_rel);

  // WALK ROWS
  logic        [ LeafW-1:0] rsp_data;
  node_facts_t              node_facts;
  node_facts_t              parent_facts;
  logic                     leaf_same;
  logic        [LevelW-1:0] split_level;
  logic                     descend;

  pys_lpm_upd_walk u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state_i),
    .cmd_i          (cmd_i),
    .walk_i         (walk_i),
    .parent_bitmap_i(parent_ptr_q.code == CODE_BITMAP),
    .cur_pos_i      (cur_pos_q),
    .cur_byte_i     (cur_byte_q),
    .parent_byte_i  (parent_byte_q),
    .split_level_i  (split_level_q),
    .rsp_read_i     (rsp_read_i),
    .bus_rsp_i      (bus_rsp_i),
    .capture_i      (capture_o),
    .descend_i      (descend),
    .plan_i         (plan_o.plan),
    .leaf_i         (leaf_q),
    .rsp_data_o     (rsp_data),
    .node_o         (node_o),
    .parent_o       (parent_o),
    .conv_o         (conv_o),
    .collapse_leaf_o(collapse_leaf_o),
    .bottom_leaf_o  (bottom_leaf_o),
    .node_facts_o   (node_facts),
    .parent_facts_o (parent_facts),
    .leaf_same_o    (leaf_same),
    .leaf_new_hop_o (new_hop_o),
    .new_leaf_o     (new_leaf_o),
    .split_level_o  (split_level),
    .split_bottom_o (split_bottom_o)
  );

  // PLAN
  pys_lpm_upd_plan u_plan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_i      (state_i),
    .cmd_i        (cmd_i),
    .root_valid_i (rsp_read_i && (state_i == StRootWait)),
    .root_i       (root_entry_t'(bus_rsp_i.rdata[RootW-1:0])),
    .facts_i      (facts_q),
    .parent_i     (parent_facts_q),
    .same_i       (leaf_same_q),
    .split_start_i(split_bottom_o.start),
    .split_level_i(split_level_q),
    .path_ptr_i   (path_ptr_q),
    .path_single_i(path_single_q),
    .no_shrink_i  (no_shrink_i),
    .plan_i       (plan_i),
    .walk_i       (walk_i),
    .capture_o    (capture_o),
    .descend_o    (descend),
    .state_o      (state_o),
    .plan_o       (plan_o),
    .walk_o       (walk_o)
  );

  // WALK CHECKS
  logic       bad_pointer;  // the walk would follow a pointer to a stage that does not exist
  logic       bad_node;  // a node with no prefix and no child
  logic       bad_leaf;  // a leaf longer than its family allows
  logic [7:0] stored_len;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    leaf4_t stored4;  // only the length is checked here
    leaf6_t stored6;
    // verilator lint_on UNUSEDSIGNAL
    stored4    = leaf4_t'(leaf_q[$bits(leaf4_t)-1:0]);
    stored6    = leaf6_t'(leaf_q);
    stored_len = (cmd_i.family == FAM_IPV6) ? stored6.len : LenW'(stored4.len);
  end

  assign bad_pointer = capture_o
                    && (((state_o == StNodeRead) && (walk_o.node_ptr.stage > LastStage))
                     || ((state_o == StLeafRead) && (walk_o.leaf_ptr.stage > LastStage)));
  assign bad_node = (state_i == StInfo) && (node_facts.entries == '0);
  assign bad_leaf = (state_i == StLeafPrep)
                 && (stored_len > ((cmd_i.family == FAM_IPV6) ? 8'd128 : 8'd32));
  assign error_o = bad_pointer || bad_node || bad_leaf;

  // PATH STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_ptr_q   <= '0;
      facts_q        <= '0;
      parent_facts_q <= '0;
      split_level_q  <= '0;
      leaf_same_q    <= 1'b0;
      path_ptr_q     <= '0;
      path_single_q  <= '0;
      cur_pos_q      <= 8'd1;
      cur_byte_q     <= '0;
      parent_byte_q  <= '0;
    end else begin
      if (capture_o && descend) begin
        parent_ptr_q <= walk_i.node_ptr;
      end

      unique case (state_i)
        StNodeWait: begin
          // The walk level is settled here, so the node decode starts from registers
          cur_pos_q     <= cur_pos;
          cur_byte_q    <= cur_byte;
          parent_byte_q <= parent_byte;
        end

        StInfo: begin
          facts_q                     <= node_facts;
          parent_facts_q              <= parent_facts;
          path_ptr_q[walk_i.level]    <= walk_i.node_ptr;
          path_single_q[walk_i.level] <= node_facts.single;
        end

        StLeafPrep: begin
          split_level_q <= split_level;
          leaf_same_q   <= leaf_same;
        end

        default: begin
        end
      endcase
    end
  end

  // STORED LEAF
  always_ff @(posedge clk_i) begin
    if ((state_i == StLeafWait) && rsp_read_i) begin
      leaf_q <= (cmd_i.family == FAM_IPV6) ? rsp_data[LeafW-1:0] : LeafW'(rsp_data[UnitW-1:0]);
    end
  end

  // OUTPUTS
  assign parent_ptr_o = parent_ptr_q;
  assign facts_o      = facts_q;
  assign path_ptr_o   = path_ptr_q;
  assign cur_pos_o    = cur_pos_q;
  assign cur_byte_o   = cur_byte_q;

  // ASSERTIONS
  `PYS_ASSERT(descend_on_capture_a, descend |-> capture_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(capture_known_a, capture_o, clk_i, rst_ni)

endmodule
