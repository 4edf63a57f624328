// Allocation order, build writes and copies, and the commit write that apply a captured plan.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_apply
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e                state_i,
  input upd_state_e                state_d_i,      // state being captured
  input logic                      capture_i,
  input step_e                     step_i,
  input logic        [LogIdxW-1:0] chain_index_i,
  input logic        [ StageW-1:0] last_stage_i,
  input logic                      retry_i,        // the step asks for its alternative
  input cmd_t                      cmd_i,
  input plan_t                     plan_d_i,       // plan being captured
  input plan_t                     plan_i,
  input walk_t                     walk_i,
  input node_ptr_t                 parent_ptr_i,
  input node_facts_t               facts_i,
  input logic        [        4:0] leaf_units_i,
  input logic        [        7:0] cur_pos_i,
  input logic        [        7:0] cur_byte_i,

  // ROWS AND BLOCKS
  input logic       [         RowW-1:0] node_i,
  input logic       [         RowW-1:0] parent_i,
  input logic       [         RowW-1:0] conv_i,
  input logic       [        LeafW-1:0] collapse_leaf_i,
  input logic       [    PairLeafW-1:0] bottom_leaf_i,
  input logic       [         RowW-1:0] new_leaf_i,
  input logic       [         RowW-1:0] new_hop_i,
  input bottom_t                        bottom_i,
  input alloc_rsp_t                     ins_ptr_i,
  input alloc_rsp_t                     conv_ptr_i,
  input alloc_rsp_t                     rem_ptr_i,
  input alloc_rsp_t                     bottom_leaf_ptr_i,
  input alloc_rsp_t                     bottom_result_ptr_i,
  input free_req_t  [AllocLogDepth-1:0] log_i,
  input logic                           alloc_rsp_valid_i,
  input alloc_rsp_t                     alloc_rsp_i,
  input logic                           copy_load_i,
  input logic                           rsp_read_i,
  input logic       [         RowW-1:0] rsp_data_i,

  // GROUP MOVE
  output logic     move_start_o,      // the edited array's own bank refused it
  output logic     move_restart_o,    // and the command gives back its blocks and starts again
  output logic     move_give_up_o,    // no bank lies before the children of the group
  output logic     move_again_o,      // the group's new bank refused it, start again
  output logic     move_fallback_o,   // no bank is left, so the copy is asked for in its own bank
  output logic     move_scan_left_o,
  output upd_req_t move_read_req_o,

  // STEPS
  output step_e      alloc_first_o,
  output step_e      alloc_next_o,
  output step_e      restart_o,
  output logic [LogIdxW-1:0] chain_resume_o,
  output alloc_req_t alloc_req_o,
  output logic       alt_refused_o,
  output logic       alt_unadmitted_o,
  output step_e      build_first_o,
  output step_e      build_next_o,
  output logic       shrink_busy_o,  // the shrink scan is running

  // BUILD AND COMMIT
  output logic copy_o,  // the build step is a copy, else a write
  output upd_req_t write_o,
  output copy_req_t copy_req_o,
  output upd_req_t commit_o,
  output logic [ShrinkFrees-1:0] shrink_free_valid_o,
  output free_req_t [ShrinkFrees-1:0] shrink_free_o
);

  // GROUP MOVE
  // An insert moves a group when the first request of a new leaf, a split or a conversion, or the
  // removal copy of a split, is refused or not admitted in the group's own bank. A conversion moves
  // its parent's internal group, also when the parent's list array is refused, and B's leaf group
  // when B's leaf array is refused. A split may move both of its node's groups, the internal group
  // for its first request and the leaf group for its removal copy.
  logic                          move_first;
  logic                          move_removal;
  logic                          move_convert;
  logic                          convert_removal;
  logic                          convert_leaf;
  code_e                         move_owner_code;  // node that owns the group
  logic        [     StageW-1:0] move_owner_stage;
  logic        [     StageW-1:0] move_limit;
  logic                          move_insert;
  logic                          move_first_int;   // the first request's group is internal
  logic                          start_int;
  logic                          start_leaf;
  logic                          move_unadmitted;
  logic        [ShrinkFrees-1:0] move_free_valid;
  free_req_t   [ShrinkFrees-1:0] move_free;
  logic        [ShrinkFrees-1:0] shrink_free_valid;
  free_req_t   [ShrinkFrees-1:0] shrink_free;

  logic        [            1:0] parent_quarter;

  always_comb begin
    // Only the quarter of the parent's key byte is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [7:0] parent_byte;
    /* verilator lint_on UNUSEDSIGNAL */
    parent_byte    = key_byte(cmd_i.prefix, walk_i.level - 1'b1);
    parent_quarter = parent_byte[7:6];
  end

  assign move_convert = plan_i.plan == PlanConvert;
  assign move_owner_code = move_convert ? parent_ptr_i.code : walk_i.node_ptr.code;
  assign move_owner_stage = move_convert ? parent_ptr_i.stage : walk_i.node_ptr.stage;
  assign move_first = ((plan_i.plan == PlanLeafAdd) || (plan_i.plan == PlanSplit) || move_convert)
                   && (step_i == StepChain) && (chain_index_i == '0)
                   && (plan_i.ins.req.stage_lo == plan_i.ins.req.stage_hi);
  assign move_removal = (plan_i.plan == PlanSplit) && (step_i == StepRem)
                     && (plan_i.rem.req.stage_lo == plan_i.rem.req.stage_hi);
  assign convert_removal = move_convert && (step_i == StepRem)
                        && (plan_i.rem.req.stage_lo == plan_i.rem.req.stage_hi);
  assign convert_leaf = move_convert && (step_i == StepConv) && plan_i.conv_leaf
                     && facts_i.has_leaf;
  assign move_insert = (cmd_i.op == OP_INSERT) && !plan_i.anchor_root
                    && (move_owner_stage != LastStage);
  assign move_first_int = plan_i.plan != PlanLeafAdd;

  // B's first leaf array goes after B's new stage, so the range stops one bank short of the last
  always_comb begin
    move_limit = stage_limit(cmd_i.family, move_convert ? walk_i.level : walk_i.level + 1'b1);
    if (move_convert && plan_i.conv_leaf && (plan_i.conv.req.stage_lo != plan_i.conv.req.stage_hi)
        && (move_limit == LastStage)) begin
      move_limit = LastStage - 1'b1;
    end
  end

  // A copy that is not covered moves when its bank does not admit it, and the grant goes back
  logic move_refusal;

  assign move_unadmitted = alloc_rsp_i.ok && !alloc_rsp_i.admitted && !alloc_req_o.covered;
  assign move_refusal = (state_i == StAlloc) && alloc_rsp_valid_i && move_insert
                     && (!alloc_rsp_i.ok || move_unadmitted);

  // CONTEXTS
  logic                  int_active;
  logic                  int_own;
  logic                  int_again;
  logic                  int_fallback;
  logic                  int_known;
  logic     [StageW-1:0] int_stage;
  logic                  int_range_ok;
  logic                  int_scan_left;
  logic     [StageW-1:0] int_lo;
  logic     [StageW-1:0] int_hi;
  logic  [NumStages-1:0] int_mask;
  logic                  int_alloc_any;
  logic                  int_alloc_left;
  logic                  int_alloc_more;
  alloc_req_t            int_alloc_req;
  logic                  int_copy_left;
  logic                  int_copy_more;
  copy_req_t             int_copy_req;
  logic  [MoveSlots-1:0] int_base_valid;
  move_bases_t           int_base;
  logic [ShrinkFrees-1:0] int_free_valid;
  free_req_t [ShrinkFrees-1:0] int_free;

  step_e                 int_first_step;
  logic                  leaf_scan_left;
  upd_req_t              leaf_read_req;
  logic                  leaf_active;
  step_e                 leaf_first_step;
  logic                  leaf_own;
  logic                  leaf_again;
  logic                  leaf_fallback;
  logic                  leaf_known;
  logic     [StageW-1:0] leaf_stage;
  logic                  leaf_range_ok;
  logic     [StageW-1:0] leaf_lo;
  logic     [StageW-1:0] leaf_hi;
  logic  [NumStages-1:0] leaf_mask;
  logic                  leaf_alloc_any;
  logic                  leaf_alloc_left;
  logic                  leaf_alloc_more;
  alloc_req_t            leaf_alloc_req;
  logic                  leaf_copy_left;
  logic                  leaf_copy_more;
  copy_req_t             leaf_copy_req;
  logic  [MoveSlots-1:0] leaf_base_valid;
  move_bases_t           leaf_base;
  logic [ShrinkFrees-1:0] leaf_free_valid;
  free_req_t [ShrinkFrees-1:0] leaf_free;

  // The internal group's arrays are requested and copied before the leaf group's, unless the leaf
  // group leads a restart, when the internal group has no bank yet
  logic int_turn;

  assign int_turn = (state_i == StAlloc) ? (int_alloc_left && int_known) : int_copy_left;

  assign start_int = move_refusal && !int_active && !int_own
                  && ((move_first && move_first_int) || convert_removal);
  assign start_leaf = move_refusal && !leaf_active && !leaf_own
                   && ((move_first && !move_first_int) || move_removal || convert_leaf);

  assign move_start_o = start_int || start_leaf;
  assign move_restart_o = start_int && convert_removal;

  // LEAD OF A RESTART
  // The group whose refusal restarts the allocation leads it. A conversion refused at the parent's
  // list array restarts from the bitmap array, which the internal group then leads.
  logic  lead_int_q;
  logic  lead_leaf_q;
  logic  int_leading;
  logic  leaf_leading;
  step_e lead_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_int_q  <= 1'b0;
      lead_leaf_q <= 1'b0;
    end else if (capture_i || (state_i == StIdle)) begin
      lead_int_q  <= 1'b0;
      lead_leaf_q <= 1'b0;
    end else if (int_again || move_restart_o) begin
      lead_int_q  <= 1'b1;
      lead_leaf_q <= 1'b0;
    end else if (leaf_again) begin
      lead_int_q  <= 1'b0;
      lead_leaf_q <= 1'b1;
    end
  end

  assign int_leading = lead_int_q && int_active && (!int_known || int_alloc_left);
  assign leaf_leading = lead_leaf_q && leaf_active && (!leaf_known || leaf_alloc_left);
  assign lead_step = lead_leaf_q ? leaf_first_step : StepChain;

  // A conversion's two groups bound each other, because B sits in the parent's internal group and
  // its leaves lie after it. The node scan counted the list's old leaf stage, which stays a bound
  // after B's leaves move and is then only tighter than needed.
  logic [StageW-1:0] int_cap;
  logic [StageW-1:0] leaf_after;

  assign int_cap = (move_convert && leaf_known) ? leaf_stage - 1'b1 : LastStage;
  assign leaf_after = !move_convert ? walk_i.node_ptr.stage
                    : int_known ? int_stage : plan_i.ins.req.stage_lo;
  assign move_give_up_o = (state_i == StMoveRead) && !int_scan_left
                       && ((int_active && !int_range_ok) || (leaf_active && !leaf_range_ok));
  assign move_again_o = int_again || leaf_again;
  assign move_fallback_o = (int_active && !int_range_ok && int_fallback)
                        || (leaf_active && !leaf_range_ok && leaf_fallback);
  assign move_scan_left_o = int_scan_left;

  pys_lpm_upd_move u_move_int (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .state_i          (state_i),
    .step_i           (step_i),
    .clear_i          (capture_i || (state_i == StIdle)),
    .start_i          (start_int),
    .unadmitted_i     (move_unadmitted),
    .node_i           (move_convert ? parent_i : node_i),
    .bitmap_i         (move_owner_code == CODE_BITMAP),
    .node_stage_i     (move_owner_stage),
    .stage_cap_i      (int_cap),
    .family_i         (cmd_i.family),
    .internal_i       (1'b1),
    .pair_edit_i      (move_convert),
    .edit_quarter_i   (move_convert ? parent_quarter : cur_byte_i[7:6]),
    .leaf_units_i     (leaf_units_i),
    .limit_i          (move_limit),
    .rsp_read_i       (rsp_read_i),
    .rsp_data_i       (rsp_data_i),
    .alloc_rsp_valid_i(alloc_rsp_valid_i),
    .alloc_rsp_i      (alloc_rsp_i),
    .copy_load_i      (copy_load_i),
    .turn_i           (int_turn),
    .restart_i        (leaf_again),
    .other_known_i    (leaf_known),
    .other_stage_i    (leaf_stage),
    .active_o         (int_active),
    .first_step_o     (int_first_step),
    .again_o          (int_again),
    .fallback_o       (int_fallback),
    .own_o            (int_own),
    .new_stage_o      (int_stage),
    .scan_left_o      (int_scan_left),
    .read_req_o       (move_read_req_o),
    .range_ok_o       (int_range_ok),
    .stage_lo_o       (int_lo),
    .stage_hi_o       (int_hi),
    .mask_o           (int_mask),
    .alloc_any_o      (int_alloc_any),
    .alloc_left_o     (int_alloc_left),
    .alloc_more_o     (int_alloc_more),
    .alloc_req_o      (int_alloc_req),
    .copy_left_o      (int_copy_left),
    .copy_more_o      (int_copy_more),
    .copy_req_o       (int_copy_req),
    .known_o          (int_known),
    .base_valid_o     (int_base_valid),
    .base_o           (int_base),
    .free_valid_o     (int_free_valid),
    .free_o           (int_free)
  );

  pys_lpm_upd_move u_move_leaf (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .state_i          (state_i),
    .step_i           (step_i),
    .clear_i          (capture_i || (state_i == StIdle)),
    .start_i          (start_leaf),
    .unadmitted_i     (move_unadmitted),
    .node_i           (move_convert ? conv_i : node_i),
    .bitmap_i         (move_convert || (walk_i.node_ptr.code == CODE_BITMAP)),
    .node_stage_i     (leaf_after),
    .stage_cap_i      (LastStage),
    .family_i         (cmd_i.family),
    .internal_i       (1'b0),
    .pair_edit_i      (1'b0),
    .edit_quarter_i   (cur_byte_i[7:6]),
    .leaf_units_i     (leaf_units_i),
    .limit_i          (LastStage),
    .rsp_read_i       (rsp_read_i),
    .rsp_data_i       (rsp_data_i),
    .alloc_rsp_valid_i(alloc_rsp_valid_i),
    .alloc_rsp_i      (alloc_rsp_i),
    .copy_load_i      (copy_load_i),
    .turn_i           (!int_turn),
    .restart_i        (int_again || move_restart_o),
    .other_known_i    (int_known),
    .other_stage_i    (int_stage),
    .active_o         (leaf_active),
    .first_step_o     (leaf_first_step),
    .again_o          (leaf_again),
    .fallback_o       (leaf_fallback),
    .own_o            (leaf_own),
    .new_stage_o      (leaf_stage),
    .scan_left_o      (leaf_scan_left),
    .read_req_o       (leaf_read_req),
    .range_ok_o       (leaf_range_ok),
    .stage_lo_o       (leaf_lo),
    .stage_hi_o       (leaf_hi),
    .mask_o           (leaf_mask),
    .alloc_any_o      (leaf_alloc_any),
    .alloc_left_o     (leaf_alloc_left),
    .alloc_more_o     (leaf_alloc_more),
    .alloc_req_o      (leaf_alloc_req),
    .copy_left_o      (leaf_copy_left),
    .copy_more_o      (leaf_copy_more),
    .copy_req_o       (leaf_copy_req),
    .known_o          (leaf_known),
    .base_valid_o     (leaf_base_valid),
    .base_o           (leaf_base),
    .free_valid_o     (leaf_free_valid),
    .free_o           (leaf_free)
  );

  // The internal context always starts from the first request, and the leaf context reads no nodes
  logic unused_context;
  assign unused_context = ^{int_first_step, leaf_scan_left, leaf_read_req};

  // MERGED VIEW
  // The edited array of the first request belongs to the internal context, except for a new leaf
  logic                  move_active;
  logic                  move_own;
  logic     [StageW-1:0] move_stage;
  logic     [StageW-1:0] move_lo;
  logic     [StageW-1:0] move_hi;
  logic  [NumStages-1:0] move_mask;
  logic                  removal_move;
  logic                  removal_own;
  logic                  conv_move;
  logic                  conv_own;
  logic                  move_alloc_any;
  logic                  move_alloc_left;
  logic                  move_alloc_more;
  alloc_req_t            move_alloc_req;
  logic                  move_copy_more;
  copy_req_t             move_copy_req;

  assign move_active = move_first_int ? int_active : (leaf_active && (leaf_first_step == StepChain));
  assign move_own = move_first_int ? int_own : (leaf_own && (leaf_first_step == StepChain));
  assign move_stage = int_stage;
  assign move_lo = move_first_int ? int_lo : leaf_lo;
  assign move_hi = move_first_int ? int_hi : leaf_hi;
  assign move_mask = move_first_int ? int_mask : leaf_mask;
  assign removal_move = leaf_active && (leaf_first_step == StepRem);
  assign removal_own = leaf_own && (leaf_first_step == StepRem);
  assign conv_move = leaf_active && (leaf_first_step == StepConv);
  assign conv_own = leaf_own && (leaf_first_step == StepConv);

  assign move_alloc_any = int_alloc_any || leaf_alloc_any;
  assign move_alloc_left = (int_alloc_left && !int_leading) || (leaf_alloc_left && !leaf_leading);
  assign move_alloc_more = int_turn ? (int_alloc_more || (leaf_alloc_left && leaf_known))
                         : leaf_alloc_more;
  assign move_alloc_req = int_turn ? int_alloc_req : leaf_alloc_req;
  assign move_copy_more = int_copy_left ? (int_copy_more || leaf_copy_left) : leaf_copy_more;
  assign move_copy_req = int_copy_left ? int_copy_req : leaf_copy_req;

  // The internal context frees at most seven arrays and the leaf context three, in twelve slots
  always_comb begin
    move_free_valid = int_free_valid;
    move_free       = int_free;
    for (int s = 0; s < 4; s++) begin
      move_free_valid[MoveSlots+s] = leaf_free_valid[s];
      move_free[MoveSlots+s]       = leaf_free[s];
    end
  end

  // A shrink belongs to a delete and a move to an insert, so they share the extra free slots
  assign shrink_free_valid_o = (plan_i.plan == PlanShrink) ? shrink_free_valid : move_free_valid;
  assign shrink_free_o       = (plan_i.plan == PlanShrink) ? shrink_free : move_free;

  // BITMAP NODE BACK TO A LIST
  logic       shrink_alloc_any;
  logic       shrink_alloc_more;
  alloc_req_t shrink_alloc_req;
  logic       shrink_copy_any;
  logic       shrink_copy_more;
  copy_req_t  shrink_copy_req;
  list_node_t shrink_list;

  pys_lpm_upd_shrink u_shrink (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .state_i          (state_i),
    .step_i           (step_i),
    .start_i          (capture_i && (state_d_i == StAlloc) && (plan_d_i.plan == PlanShrink)),
    .node_i           (node_i),
    .family_i         (cmd_i.family),
    .leaf_units_i     (leaf_units_i),
    .removed_leaf_i   (plan_d_i.conv_leaf),
    .removed_value_i  (plan_d_i.conv_leaf ? cur_byte_i : cur_pos_i),
    .removed_rank_i   (facts_i.group_rank[CODE_LEAF]),
    .result_base_i    (plan_i.conv.need ? conv_ptr_i.addr : plan_i.result_base),
    .alloc_rsp_valid_i(alloc_rsp_valid_i),
    .alloc_rsp_i      (alloc_rsp_i),
    .copy_load_i      (copy_load_i),
    .busy_o           (shrink_busy_o),
    .alloc_any_o      (shrink_alloc_any),
    .alloc_more_o     (shrink_alloc_more),
    .alloc_req_o      (shrink_alloc_req),
    .copy_any_o       (shrink_copy_any),
    .copy_more_o      (shrink_copy_more),
    .copy_req_o       (shrink_copy_req),
    .list_o           (shrink_list),
    .free_valid_o     (shrink_free_valid),
    .free_o           (shrink_free)
  );

  // STEP ORDER

  pys_lpm_upd_steps u_steps (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cmd_i              (cmd_i),
    .plan_d_i           (plan_d_i),
    .plan_i             (plan_i),
    .bottom_i           (bottom_i),
    .step_i             (step_i),
    .chain_index_i      (chain_index_i),
    .last_stage_i       (last_stage_i),
    .node_bitmap_i      (walk_i.node_ptr.code == CODE_BITMAP),
    .retry_i            (retry_i),
    .shrink_alloc_any_i (shrink_alloc_any),
    .shrink_alloc_more_i(shrink_alloc_more),
    .shrink_alloc_req_i (shrink_alloc_req),
    .shrink_copy_any_i  (shrink_copy_any),
    .shrink_copy_more_i (shrink_copy_more),
    .move_i             (move_active),
    .move_own_i         (move_own),
    .move_stage_i       (move_stage),
    .move_lo_i          (move_lo),
    .move_hi_i          (move_hi),
    .move_mask_i        (move_mask),
    .removal_move_i     (removal_move),
    .removal_own_i      (removal_own),
    .removal_lo_i       (leaf_lo),
    .removal_hi_i       (leaf_hi),
    .removal_mask_i     (leaf_mask),
    .conv_move_i        (conv_move),
    .conv_own_i         (conv_own),
    .move_alloc_any_i   (move_alloc_any),
    .move_alloc_left_i  (move_alloc_left),
    .move_alloc_more_i  (move_alloc_more),
    .lead_i             (int_leading || leaf_leading),
    .lead_step_i        (lead_step),
    .lead_left_i        (lead_leaf_q ? leaf_alloc_left : int_alloc_left),
    .skip_step_i        ((lead_leaf_q && leaf_known) ? leaf_first_step : StepDone),
    .move_alloc_req_i   (move_alloc_req),
    .move_copy_more_i   (move_copy_more),
    .alloc_first_o      (alloc_first_o),
    .alloc_next_o       (alloc_next_o),
    .restart_o          (restart_o),
    .chain_resume_o     (chain_resume_o),
    .alloc_req_o        (alloc_req_o),
    .alt_refused_o      (alt_refused_o),
    .alt_unadmitted_o   (alt_unadmitted_o),
    .build_first_o      (build_first_o),
    .build_next_o       (build_next_o)
  );

  // BUILD DATA

  pys_lpm_upd_build u_build (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (state_i),
    .step_i             (step_i),
    .chain_index_i      (chain_index_i),
    .cmd_i              (cmd_i),
    .plan_i             (plan_i),
    .walk_i             (walk_i),
    .parent_ptr_i       (parent_ptr_i),
    .facts_i            (facts_i),
    .node_i             (node_i),
    .parent_i           (parent_i),
    .conv_i             (conv_i),
    .ins_ptr_i          (ins_ptr_i),
    .conv_ptr_i         (conv_ptr_i),
    .rem_ptr_i          (rem_ptr_i),
    .bottom_leaf_ptr_i  (bottom_leaf_ptr_i),
    .bottom_result_ptr_i(bottom_result_ptr_i),
    .log_i              (log_i),
    .bottom_i           (bottom_i),
    .bottom_leaf_i      (bottom_leaf_i),
    .new_leaf_i         (new_leaf_i),
    .new_hop_i          (new_hop_i),
    .collapse_leaf_i    (collapse_leaf_i),
    .shrink_list_i      (shrink_list),
    .shrink_copy_i      (shrink_copy_req),
    .move_copy_i        (move_copy_req),
    .int_base_valid_i   (int_base_valid),
    .int_base_i         (int_base),
    .leaf_base_valid_i  (leaf_base_valid),
    .leaf_base_i        (leaf_base),
    .copy_o             (copy_o),
    .write_o            (write_o),
    .copy_req_o         (copy_req_o),
    .commit_o           (commit_o)
  );

  `PYS_ASSERT(
      shrink_steps_a,
      ((state_i inside {StAlloc, StBuild}) && (step_i == StepShrink)) |-> (plan_i.plan == PlanShrink),
      clk_i, rst_ni)
  `PYS_ASSERT(shrink_before_requests_a, shrink_busy_o |-> (state_i == StAlloc), clk_i, rst_ni)

endmodule
