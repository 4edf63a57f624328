// Array edits and frees of a node that changes kind, from list to bitmap node or back.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_kind
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock and reset serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic        clk_i,
  input  logic        rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  input  upd_state_e  state_i,
  // Records come in whole and only some of their fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  cmd_t        cmd_i,
  input  walk_t       walk_i,
  input  node_facts_t facts_i,   // the node that changes kind
  input  node_facts_t parent_i,  // its parent
  /* verilator lint_on UNUSEDSIGNAL */
  output plan_t       plan_o     // only the edits, anchor and first three frees are meaningful
);

  logic       shrink;
  logic [4:0] leaf_units;
  logic       reserve;

  assign shrink     = walk_i.node_ptr.code == CODE_BITMAP;
  assign leaf_units = (cmd_i.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);

  // Inserts never use the reserve, and the blocks of a shrink are asked for without it so that a
  // shrink can never be the reason for a no-memory completion.
  assign reserve    = 1'b0;

  always_comb begin
    logic [   CountW-1:0] count;
    logic [   CountW-1:0] below;
    logic [UnitAddrW-1:0] base;
    logic [   StageW-1:0] hi;

    plan_o = '0;
    plan_o.conv_leaf = (state_i == StLeafDecode)
                    || ({1'b0, cmd_i.len} > ({1'b0, walk_i.level, 3'b000} + 9'd8));
    count = '0;
    below = '0;
    base = '0;

    // A standalone node at level 0 sits before the stages of its children
    hi = stage_limit(cmd_i.family, '0);
    if (facts_i.has_leaf && (facts_i.leaf_stage - 1'b1 < hi)) begin
      hi = facts_i.leaf_stage - 1'b1;
    end
    if (facts_i.has_internal && (facts_i.int_stage - 1'b1 < hi)) begin
      hi = facts_i.int_stage - 1'b1;
    end

    if (!shrink) begin
      plan_o.ins.need    = 1'b1;
      plan_o.anchor_root = (walk_i.level == '0);
      plan_o.ins.elem    = 5'(BitmapUnits);
      if (walk_i.level == '0) begin
        // B is asked for first in the list's own bank, which holds the list's reservation for it
        plan_o.ins.req = bank_req(walk_i.node_ptr.stage, walk_i.node_ptr.stage, PLACE_EARLY,
                                  AllocSizeW'(BitmapUnits), reserve);
        plan_o.ins.req.covered = 1'b1;
        plan_o.ins_alt = bank_req('0, hi, PLACE_EARLY, AllocSizeW'(BitmapUnits), reserve);
        plan_o.alt_refused = 1'b1;
        plan_o.ins.count = '0;
        plan_o.fix_valid[0] = 1'b1;
        plan_o.fix[0] = block(MEM_BANK, walk_i.node_ptr.stage, AllocAddrW'(walk_i.node_ptr.addr),
                              AllocSizeW'(ListUnits), ResvW'(RootListResv));
      end else begin
        count = parent_i.group_count[CODE_BITMAP];
        plan_o.ins.req = copy_req(
          cmd_i.family, CODE_BITMAP, parent_i.int_stage, scale(count + 1'b1, 5'(BitmapUnits)),
          reserve, !shrink
        );
        plan_o.ins.src = AllocAddrW'(parent_i.group_base[CODE_BITMAP]);
        plan_o.ins.count = count;
        plan_o.ins.rank = parent_i.group_rank[CODE_BITMAP];
        plan_o.fix_valid[1] = count != '0;
        plan_o.fix[1] = block(
          MEM_BANK,
          parent_i.int_stage,
          AllocAddrW'(parent_i.group_base[CODE_BITMAP]),
          scale(
            count, 5'(BitmapUnits)),
          array_resv(
            cmd_i.family, CODE_BITMAP, scale(count, 5'(BitmapUnits)))
        );
        count = parent_i.group_count[CODE_LIST];
        plan_o.rem.need = count > CountW'(1);
        plan_o.rem.req = copy_req(
          cmd_i.family, CODE_LIST, parent_i.int_stage, scale(count - 1'b1, 5'(ListUnits)), reserve,
          !shrink
        );
        plan_o.rem.src = AllocAddrW'(parent_i.group_base[CODE_LIST]);
        plan_o.rem.count = count;
        plan_o.rem.rank = parent_i.group_rank[CODE_LIST];
        plan_o.rem.elem = 5'(ListUnits);
        plan_o.fix_valid[0] = 1'b1;
        plan_o.fix[0] = block(
          MEM_BANK,
          parent_i.int_stage,
          AllocAddrW'(parent_i.group_base[CODE_LIST]),
          scale(
            count, 5'(ListUnits)),
          array_resv(
            cmd_i.family, CODE_LIST, scale(count, 5'(ListUnits)))
        );
      end

      plan_o.conv.need      = 1'b1;
      plan_o.conv_from_prev = 1'b0;
      if (plan_o.conv_leaf) begin
        count = facts_i.leaf_quarter_count;
        below = facts_i.leaf_quarter_below;
        base  = facts_i.group_base[CODE_LEAF] + UnitAddrW'(scale(below, leaf_units));
        if (facts_i.has_leaf) begin
          plan_o.conv.req = copy_req(
            cmd_i.family, CODE_LEAF, facts_i.leaf_stage, scale(count + 1'b1, leaf_units), reserve,
            1'b1
          );
        end else begin
          plan_o.conv.req = first_leaf_req(
            cmd_i.family, parent_i.int_stage, scale(count + 1'b1, leaf_units), reserve
          );
          plan_o.conv_from_prev = (walk_i.level == '0);
        end
        plan_o.conv.src = AllocAddrW'(base);
        plan_o.conv.count = count;
        plan_o.conv.rank = facts_i.group_rank[CODE_LEAF] - below;
        plan_o.conv.elem = leaf_units;
        plan_o.fix_valid[2] = count != '0;
        plan_o.fix[2] =
            block(MEM_BANK, facts_i.leaf_stage, AllocAddrW'(base), scale(count, leaf_units));
      end else begin
        count = facts_i.prefix_count;
        plan_o.conv.req = result_req(AllocSizeW'(count + 1'b1), reserve);
        plan_o.conv.src = AllocAddrW'(facts_i.result_base);
        plan_o.conv.count = count;
        plan_o.conv.rank = facts_i.prefix_rank;
        plan_o.conv.elem = 5'd1;
        plan_o.fix_valid[2] = count != '0;
        plan_o.fix[2] = block(MEM_RESULT, '0, AllocAddrW'(facts_i.result_base), AllocSizeW'(count));
      end
    end else begin
      // The list takes the parent's list array and the bitmap node leaves its bitmap array
      plan_o.ins.need    = 1'b1;
      plan_o.anchor_root = (walk_i.level == '0);
      plan_o.ins.elem    = 5'(ListUnits);
      if (walk_i.level == '0) begin
        plan_o.ins.req = bank_req('0, hi, PLACE_EARLY, AllocSizeW'(ListUnits), reserve);
        plan_o.ins.req.resv = ResvW'(RootListResv);
        plan_o.ins.count = '0;
        plan_o.fix_valid[0] = 1'b1;
        plan_o.fix[0] = block(
          MEM_BANK,
          walk_i.node_ptr.stage,
          AllocAddrW'(walk_i.node_ptr.addr),
          AllocSizeW'(BitmapUnits)
        );
      end else begin
        count = parent_i.group_count[CODE_LIST];
        plan_o.ins.req = copy_req(
          cmd_i.family, CODE_LIST, parent_i.int_stage, scale(count + 1'b1, 5'(ListUnits)), reserve,
          !shrink
        );
        plan_o.ins.src = AllocAddrW'(parent_i.group_base[CODE_LIST]);
        plan_o.ins.count = count;
        plan_o.ins.rank = parent_i.group_rank[CODE_LIST];
        plan_o.fix_valid[1] = count != '0;
        plan_o.fix[1] = block(
          MEM_BANK,
          parent_i.int_stage,
          AllocAddrW'(parent_i.group_base[CODE_LIST]),
          scale(
            count, 5'(ListUnits)),
          array_resv(
            cmd_i.family, CODE_LIST, scale(count, 5'(ListUnits)))
        );
        count = parent_i.group_count[CODE_BITMAP];
        plan_o.rem.need = count > CountW'(1);
        plan_o.rem.req = copy_req(
          cmd_i.family, CODE_BITMAP, parent_i.int_stage, scale(count - 1'b1, 5'(BitmapUnits)),
          reserve, !shrink
        );
        plan_o.rem.src = AllocAddrW'(parent_i.group_base[CODE_BITMAP]);
        plan_o.rem.count = count;
        plan_o.rem.rank = parent_i.group_rank[CODE_BITMAP];
        plan_o.rem.elem = 5'(BitmapUnits);
        plan_o.fix_valid[0] = 1'b1;
        plan_o.fix[0] = block(
          MEM_BANK,
          parent_i.int_stage,
          AllocAddrW'(parent_i.group_base[CODE_BITMAP]),
          scale(
            count, 5'(BitmapUnits)),
          array_resv(
            cmd_i.family, CODE_BITMAP, scale(count, 5'(BitmapUnits)))
        );
      end

      // The result array is the one a plain delete builds, and keeps its block when the last
      // entry goes. Result blocks count in pairs, so that entry is freed only with a pair of its own.
      plan_o.result_base = facts_i.result_base;
      if (!plan_o.conv_leaf) begin
        count = facts_i.prefix_count;
        plan_o.conv.need = facts_i.prefix_rank != (count - 1'b1);
        plan_o.conv.req = result_req(AllocSizeW'(count - 1'b1), reserve);
        plan_o.conv.src = AllocAddrW'(facts_i.result_base);
        plan_o.conv.count = count;
        plan_o.conv.rank = facts_i.prefix_rank;
        plan_o.conv.elem = 5'd1;
        plan_o.fix_valid[2] = plan_o.conv.need || count[0];
        plan_o.fix[2] = plan_o.conv.need ? block(
          MEM_RESULT, '0, AllocAddrW'(facts_i.result_base), AllocSizeW'(count)
        ) : block(
          MEM_RESULT,
          '0,
          AllocAddrW'(facts_i.result_base) + AllocAddrW'(facts_i.prefix_rank),
          AllocSizeW'(1)
        );
      end
    end
  end

  `PYS_ASSERT(kind_change_on_node_a,
              (state_i == StDecode) |-> (walk_i.node_ptr.code inside {CODE_LIST, CODE_BITMAP}),
              clk_i, rst_ni)
  // A bitmap node below a parent sits in the parent's bitmap array
  `PYS_ASSERT(
      shrink_in_parent_array_a,
      ((state_i inside {StDecode, StLeafDecode}) && shrink && (cmd_i.op == OP_DELETE) && !walk_i.empty_mode && (walk_i.level != '0)) |-> (parent_i.group_count[CODE_BITMAP] != '0),
      clk_i, rst_ni)

endmodule
