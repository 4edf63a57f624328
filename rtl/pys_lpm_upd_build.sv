// Contents of every write and copy of the build and of the commit write.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_build
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  upd_state_e                      state_i,
  input  step_e                           step_i,
  input  logic        [      LogIdxW-1:0] chain_index_i,
  input  cmd_t                            cmd_i,
  input  plan_t                           plan_i,
  input  walk_t                           walk_i,
  input  node_ptr_t                       parent_ptr_i,
  input  node_facts_t                     facts_i,
  input  logic        [         RowW-1:0] node_i,
  input  logic        [         RowW-1:0] parent_i,
  input  logic        [         RowW-1:0] conv_i,               // converted node before its edit
  input  alloc_rsp_t                      ins_ptr_i,
  input  alloc_rsp_t                      conv_ptr_i,
  input  alloc_rsp_t                      rem_ptr_i,
  input  alloc_rsp_t                      bottom_leaf_ptr_i,
  input  alloc_rsp_t                      bottom_result_ptr_i,
  input  free_req_t   [AllocLogDepth-1:0] log_i,
  input  bottom_t                         bottom_i,
  input  logic        [    PairLeafW-1:0] bottom_leaf_i,
  input  logic        [         RowW-1:0] new_leaf_i,
  input  logic        [         RowW-1:0] new_hop_i,
  input  logic        [        LeafW-1:0] collapse_leaf_i,
  input  list_node_t                      shrink_list_i,
  input  copy_req_t                       shrink_copy_i,
  input  copy_req_t                       move_copy_i,
  input  logic        [    MoveSlots-1:0] int_base_valid_i,     // arrays of a moved internal group
  input  move_bases_t                     int_base_i,
  input  logic        [    MoveSlots-1:0] leaf_base_valid_i,    // arrays of a moved leaf group
  input  move_bases_t                     leaf_base_i,
  output logic                            copy_o,               // the step is a copy, else a write
  output upd_req_t                        write_o,
  output copy_req_t                       copy_req_o,
  output upd_req_t                        commit_o
);

  // The helpers take whole records and read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Copy of an array into its new block with the edit applied. An array with elements was asked
  // for exactly in its group's stage, which is where they are read even when the group moved.
  function automatic copy_req_t array_copy(input array_edit_t array, input alloc_rsp_t dst,
                                           input edit_e edit, input logic [RowW-1:0] data);
    return
    '{
        mem: array.req.mem,
        stage: dst.stage,
        src_stage: (array.req.stage_lo == array.req.stage_hi) ? array.req.stage_lo : dst.stage,
        src_addr: array.src,
        dst_addr: dst.addr,
        count: array.count,
        elem_size: array.elem,
        edit: edit,
        edit_index: array.rank,
        insert_data: data
    }
    ;
  endfunction

  // Direct write of the only element of a new array
  function automatic upd_req_t element_write(input array_edit_t array, input alloc_rsp_t dst,
                                             input logic [RowW-1:0] data);
    return write_req(array.req.mem, dst.stage, dst.addr,
                     (array.req.mem == MEM_RESULT) ? 5'd1 : array.elem, data);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // COMMAND VIEW
  logic [    KeyW-1:0] key;
  logic [    LenW-1:0] len;
  logic                is_insert;
  logic [         4:0] leaf_units;
  logic [         7:0] cur_byte;
  logic [         7:0] parent_byte;
  logic [         2:0] cur_rel;
  logic [         7:0] cur_pos;
  logic [RootIdxW-1:0] root_index;

  assign key         = cmd_i.prefix;
  assign len         = cmd_i.len;
  assign is_insert   = (cmd_i.op == OP_INSERT);
  assign leaf_units  = (cmd_i.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);
  assign cur_byte    = key_byte(key, walk_i.level);
  assign parent_byte = key_byte(key, walk_i.level - 1'b1);
  assign cur_rel     = 3'(len - {1'b0, walk_i.level, 3'b000} - 8'd1);
  assign cur_pos     = prefix_pos(cur_byte, cur_rel);
  assign root_index  = {cmd_i.family, cmd_i.vrf};

  // CHAIN NODES
  logic       [LogIdxW-1:0] chain_sel;
  list_node_t               chain_node;
  free_req_t                chain_next;

  assign chain_sel  = ((state_i == StBuild) && (step_i == StepChain)) ? chain_index_i : '0;

  assign chain_next = log_i[chain_sel+1'b1];

  always_comb begin
    chain_node = '0;
    if ((chain_sel + 1'b1) == plan_i.chain_count) begin
      chain_node.entry[0]    = bottom_i.entry[0];
      chain_node.entry[1]    = bottom_i.entry[1];
      chain_node.leaf_base   = bottom_leaf_ptr_i.addr[UnitAddrW-1:0];
      chain_node.leaf_stage  = bottom_leaf_ptr_i.stage;
      chain_node.result_base = bottom_result_ptr_i.addr;
    end else begin
      chain_node.entry[0] = '{
          is_child: 1'b1,
          code: CODE_LIST,
          value: key_byte(key, bottom_i.start + LevelW'(chain_sel))
      };
      chain_node.list_base = chain_next.addr[UnitAddrW-1:2];
      chain_node.int_stage = chain_next.stage;
    end
  end

  // NODE EDIT
  logic                   edit_build;  // the converted node, otherwise the anchor
  logic  [      RowW-1:0] edit_in;
  logic                   edit_bitmap;
  logic                   edit_set_prefix;
  logic                   edit_clear_prefix;
  logic                   edit_set_child;
  logic                   edit_clear_child;
  logic  [           7:0] edit_index;
  code_e                  edit_code;
  logic                   edit_result_we;
  logic  [ResultIdxW-1:0] edit_result_base;
  logic                   edit_first_we;
  code_e                  edit_first_code;
  logic  [ UnitAddrW-1:0] edit_first_base;
  logic                   edit_first_stage_we;
  logic  [    StageW-1:0] edit_first_stage;
  logic                   edit_second_we;
  code_e                  edit_second_code;
  logic  [ UnitAddrW-1:0] edit_second_base;
  logic                   edit_rem_stage_we;
  logic  [      RowW-1:0] edit_out;
  logic  [ UnitAddrW-1:0] rem_base;
  logic                   shrink;

  assign edit_build = (plan_i.plan == PlanConvert) && (state_i != StCommit);
  assign shrink = plan_i.plan == PlanShrink;
  assign rem_base   = plan_i.rem.need  ? rem_ptr_i.addr[UnitAddrW-1:0]
                    : plan_i.rem_slice ? plan_i.rem_base[UnitAddrW-1:0] : '0;

  always_comb begin
    edit_in             = node_i;
    edit_bitmap         = walk_i.node_ptr.code == CODE_BITMAP;
    edit_set_prefix     = 1'b0;
    edit_clear_prefix   = 1'b0;
    edit_set_child      = 1'b0;
    edit_clear_child    = 1'b0;
    edit_index          = cur_byte;
    edit_code           = CODE_LEAF;
    edit_result_we      = 1'b0;
    edit_result_base    = '0;
    edit_first_we       = 1'b0;
    edit_first_code     = CODE_LEAF;
    edit_first_base     = ins_ptr_i.addr[UnitAddrW-1:0];
    edit_first_stage_we = 1'b0;
    edit_first_stage    = ins_ptr_i.stage;
    edit_second_we      = 1'b0;
    edit_second_code    = CODE_LEAF;
    edit_second_base    = rem_base;
    edit_rem_stage_we   = 1'b0;
    if (edit_build) begin
      edit_in     = conv_i;
      edit_bitmap = 1'b1;
      if (plan_i.conv_leaf) begin
        edit_set_child      = 1'b1;
        edit_first_we       = 1'b1;
        edit_first_base     = conv_ptr_i.addr[UnitAddrW-1:0];
        edit_first_stage_we = 1'b1;
        edit_first_stage    = conv_ptr_i.stage;
      end else begin
        edit_set_prefix  = 1'b1;
        edit_result_we   = 1'b1;
        edit_result_base = conv_ptr_i.addr;
      end
    end else if ((state_i == StCommit) && !plan_i.anchor_root) begin
      unique case (plan_i.plan)
        PlanPrefixAdd: begin
          edit_set_prefix  = 1'b1;
          edit_result_we   = 1'b1;
          edit_result_base = ins_ptr_i.addr;
        end
        PlanPrefixDel: begin
          edit_clear_prefix = 1'b1;
          edit_result_we = 1'b1;
          edit_result_base  = plan_i.rem.need  ? rem_ptr_i.addr
                            : plan_i.rem_slice ? plan_i.rem_base : '0;
        end
        PlanLeafAdd: begin
          edit_set_child      = 1'b1;
          edit_first_we       = 1'b1;
          edit_first_stage_we = 1'b1;
        end
        PlanChildDel: begin
          edit_clear_child = 1'b1;
          edit_first_we    = 1'b1;
          edit_first_code  = facts_i.code;
          edit_first_base  = rem_base;
        end
        PlanConvert, PlanShrink: begin
          edit_in          = parent_i;
          edit_bitmap      = parent_ptr_i.code == CODE_BITMAP;
          edit_set_child   = 1'b1;
          edit_index       = parent_byte;
          edit_code        = shrink ? CODE_LIST : CODE_BITMAP;
          edit_first_we    = 1'b1;
          edit_first_code  = shrink ? CODE_LIST : CODE_BITMAP;
          edit_second_we   = 1'b1;
          edit_second_code = shrink ? CODE_BITMAP : CODE_LIST;
          // The bitmap array of a conversion is asked for in the parent's internal stage unless
          // the group moved, so its stage is always written
          if (!shrink) begin
            edit_first_stage_we = 1'b1;
          end
        end
        PlanCollapse: begin
          edit_set_child      = 1'b1;
          edit_first_we       = 1'b1;
          edit_first_stage_we = 1'b1;
          edit_second_we      = 1'b1;
          edit_second_code    = facts_i.code;
        end
        PlanSplit: begin
          // The removal copy lands in the leaf stage unless the leaf group moved
          edit_set_child      = 1'b1;
          edit_code           = CODE_LIST;
          edit_first_we       = 1'b1;
          edit_first_code     = CODE_LIST;
          edit_first_stage_we = 1'b1;
          edit_second_we      = 1'b1;
          edit_second_code    = CODE_LEAF;
          edit_rem_stage_we   = plan_i.rem.need;
        end
        default: begin
        end
      endcase
    end
  end

  pys_lpm_upd_node_edit u_node_edit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .node_i           (edit_in),
    .bitmap_i         (edit_bitmap),
    .set_prefix_i     (edit_set_prefix),
    .clear_prefix_i   (edit_clear_prefix),
    .set_child_i      (edit_set_child),
    .clear_child_i    (edit_clear_child),
    .pos_i            (cur_pos),
    .index_i          (edit_index),
    .code_i           (edit_code),
    .result_we_i      (edit_result_we),
    .result_base_i    (edit_result_base),
    .first_we_i       (edit_first_we),
    .first_code_i     (edit_first_code),
    .first_base_i     (edit_first_base),
    .first_stage_we_i (edit_first_stage_we),
    .first_stage_i    (edit_first_stage),
    .second_we_i      (edit_second_we),
    .second_code_i    (edit_second_code),
    .second_base_i    (edit_second_base),
    .second_stage_we_i(edit_rem_stage_we),
    .second_stage_i   (rem_ptr_i.stage),
    .node_o           (edit_out)
  );

  // B's leaf group in a conversion moves with B, which the build writes, and not with the anchor
  logic            convert;
  logic [RowW-1:0] convert_node;

  assign convert = plan_i.plan == PlanConvert;

  always_comb begin
    bitmap_node_t bitmap_moved;
    bitmap_moved = bitmap_node_t'(edit_out[$bits(bitmap_node_t)-1:0]);
    for (int q = 0; q < 4; q++) begin
      if (leaf_base_valid_i[q]) begin
        bitmap_moved.leaf_base[q] = leaf_base_i[q];
      end
    end
    convert_node = (leaf_base_valid_i != '0) ? RowW'(bitmap_moved) : edit_out;
  end

  // BUILD STEPS
  logic [RowW-1:0] ins_data;
  logic [RowW-1:0] conv_data;

  always_comb begin
    unique case (plan_i.plan)
      PlanPrefixAdd: ins_data = RowW'(cmd_i.nh);
      PlanConvert:   ins_data = convert_node;
      PlanSplit:     ins_data = RowW'(chain_node);
      PlanCollapse:  ins_data = RowW'(collapse_leaf_i);
      PlanShrink:    ins_data = RowW'(shrink_list_i);
      default:       ins_data = new_leaf_i;
    endcase
    conv_data = plan_i.conv_leaf ? new_leaf_i : RowW'(cmd_i.nh);
  end

  always_comb begin
    copy_o = 1'b0;
    write_o = write_req(MEM_BANK, '0, '0, '0, '0);
    copy_req_o = '{
        mem: MEM_BANK,
        stage: '0,
        src_stage: '0,
        src_addr: '0,
        dst_addr: '0,
        count: '0,
        elem_size: '0,
        edit: EDIT_NONE,
        edit_index: '0,
        insert_data: '0
    };
    unique case (step_i)
      StepChain: begin
        write_o = write_req(
          MEM_BANK,
          log_i[chain_index_i].stage,
          log_i[chain_index_i].addr,
          5'(ListUnits),
          RowW'(chain_node)
        );
      end
      StepBottomLeaf: begin
        write_o = write_req(
          MEM_BANK,
          bottom_leaf_ptr_i.stage,
          bottom_leaf_ptr_i.addr,
          bottom_i.leaf_units,
          RowW'(bottom_leaf_i)
        );
      end
      StepBottomResult: begin
        write_o = write_req(
          MEM_RESULT,
          '0,
          bottom_result_ptr_i.addr,
          5'(bottom_i.result_count),
          RowW'(bottom_i.result)
        );
      end
      StepConv: begin
        copy_o = plan_i.conv.count != '0;
        write_o = element_write(plan_i.conv, conv_ptr_i, conv_data);
        copy_req_o =
            array_copy(plan_i.conv, conv_ptr_i, shrink ? EDIT_REMOVE : EDIT_INSERT, conv_data);
      end
      StepIns: begin
        copy_o     = plan_i.ins.count != '0;
        write_o    = element_write(plan_i.ins, ins_ptr_i, ins_data);
        copy_req_o = array_copy(plan_i.ins, ins_ptr_i, EDIT_INSERT, ins_data);
      end
      StepRem: begin
        copy_o     = 1'b1;
        copy_req_o = array_copy(plan_i.rem, rem_ptr_i, EDIT_REMOVE, '0);
      end
      StepShrink: begin
        copy_o     = 1'b1;
        copy_req_o = shrink_copy_i;
      end
      StepMove: begin
        copy_o     = 1'b1;
        copy_req_o = move_copy_i;
      end
      default: begin
      end
    endcase
  end

  // MOVED GROUPS
  // The edit sets the base of the edited array, and every other array of a moved group takes its
  // new base here. Slots 4 to 7 of the internal group hold bitmap arrays and slots 0 to 3 list
  // arrays by quarter, and slots 0 to 3 of the leaf group hold leaf arrays. A conversion moves the
  // parent's group.
  logic [RowW-1:0]      moved_node;
  logic                 moved_bitmap;
  logic [MoveSlots-1:0] moved_leaf_valid;

  assign moved_bitmap = convert ? (parent_ptr_i.code == CODE_BITMAP)
                      : (walk_i.node_ptr.code == CODE_BITMAP);
  assign moved_leaf_valid = convert ? '0 : leaf_base_valid_i;

  always_comb begin
    list_node_t   list_moved;
    bitmap_node_t bitmap_moved;
    list_moved   = list_node_t'(edit_out[$bits(list_node_t)-1:0]);
    bitmap_moved = bitmap_node_t'(edit_out[$bits(bitmap_node_t)-1:0]);
    for (int q = 0; q < 4; q++) begin
      if (moved_leaf_valid[q]) begin
        list_moved.leaf_base      = leaf_base_i[q];
        bitmap_moved.leaf_base[q] = leaf_base_i[q];
      end
      if (int_base_valid_i[q]) begin
        list_moved.list_base      = int_base_i[q][UnitAddrW-1:2];
        bitmap_moved.list_base[q] = int_base_i[q][UnitAddrW-1:2];
      end
      if (int_base_valid_i[4+q]) begin
        list_moved.bitmap_base      = int_base_i[4+q][UnitAddrW-1:4];
        bitmap_moved.bitmap_base[q] = int_base_i[4+q][UnitAddrW-1:4];
      end
    end
    moved_node = moved_bitmap ? RowW'(bitmap_moved) : RowW'(list_moved);
    if ((int_base_valid_i == '0) && (moved_leaf_valid == '0)) begin
      moved_node = edit_out;
    end
  end

  // COMMIT WRITE
  root_entry_t root_new;

  always_comb begin
    node_ptr_t ptr;
    ptr      = '{code: CODE_NONE, stage: ins_ptr_i.stage, addr: ins_ptr_i.addr[UnitAddrW-1:0]};
    root_new = walk_i.root;
    unique case (plan_i.plan)
      PlanRootLeaf: ptr.code = CODE_LEAF;
      PlanCollapse: ptr.code = CODE_LEAF;
      PlanConvert:  ptr.code = CODE_BITMAP;
      PlanShrink:   ptr.code = CODE_LIST;
      PlanSplit:    ptr.code = CODE_LIST;
      default:      ptr = '0;
    endcase
    if (plan_i.plan == PlanRootDefault) begin
      root_new.def_valid = is_insert;
      root_new.def_nh    = is_insert ? cmd_i.nh : '0;
    end else if (key[KeyW-1]) begin
      root_new.root1 = ptr;
    end else begin
      root_new.root0 = ptr;
    end

    if ((plan_i.plan == PlanRootDefault) || (plan_i.plan == PlanRootLeaf)
        || (plan_i.plan == PlanRootClear) || plan_i.anchor_root) begin
      commit_o = write_req(MEM_ROOT, '0, AllocAddrW'(root_index), '0, RowW'(root_new));
    end else if (plan_i.plan == PlanResultHop) begin
      commit_o = write_req(
        MEM_RESULT,
        '0,
        AllocAddrW'(facts_i.result_base) + AllocAddrW'(facts_i.prefix_rank),
        5'd1,
        RowW'(cmd_i.nh)
      );
    end else if (plan_i.plan == PlanLeafHop) begin
      commit_o = write_req(MEM_BANK, walk_i.leaf_ptr.stage, AllocAddrW'(walk_i.leaf_ptr.addr),
                           leaf_units, new_hop_i);
    end else if ((plan_i.plan == PlanConvert) || shrink) begin
      commit_o = write_req(
        MEM_BANK,
        parent_ptr_i.stage,
        AllocAddrW'(parent_ptr_i.addr),
        code_units(
          parent_ptr_i.code, leaf_units
        ),
        moved_node
      );
    end else begin
      commit_o = write_req(
        MEM_BANK,
        walk_i.node_ptr.stage,
        AllocAddrW'(walk_i.node_ptr.addr),
        code_units(
          walk_i.node_ptr.code, leaf_units
        ),
        moved_node
      );
    end
  end

  // Stored answers and records are read only in part
  logic unused_fields;
  assign unused_fields = ^{cmd_i.malformed, cmd_i.tag, ins_ptr_i.ok, conv_ptr_i.ok, rem_ptr_i.ok,
                           bottom_leaf_ptr_i.ok, bottom_result_ptr_i.ok, bottom_result_ptr_i.stage,
                           bottom_leaf_ptr_i.from_reserve, bottom_result_ptr_i.from_reserve,
                           bottom_leaf_ptr_i.admitted, bottom_result_ptr_i.admitted,
                           chain_next, bottom_i.leaf_need, bottom_i.result_need, plan_i.status,
                           plan_i.conv_from_prev, plan_i.fix_valid, plan_i.fix, plan_i.path_free,
                           plan_i.path_lo, plan_i.path_hi, plan_i.ins.need, plan_i.conv.need,
                           plan_i.conv.req, plan_i.rem.req, walk_i.empty_mode, walk_i.leaf_root,
                           walk_i.collapse_child, walk_i.collapse_pos, walk_i.hop_index,
                           plan_i.result_base, plan_i.ins_alt, plan_i.alt_refused,
                           plan_i.alt_unadmitted, bottom_leaf_ptr_i.admitted,
                           bottom_result_ptr_i.admitted, facts_i};

  `PYS_ASSERT(root_commit_whole_a,
              ((state_i == StCommit) && (commit_o.mem == MEM_ROOT)) |-> (commit_o.mask == '1),
              clk_i, rst_ni)
  `PYS_ASSERT(step_known_a, (state_i == StBuild) |-> !$isunknown(step_i), clk_i, rst_ni)

endmodule
