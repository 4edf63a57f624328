// Comparison of a stored leaf with a new prefix and layout of the node where they part.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_split
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock, reset and check_i serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    check_i,        // bottom layout is in use
  // verilator lint_on UNUSEDSIGNAL
  input  logic    [    LeafW-1:0] leaf_i,
  input  cmd_t                    cmd_i,
  input  logic                    leaf_root_i,
  input  logic    [   LevelW-1:0] level_i,        // level of the node that holds the leaf
  input  logic    [   LevelW-1:0] split_level_i,  // registered split_level_o
  output logic                    same_o,
  output logic    [     RowW-1:0] new_hop_o,      // stored leaf with the new next hop
  output logic    [     RowW-1:0] new_leaf_o,     // leaf of the new prefix
  output logic    [   LevelW-1:0] split_level_o,
  output bottom_t                 bottom_o,
  output logic    [PairLeafW-1:0] bottom_leaf_o
);

  logic [         4:0] leaf_units;
  logic [    KeyW-1:0] leaf_key;
  logic [    LenW-1:0] leaf_len;
  logic [NextHopW-1:0] leaf_nh;
  logic [    KeyW-1:0] key;
  logic [    LenW-1:0] len;

  assign key        = cmd_i.prefix;
  assign len        = cmd_i.len;
  assign leaf_units = (cmd_i.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);

  // STORED AND NEW LEAF
  always_comb begin
    leaf4_t stored4;
    leaf6_t stored6;
    leaf4_t fresh4;
    leaf6_t fresh6;
    stored4 = leaf4_t'(leaf_i[$bits(leaf4_t)-1:0]);
    stored6 = leaf6_t'(leaf_i);
    fresh4  = '{prefix: key[KeyW-1-:32], len: len[5:0], spare: '0, nh: cmd_i.nh};
    fresh6  = '{prefix: key, len: len, spare: '0, nh: cmd_i.nh};
    if (cmd_i.family == FAM_IPV6) begin
      leaf_key   = stored6.prefix;
      leaf_len   = stored6.len;
      leaf_nh    = stored6.nh;
      stored6.nh = cmd_i.nh;
      new_hop_o  = RowW'(stored6);
      new_leaf_o = RowW'(fresh6);
    end else begin
      leaf_key   = {stored4.prefix, 96'b0};
      leaf_len   = LenW'(stored4.len);
      leaf_nh    = stored4.nh;
      stored4.nh = cmd_i.nh;
      new_hop_o  = RowW'(stored4);
      new_leaf_o = RowW'(fresh4);
    end
    same_o = (leaf_key == key) && (leaf_len == len);
  end

  // LEVEL WHERE THEY PART
  // Both share every key byte above the first level at which either ends or
  // they differ, so one list node is placed per shared level.
  always_comb begin
    logic [  KeyW-1:0] diff;
    logic [       7:0] shared;
    logic [LevelW-1:0] level;
    diff   = leaf_key ^ key;
    shared = 8'(KeyW);
    for (int b = KeyW - 1; b >= 0; b--) begin
      if (diff[KeyW-1-b]) begin
        shared = 8'(b);
      end
    end
    if (leaf_len < shared) begin
      shared = leaf_len;
    end
    if (len < shared) begin
      shared = len;
    end
    bottom_o.start = leaf_root_i ? '0 : level_i + 1'b1;
    level          = LevelW'((shared - 8'd1) >> 3);
    split_level_o  = (level < bottom_o.start) ? bottom_o.start : level;
  end

  // BOTTOM NODE
  always_comb begin
    logic [      8:0] row_end;
    logic             old_internal;
    logic             new_internal;
    logic [      7:0] old_byte;
    logic [      7:0] new_byte;
    logic [      7:0] old_pos;
    logic [      7:0] new_pos;
    logic [LeafW-1:0] old_leaf;
    logic [LeafW-1:0] add_leaf;

    row_end = {1'b0, split_level_i, 3'b000} + 9'd8;
    old_internal = {1'b0, leaf_len} <= row_end;
    new_internal = {1'b0, len} <= row_end;
    old_byte = key_byte(leaf_key, split_level_i);
    new_byte = key_byte(key, split_level_i);
    old_pos = prefix_pos(old_byte, 3'(leaf_len - row_end[7:0] + 8'd7));
    new_pos = prefix_pos(new_byte, 3'(len - row_end[7:0] + 8'd7));

    bottom_o.entry[0] = old_internal ?
    '{is_child: 1'b0, code: CODE_NONE, value: old_pos}
    :
    '{is_child: 1'b1, code: CODE_LEAF, value: old_byte};
    bottom_o.entry[1] = new_internal ?
    '{is_child: 1'b0, code: CODE_NONE, value: new_pos}
    :
    '{is_child: 1'b1, code: CODE_LEAF, value: new_byte};

    // Results
    bottom_o.result_count = 2'(old_internal) + 2'(new_internal);
    bottom_o.result_need = old_internal || new_internal;
    if (old_internal && new_internal) begin
      bottom_o.result = (old_pos < new_pos) ? {cmd_i.nh, leaf_nh} : {leaf_nh, cmd_i.nh};
    end else if (old_internal) begin
      bottom_o.result = PairResultW'(leaf_nh);
    end else begin
      bottom_o.result = PairResultW'(cmd_i.nh);
    end

    // Leaves in index order
    old_leaf            = (cmd_i.family == FAM_IPV6) ? leaf_i : LeafW'(leaf_i[UnitW-1:0]);
    add_leaf            = new_leaf_o[LeafW-1:0];
    bottom_o.leaf_need  = !old_internal || !new_internal;
    bottom_o.leaf_units = (!old_internal && !new_internal) ? {leaf_units[3:0], 1'b0} : leaf_units;
    if (!old_internal && !new_internal) begin
      if (cmd_i.family == FAM_IPV6) begin
        bottom_leaf_o = (old_byte < new_byte) ? {add_leaf, old_leaf} : {old_leaf, add_leaf};
      end else begin
        bottom_leaf_o = (old_byte < new_byte)
                      ? PairLeafW'({add_leaf[UnitW-1:0], old_leaf[UnitW-1:0]})
                      : PairLeafW'({old_leaf[UnitW-1:0], add_leaf[UnitW-1:0]});
      end
    end else if (!old_internal) begin
      bottom_leaf_o = PairLeafW'(old_leaf);
    end else begin
      bottom_leaf_o = PairLeafW'(add_leaf);
    end
  end

  logic unused_cmd;
  assign unused_cmd = ^{cmd_i.malformed, cmd_i.op, cmd_i.vrf, cmd_i.tag, new_leaf_o[RowW-1:LeafW],
                        new_hop_o[RowW-1:LeafW]};

  `PYS_ASSERT(
      parted_a,
      (check_i && !same_o && bottom_o.entry[0].is_child && bottom_o.entry[1].is_child) |-> (bottom_o.entry[0].value != bottom_o.entry[1].value),
      clk_i, rst_ni)
  `PYS_ASSERT(distinct_a, (check_i && !same_o) |-> (bottom_o.entry[0] != bottom_o.entry[1]), clk_i,
              rst_ni)

endmodule
