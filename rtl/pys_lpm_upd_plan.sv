// Decision of the update case from the root entry, a node or a leaf, as a plan for the build.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_plan
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock and reset serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  input  upd_state_e                  state_i,
  input  cmd_t                        cmd_i,
  input  logic                        root_valid_i,   // root entry answered this cycle
  input  root_entry_t                 root_i,
  input  node_facts_t                 facts_i,        // node at the walk level
  input  node_facts_t                 parent_i,       // its parent
  input  logic                        same_i,         // stored leaf holds the prefix
  input  logic        [   LevelW-1:0] split_start_i,
  input  logic        [   LevelW-1:0] split_level_i,
  input  node_ptr_t   [MaxLevels-1:0] path_ptr_i,
  input  logic        [MaxLevels-1:0] path_single_i,
  input  logic                        no_shrink_i,    // a collapse or shrink was refused memory
  input  plan_t                       plan_i,
  input  walk_t                       walk_i,
  output logic                        capture_o,
  output logic                        descend_o,
  output upd_state_e                  state_o,
  output plan_t                       plan_o,
  output walk_t                       walk_o
);

  // COMMAND VIEW
  logic [KeyW-1:0] key;
  logic [LenW-1:0] len;
  logic            is_insert;
  logic [     4:0] leaf_units;
  logic            cur_internal;

  assign key          = cmd_i.prefix;
  assign len          = cmd_i.len;
  assign is_insert    = (cmd_i.op == OP_INSERT);
  assign leaf_units   = (cmd_i.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);
  assign cur_internal = {1'b0, len} <= ({1'b0, walk_i.level, 3'b000} + 9'd8);

  // COLLAPSE CHECK
  // A list left with one prefix or one leaf child collapses into a leaf
  list_entry_t removed;
  list_entry_t other;
  logic        collapse;

  always_comb begin
    logic [7:0] kbyte;
    kbyte = key_byte(key, walk_i.level);
    if (state_i == StLeafDecode) begin
      removed = '{is_child: 1'b1, code: CODE_LEAF, value: kbyte};
    end else begin
      removed = '{
          is_child: 1'b0,
          code: CODE_NONE,
          value: prefix_pos(kbyte, 3'(len - {1'b0, walk_i.level, 3'b000} - 8'd1))
      };
    end
    other = (facts_i.pair_entry[0] == removed) ? facts_i.pair_entry[1] : facts_i.pair_entry[0];
    collapse = !is_insert && !no_shrink_i && !walk_i.empty_mode
            && (walk_i.node_ptr.code == CODE_LIST) && facts_i.pair
            && (!other.is_child || (other.code == CODE_LEAF));
  end

  // KIND CHANGE
  // Only the edits, anchor and first frees of this plan are taken
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t kind;
  /* verilator lint_on UNUSEDSIGNAL */

  pys_lpm_upd_kind u_kind (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .state_i (state_i),
    .cmd_i   (cmd_i),
    .walk_i  (walk_i),
    .facts_i (facts_i),
    .parent_i(parent_i),
    .plan_o  (kind)
  );

  // SHRINK CHECK
  // A bitmap node left with few entries, or with one list or bitmap child, goes back to a list. A
  // bitmap node left with one prefix or leaf is not collapsed and stays as it is.
  logic              shrink;
  logic [CountW-1:0] entries_left;

  assign entries_left = facts_i.entries - 1'b1;
  assign shrink = !is_insert && !no_shrink_i && !walk_i.empty_mode
               && (walk_i.node_ptr.code == CODE_BITMAP) && (entries_left <= CountW'(ShrinkEntries))
               && ((entries_left > CountW'(1)) || ((entries_left == CountW'(1)) && facts_i.has_internal));

  // EMPTIED PATH
  // The anchor is the deepest node above the emptied one that keeps other entries
  logic              empty_found;
  logic [LevelW-1:0] empty_anchor;

  always_comb begin
    empty_found  = 1'b0;
    empty_anchor = '0;
    for (int l = 0; l < MaxLevels; l++) begin
      if ((l < 32'(walk_i.level)) && !path_single_i[l]) begin
        empty_found  = 1'b1;
        empty_anchor = LevelW'(l);
      end
    end
  end

  // A node below a bitmap node keeps its own children two stages on
  logic parent_bitmap;

  always_comb begin
    logic [LevelW-1:0] parent_level;
    parent_level  = walk_i.level - 1'b1;
    parent_bitmap = (walk_i.level != '0) && (path_ptr_i[parent_level].code == CODE_BITMAP);
  end

  // DECISION
  always_comb begin
    logic                        reserve;
    node_ptr_t                   root_ptr;
    code_e                       code;
    logic        [          4:0] elem;
    logic        [   StageW-1:0] stage;
    logic        [   CountW-1:0] count;
    logic        [   CountW-1:0] rank;
    logic        [UnitAddrW-1:0] base;
    logic                        first_end;
    logic                        last_end;
    int unsigned                 rem_slot;

    reserve   = !is_insert;
    first_end = 1'b0;
    last_end  = 1'b0;
    rem_slot  = 0;

    state_o   = state_i;
    capture_o = 1'b0;
    descend_o = 1'b0;
    plan_o    = plan_i;
    walk_o    = walk_i;

    root_ptr  = key[KeyW-1] ? walk_o.root.root1 : walk_o.root.root0;
    code      = facts_i.code;
    elem      = code_units(code, leaf_units);
    stage     = '0;
    count     = '0;
    rank      = '0;
    base      = '0;

    unique case (state_i)
      // ROOT ENTRY
      StRootWait: begin
        if (root_valid_i) begin
          capture_o   = 1'b1;
          walk_o.root = root_entry_t'(root_i);
          root_ptr    = key[KeyW-1] ? walk_o.root.root1 : walk_o.root.root0;
          if (len == '0) begin
            if (is_insert || walk_o.root.def_valid) begin
              plan_o.plan = PlanRootDefault;
              plan_o.status = !is_insert ? ST_DELETED
                            : (walk_o.root.def_valid ? ST_REPLACED : ST_INSERTED);
              state_o = StCommit;
            end else begin
              plan_o.status = ST_NOT_FOUND;
              state_o       = StFinish;
            end
          end else begin
            unique case (root_ptr.code)
              CODE_NONE: begin
                if (is_insert) begin
                  plan_o.plan = PlanRootLeaf;
                  plan_o.status = ST_INSERTED;
                  plan_o.ins.need = 1'b1;
                  plan_o.ins.req =
                      bank_req('0, LastStage, PLACE_EMPTY, AllocSizeW'(leaf_units), reserve);
                  plan_o.ins.count = '0;
                  plan_o.ins.elem = leaf_units;
                  state_o = StAlloc;
                end else begin
                  plan_o.status = ST_NOT_FOUND;
                  state_o       = StFinish;
                end
              end
              CODE_LEAF: begin
                walk_o.leaf_ptr  = root_ptr;
                walk_o.leaf_root = 1'b1;
                state_o          = StLeafRead;
              end
              default: begin
                walk_o.node_ptr = root_ptr;
                walk_o.level    = '0;
                state_o         = StNodeRead;
              end
            endcase
          end
        end
      end

      // LIST OR BITMAP NODE
      StDecode: begin
        capture_o = 1'b1;
        if (walk_i.empty_mode && (plan_i.plan == PlanCollapse)) begin
          // The chain below leaves the internal array and its leaf joins the leaf array
          count = facts_i.group_count[code];
          base = facts_i.group_base[code];
          plan_o.rem.need = count > CountW'(1);
          plan_o.rem.req = copy_req(cmd_i.family, code, facts_i.int_stage,
                                    scale(count - 1'b1, elem), 1'b0, 1'b0);
          plan_o.rem.src = AllocAddrW'(base);
          plan_o.rem.count = count;
          plan_o.rem.rank = facts_i.group_rank[code];
          plan_o.rem.elem = elem;
          plan_o.fix_valid[0] = 1'b1;
          plan_o.fix[0] = block(MEM_BANK, facts_i.int_stage, AllocAddrW'(base), scale(count, elem),
                                array_resv(cmd_i.family, code, scale(count, elem)));

          count = facts_i.group_count[CODE_LEAF];
          base = facts_i.group_base[CODE_LEAF];
          plan_o.ins.need = 1'b1;
          plan_o.ins.req = facts_i.has_leaf ? copy_req(
            cmd_i.family, CODE_LEAF, facts_i.leaf_stage, scale(count + 1'b1, leaf_units), 1'b0, 1'b0
          ) : first_leaf_req(
            cmd_i.family, walk_i.node_ptr.stage, scale(count + 1'b1, leaf_units), 1'b0
          );
          plan_o.ins.src = AllocAddrW'(base);
          plan_o.ins.count = count;
          plan_o.ins.rank = facts_i.group_rank[CODE_LEAF];
          plan_o.ins.elem = leaf_units;
          plan_o.fix_valid[1] = count != '0;
          plan_o.fix[1] =
              block(MEM_BANK, facts_i.leaf_stage, AllocAddrW'(base), scale(count, leaf_units));
          state_o = StAlloc;
        end else if (walk_i.empty_mode) begin
          // Unlink the child on the path from the anchor of an emptied path
          plan_o.plan = PlanChildDel;
          count = facts_i.group_count[code];
          stage = (code == CODE_LEAF) ? facts_i.leaf_stage : facts_i.int_stage;
          base = facts_i.group_base[code];
          plan_o.rem.need = count > CountW'(1);
          plan_o.rem.req = copy_req(cmd_i.family, code, stage, scale(count - 1'b1, elem), reserve,
                                    1'b0);
          plan_o.rem.src = AllocAddrW'(base);
          plan_o.rem.count = count;
          plan_o.rem.rank = facts_i.group_rank[code];
          plan_o.rem.elem = elem;
          plan_o.fix_valid[0] = 1'b1;
          plan_o.fix[0] = block(MEM_BANK, stage, AllocAddrW'(base), scale(count, elem),
                                array_resv(cmd_i.family, code, scale(count, elem)));
          state_o = StAlloc;
        end else if (cur_internal) begin
          count = facts_i.prefix_count;
          rank  = facts_i.prefix_rank;
          if (facts_i.present && is_insert) begin
            plan_o.plan   = PlanResultHop;
            plan_o.status = ST_REPLACED;
            state_o       = StCommit;
          end else if (facts_i.present && collapse) begin
            plan_o.plan   = PlanCollapse;
            plan_o.status = ST_DELETED;
            state_o       = StCollapseRead;
          end else if (facts_i.present && facts_i.single) begin
            plan_o.status = ST_DELETED;
            plan_o.fix_valid[1] = 1'b1;
            plan_o.fix[1] = block(MEM_RESULT, '0, AllocAddrW'(facts_i.result_base), AllocSizeW'(1));
            state_o = StEmpty;
          end else if (facts_i.present && shrink) begin
            plan_o.plan   = PlanShrink;
            plan_o.status = ST_DELETED;
            state_o       = StAlloc;
          end else if (facts_i.present) begin
            plan_o.plan = PlanPrefixDel;
            plan_o.status = ST_DELETED;
            plan_o.rem.need = count > CountW'(1);
            plan_o.rem.req = result_req(AllocSizeW'(count - 1'b1), reserve);
            plan_o.rem.src = AllocAddrW'(facts_i.result_base);
            plan_o.rem.count = count;
            plan_o.rem.rank = rank;
            plan_o.rem.elem = 5'd1;
            plan_o.fix_valid[0] = 1'b1;
            plan_o.fix[0] =
                block(MEM_RESULT, '0, AllocAddrW'(facts_i.result_base), AllocSizeW'(count));
            state_o = StAlloc;
          end else if (!is_insert) begin
            plan_o.status = ST_NOT_FOUND;
            state_o       = StFinish;
          end else if (facts_i.full) begin
            plan_o.plan      = PlanConvert;
            plan_o.conv_leaf = 1'b0;
            plan_o.status    = ST_INSERTED;
            state_o          = StAlloc;
          end else begin
            plan_o.plan = PlanPrefixAdd;
            plan_o.status = ST_INSERTED;
            plan_o.ins.need = 1'b1;
            plan_o.ins.req = result_req(AllocSizeW'(count + 1'b1), reserve);
            plan_o.ins.src = AllocAddrW'(facts_i.result_base);
            plan_o.ins.count = count;
            plan_o.ins.rank = rank;
            plan_o.ins.elem = 5'd1;
            plan_o.fix_valid[0] = count != '0;
            plan_o.fix[0] =
                block(MEM_RESULT, '0, AllocAddrW'(facts_i.result_base), AllocSizeW'(count));
            state_o = StAlloc;
          end
        end else begin
          unique case (code)
            CODE_NONE: begin
              if (!is_insert) begin
                plan_o.status = ST_NOT_FOUND;
                state_o       = StFinish;
              end else if (facts_i.full) begin
                plan_o.plan      = PlanConvert;
                plan_o.conv_leaf = 1'b1;
                plan_o.status    = ST_INSERTED;
                state_o          = StAlloc;
              end else begin
                plan_o.plan = PlanLeafAdd;
                plan_o.status = ST_INSERTED;
                count = facts_i.group_count[CODE_LEAF];
                base = facts_i.group_base[CODE_LEAF];
                plan_o.ins.need = 1'b1;
                plan_o.ins.req = facts_i.has_leaf ? copy_req(
                  cmd_i.family,
                  CODE_LEAF,
                  facts_i.leaf_stage,
                  scale(
                    count + 1'b1, leaf_units
                  ),
                  reserve,
                  1'b1
                ) : first_leaf_req(
                  cmd_i.family, walk_i.node_ptr.stage, scale(count + 1'b1, leaf_units), reserve
                );
                plan_o.ins.src = AllocAddrW'(base);
                plan_o.ins.count = count;
                plan_o.ins.rank = facts_i.group_rank[CODE_LEAF];
                plan_o.ins.elem = leaf_units;
                plan_o.fix_valid[0] = count != '0;
                plan_o.fix[0] = block(MEM_BANK, facts_i.leaf_stage, AllocAddrW'(base),
                                      scale(count, leaf_units));
                state_o = StAlloc;
              end
            end
            CODE_LEAF: begin
              walk_o.leaf_ptr.code = CODE_LEAF;
              walk_o.leaf_ptr.stage = facts_i.leaf_stage;
              walk_o.leaf_ptr.addr = facts_i.group_base[CODE_LEAF] +
                  UnitAddrW'(scale(facts_i.group_rank[CODE_LEAF], leaf_units));
              walk_o.leaf_root = 1'b0;
              state_o = StLeafRead;
            end
            default: begin
              descend_o = 1'b1;
              walk_o.node_ptr.code = code;
              walk_o.node_ptr.stage = facts_i.int_stage;
              walk_o.node_ptr.addr = facts_i.group_base[code] +
                  UnitAddrW'(scale(facts_i.group_rank[code], elem));
              walk_o.level = walk_i.level + 1'b1;
              state_o = StNodeRead;
            end
          endcase
        end
      end

      // LEAF
      StLeafDecode: begin
        capture_o = 1'b1;
        if (same_i && is_insert) begin
          plan_o.plan   = PlanLeafHop;
          plan_o.status = ST_REPLACED;
          state_o       = StCommit;
        end else if (same_i && walk_i.leaf_root) begin
          plan_o.plan = PlanRootClear;
          plan_o.status = ST_DELETED;
          plan_o.fix_valid[0] = 1'b1;
          plan_o.fix[0] = block(
            MEM_BANK,
            walk_i.leaf_ptr.stage,
            AllocAddrW'(walk_i.leaf_ptr.addr),
            AllocSizeW'(leaf_units)
          );
          state_o = StCommit;
        end else if (same_i && collapse) begin
          plan_o.plan   = PlanCollapse;
          plan_o.status = ST_DELETED;
          state_o       = StCollapseRead;
        end else if (same_i && facts_i.single) begin
          plan_o.status = ST_DELETED;
          plan_o.fix_valid[1] = 1'b1;
          plan_o.fix[1] = block(
            MEM_BANK,
            walk_i.leaf_ptr.stage,
            AllocAddrW'(walk_i.leaf_ptr.addr),
            AllocSizeW'(leaf_units)
          );
          state_o = StEmpty;
        end else if (same_i && shrink) begin
          plan_o.plan   = PlanShrink;
          plan_o.status = ST_DELETED;
          state_o       = StAlloc;
        end else if (same_i) begin
          plan_o.plan = PlanChildDel;
          plan_o.status = ST_DELETED;
          count = facts_i.group_count[CODE_LEAF];
          base = facts_i.group_base[CODE_LEAF];
          plan_o.rem.need = count > CountW'(1);
          plan_o.rem.req = copy_req(
            cmd_i.family, CODE_LEAF, facts_i.leaf_stage, scale(count - 1'b1, leaf_units), reserve,
            1'b0
          );
          plan_o.rem.src = AllocAddrW'(base);
          plan_o.rem.count = count;
          plan_o.rem.rank = facts_i.group_rank[CODE_LEAF];
          plan_o.rem.elem = leaf_units;
          plan_o.fix_valid[0] = 1'b1;
          plan_o.fix[0] =
              block(MEM_BANK, facts_i.leaf_stage, AllocAddrW'(base), scale(count, leaf_units));
          state_o = StAlloc;
        end else if (!is_insert) begin
          plan_o.status = ST_NOT_FOUND;
          state_o       = StFinish;
        end else begin
          plan_o.plan        = PlanSplit;
          plan_o.status      = ST_INSERTED;
          plan_o.anchor_root = walk_i.leaf_root;
          plan_o.chain_count = LogIdxW'(split_level_i - split_start_i) + 1'b1;
          plan_o.ins.need    = 1'b1;
          plan_o.ins.elem    = 5'(ListUnits);
          if (walk_i.leaf_root) begin
            plan_o.ins.req = bank_req('0, stage_limit(cmd_i.family, '0), PLACE_EARLY,
                                      AllocSizeW'(ListUnits), reserve);
            plan_o.ins.req.resv = ResvW'(RootListResv);
            plan_o.ins.count = '0;
            plan_o.fix_valid[0] = 1'b1;
            plan_o.fix[0] = block(
              MEM_BANK,
              walk_i.leaf_ptr.stage,
              AllocAddrW'(walk_i.leaf_ptr.addr),
              AllocSizeW'(leaf_units)
            );
          end else begin
            count = facts_i.group_count[CODE_LIST];
            base = facts_i.group_base[CODE_LIST];
            plan_o.ins.req = facts_i.has_internal ? copy_req(
              cmd_i.family,
              CODE_LIST,
              facts_i.int_stage,
              scale(
                count + 1'b1, 5'(ListUnits)
              ),
              reserve,
              1'b1
            ) : first_internal_req(
              cmd_i.family,
              walk_i.node_ptr.stage,
              parent_bitmap,
              stage_limit(
                cmd_i.family, split_start_i
              ),
              scale(
                count + 1'b1, 5'(ListUnits)
              ),
              reserve
            );
            plan_o.ins_alt = room_req(plan_o.ins.req, stage_limit(cmd_i.family, split_start_i));
            plan_o.alt_unadmitted = !facts_i.has_internal && (cmd_i.family == FAM_IPV6);
            plan_o.ins.src = AllocAddrW'(base);
            plan_o.ins.count = count;
            plan_o.ins.rank = facts_i.group_rank[CODE_LIST];
            plan_o.fix_valid[0] = count != '0;
            plan_o.fix[0] = block(MEM_BANK, facts_i.int_stage, AllocAddrW'(base),
                                  scale(count, 5'(ListUnits)),
                                  array_resv(cmd_i.family, CODE_LIST, scale(count, 5'(ListUnits))));
            count = facts_i.group_count[CODE_LEAF];
            base = facts_i.group_base[CODE_LEAF];
            plan_o.rem.need = count > CountW'(1);
            plan_o.rem.req = copy_req(
              cmd_i.family, CODE_LEAF, facts_i.leaf_stage, scale(count - 1'b1, leaf_units), reserve,
              1'b1
            );
            plan_o.rem.src = AllocAddrW'(base);
            plan_o.rem.count = count;
            plan_o.rem.rank = facts_i.group_rank[CODE_LEAF];
            plan_o.rem.elem = leaf_units;
            plan_o.fix_valid[1] = 1'b1;
            plan_o.fix[1] =
                block(MEM_BANK, facts_i.leaf_stage, AllocAddrW'(base), scale(count, leaf_units));
          end
          state_o = StAlloc;
        end
      end

      // EMPTIED NODE
      StEmpty: begin
        capture_o = 1'b1;
        if (!empty_found && (plan_i.plan == PlanCollapse)) begin
          // Every node on the path holds one entry, so the leaf hangs from the root pointer
          plan_o.anchor_root = 1'b1;
          plan_o.ins.need    = 1'b1;
          plan_o.ins.req     = bank_req('0, LastStage, PLACE_EMPTY, AllocSizeW'(leaf_units), 1'b0);
          plan_o.ins.count   = '0;
          plan_o.ins.elem    = leaf_units;
          plan_o.path_free   = 1'b1;
          plan_o.path_lo     = '0;
          plan_o.path_hi     = walk_i.level;
          state_o            = StAlloc;
        end else if (!empty_found) begin
          plan_o.plan      = PlanRootClear;
          plan_o.fix[0]    = plan_i.fix[1];
          plan_o.fix_valid = FixedFrees'(1);
          plan_o.path_free = 1'b1;
          plan_o.path_lo   = '0;
          plan_o.path_hi   = walk_i.level;
          state_o          = StCommit;
        end else begin
          walk_o.empty_mode = 1'b1;
          plan_o.path_lo    = {1'b0, empty_anchor} + 5'd2;
          plan_o.path_hi    = walk_i.level;
          plan_o.path_free  = ({1'b0, empty_anchor} + 5'd2) <= {1'b0, walk_i.level};
          walk_o.level      = empty_anchor;
          walk_o.node_ptr   = path_ptr_i[empty_anchor];
          state_o           = StNodeRead;
        end
      end

      default: begin
      end
    endcase

    // A full list grows into a bitmap node and a bitmap node with few entries shrinks to a list, each
    // replacing the node in its parent
    if (capture_o && (state_o == StAlloc)
        && ((plan_o.plan == PlanConvert) || (plan_o.plan == PlanShrink))) begin
      plan_o.ins            = kind.ins;
      plan_o.ins_alt        = kind.ins_alt;
      plan_o.alt_refused    = kind.alt_refused;
      plan_o.conv           = kind.conv;
      plan_o.rem            = kind.rem;
      plan_o.anchor_root    = kind.anchor_root;
      plan_o.conv_from_prev = kind.conv_from_prev;
      plan_o.conv_leaf      = kind.conv_leaf;
      plan_o.result_base    = kind.result_base;
      plan_o.fix_valid[2:0] = kind.fix_valid[2:0];
      plan_o.fix[2:0]       = kind.fix[2:0];
    end

    // The node that keeps one route is freed with both of its arrays, and that route is read
    if (capture_o && (state_o == StCollapseRead)) begin
      count = facts_i.group_count[CODE_LEAF];
      plan_o.fix_valid[2] = facts_i.prefix_count != '0;
      plan_o.fix[2] = block(MEM_RESULT, '0, AllocAddrW'(facts_i.result_base),
                            AllocSizeW'(facts_i.prefix_count));
      plan_o.fix_valid[3] = count != '0;
      plan_o.fix[3] = block(
        MEM_BANK,
        facts_i.leaf_stage,
        AllocAddrW'(facts_i.group_base[CODE_LEAF]),
        scale(
          count, leaf_units)
      );
      walk_o.collapse_child = other.is_child;
      walk_o.collapse_pos = other.value;
      walk_o.leaf_ptr.code = CODE_LEAF;
      walk_o.leaf_ptr.stage = facts_i.leaf_stage;
      walk_o.leaf_ptr.addr = facts_i.group_base[CODE_LEAF];
      walk_o.hop_index = facts_i.result_base;
      if (removed.is_child && (facts_i.group_rank[CODE_LEAF] == '0)) begin
        walk_o.leaf_ptr.addr = facts_i.group_base[CODE_LEAF] + UnitAddrW'(leaf_units);
      end
      if (!removed.is_child && (facts_i.prefix_rank == '0)) begin
        walk_o.hop_index = facts_i.result_base + 1'b1;
      end
    end

    // A removal at either end of a node array, or at the end of a result
    // array, leaves the other elements in place, so the array shrinks to a
    // slice of its block and only the removed element is freed. Results are
    // freed in pairs, so the last entry goes back only when it had a pair of
    // its own.
    if (capture_o && (state_o == StAlloc) && plan_o.rem.need) begin
      first_end = plan_o.rem.rank == '0;
      last_end  = plan_o.rem.rank == (plan_o.rem.count - 1'b1);
      for (int k = 0; k < FixedFrees; k++) begin
        if (plan_o.fix_valid[k] && (plan_o.fix[k].addr == plan_o.rem.src)
            && (plan_o.fix[k].mem == plan_o.rem.req.mem)
            && (plan_o.fix[k].stage == plan_o.rem.req.stage_lo)) begin
          rem_slot = k;
        end
      end
      if ((plan_o.rem.req.mem == MEM_BANK) && (first_end || last_end)) begin
        plan_o.rem.need = 1'b0;
        plan_o.rem_slice = 1'b1;
        plan_o.rem_base           = first_end ? plan_o.rem.src + AllocAddrW'(plan_o.rem.elem)
                                              : plan_o.rem.src;
        plan_o.fix[rem_slot].addr = plan_o.rem.src +
            AllocAddrW'(scale(plan_o.rem.rank, plan_o.rem.elem));
        plan_o.fix[rem_slot].size = AllocSizeW'(plan_o.rem.elem);
        plan_o.fix[rem_slot].resv = (plan_o.fix[rem_slot].resv != '0) ? ResvW'(plan_o.rem.elem)
                                                                      : '0;
      end else if ((plan_o.rem.req.mem == MEM_RESULT) && last_end) begin
        plan_o.rem.need            = 1'b0;
        plan_o.rem_slice           = 1'b1;
        plan_o.rem_base            = plan_o.rem.src;
        plan_o.fix_valid[rem_slot] = plan_o.rem.count[0];
        plan_o.fix[rem_slot].addr  = plan_o.rem.src + AllocAddrW'(plan_o.rem.rank);
        plan_o.fix[rem_slot].size  = AllocSizeW'(1);
      end
    end
  end

  logic unused_cmd;
  assign unused_cmd = ^{cmd_i.malformed, cmd_i.vrf, cmd_i.tag, cmd_i.nh};

  `PYS_ASSERT(
      convert_full_list_a,
      (capture_o && (state_i == StDecode) && (plan_o.plan == PlanConvert)) |-> (walk_i.node_ptr.code == CODE_LIST),
      clk_i, rst_ni)
  `PYS_ASSERT(split_below_node_a,
              (capture_o && (plan_o.plan == PlanSplit)) |-> (split_level_i >= split_start_i),
              clk_i, rst_ni)
  `PYS_ASSERT(descend_in_range_a, descend_o |-> (walk_i.level != LevelW'(MaxLevels - 1)), clk_i,
              rst_ni)

endmodule
