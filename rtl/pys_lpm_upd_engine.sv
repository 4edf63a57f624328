// Update engine that walks, plans, builds and commits one route command at a time.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_engine
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // COMMANDS
  input  logic cmd_valid_i,
  output logic cmd_ready_o,
  input  cmd_t cmd_i,

  // COMPLETIONS
  output logic cpl_valid_o,
  input  logic cpl_ready_i,
  output cpl_t cpl_o,

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  input  upd_rsp_t bus_rsp_i,

  // ALLOCATOR
  output logic       alloc_valid_o,
  input  logic       alloc_ready_i,
  output alloc_req_t alloc_req_o,
  input  logic       alloc_rsp_valid_i,
  input  alloc_rsp_t alloc_rsp_i,
  output logic       free_valid_o,
  input  logic       free_ready_i,
  output free_req_t  free_req_o,
  input  logic       alloc_idle_i,

  // ARRAY COPIER
  output logic      copy_valid_o,
  input  logic      copy_ready_i,
  output copy_req_t copy_req_o,
  input  logic      copy_done_i,

  // STATUS
  output logic [VersionW-1:0] version_o,
  output logic                busy_o,
  output logic                commit_o,
  output logic                cpl_event_o,
  output logic                stall_o,
  output logic                error_o
);

  // COMMAND STATE
  upd_state_e                state;
  logic                      started;
  logic                      retried;
  logic                      no_shrink;
  logic                      move_later;
  cmd_t                      cmd;
  walk_t                     walk;
  plan_t                     plan;
  bottom_t                   bottom;
  logic                      cpl_done;

  // COMMAND VIEW
  logic       [         4:0] leaf_units;
  logic       [RootIdxW-1:0] root_index;

  assign leaf_units = (cmd.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);
  assign root_index = {cmd.family, cmd.vrf};

  // WALK PATH AND PLAN
  logic                        rsp_read;
  logic                        rsp_write;
  logic                        dec_capture;
  upd_state_e                  dec_state;
  plan_t                       plan_d;
  walk_t                       walk_d;
  bottom_t                     split_bottom;
  logic                        walk_error;  // the walk met a node that no committed table holds
  node_ptr_t                   parent_ptr;
  node_facts_t                 facts;
  node_ptr_t   [MaxLevels-1:0] path_ptr;
  logic        [          7:0] cur_pos;
  logic        [          7:0] cur_byte;
  logic        [     RowW-1:0] node_row;
  logic        [     RowW-1:0] parent_row;
  logic        [     RowW-1:0] conv_row;
  logic        [    LeafW-1:0] collapse_leaf;
  logic        [PairLeafW-1:0] bottom_leaf;
  logic        [     RowW-1:0] new_leaf;
  logic        [     RowW-1:0] leaf_new_hop;

  pys_lpm_upd_path u_path (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state),
    .cmd_i          (cmd),
    .walk_i         (walk),
    .plan_i         (plan),
    .no_shrink_i    (no_shrink),
    .rsp_read_i     (rsp_read),
    .bus_rsp_i      (bus_rsp_i),
    .capture_o      (dec_capture),
    .state_o        (dec_state),
    .plan_o         (plan_d),
    .walk_o         (walk_d),
    .split_bottom_o (split_bottom),
    .error_o        (walk_error),
    .parent_ptr_o   (parent_ptr),
    .facts_o        (facts),
    .path_ptr_o     (path_ptr),
    .cur_pos_o      (cur_pos),
    .cur_byte_o     (cur_byte),
    .node_o         (node_row),
    .parent_o       (parent_row),
    .conv_o         (conv_row),
    .collapse_leaf_o(collapse_leaf),
    .bottom_leaf_o  (bottom_leaf),
    .new_leaf_o     (new_leaf),
    .new_hop_o      (leaf_new_hop)
  );

  // PLAN APPLICATION
  logic                           alloc_answer;  // an answer to a request that was taken
  logic                           move_start;  // the group's own bank refused the edited array
  logic                           move_restart;  // the start gives back every block first
  step_e                          alloc_step_restart;
  logic       [      LogIdxW-1:0] chain_resume;
  logic                           move_give_up;  // no bank lies before the children of the group
  logic                           move_again;
  logic                           move_fallback;  // the copy goes back to its own bank, covered
  logic                           alt_refused;
  logic                           alt_unadmitted;
  logic                           alloc_retry;
  logic                           alloc_retry_start;
  logic                           giveback_valid;
  logic                           giveback_take;
  free_req_t                      giveback;
  logic                           move_scan_left;
  upd_req_t                       move_read_req;
  logic                           shrink_busy;
  logic       [  ShrinkFrees-1:0] shrink_free_valid;
  free_req_t  [  ShrinkFrees-1:0] shrink_free;
  step_e                          alloc_step_first;
  step_e                          alloc_step_next;
  alloc_req_t                     alloc_next;
  step_e                          build_step_first;
  step_e                          build_step_next;
  logic                           build_copy;
  upd_req_t                       build_write;
  copy_req_t                      build_copy_req;
  upd_req_t                       commit_write;
  logic                           copy_load;

  step_e                          step;
  logic       [      LogIdxW-1:0] chain_index;
  free_req_t  [AllocLogDepth-1:0] log;
  logic       [      LogIdxW-1:0] log_count;
  logic       [       StageW-1:0] last_stage;
  alloc_rsp_t                     ins_ptr;
  alloc_rsp_t                     conv_ptr;
  alloc_rsp_t                     rem_ptr;
  alloc_rsp_t                     bottom_leaf_ptr;
  alloc_rsp_t                     bottom_result_ptr;

  // A restore shows the build its commit again, with the old base of the removal
  logic                           restore_rebase;
  alloc_rsp_t                     restore_ptr;

  pys_lpm_upd_apply u_apply (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (restore_rebase ? StCommit : state),
    .state_d_i          (dec_state),
    .capture_i          (dec_capture),
    .step_i             (step),
    .chain_index_i      (chain_index),
    .last_stage_i       (last_stage),
    .retry_i            (alloc_retry),
    .cmd_i              (cmd),
    .plan_d_i           (plan_d),
    .plan_i             (plan),
    .walk_i             (walk),
    .parent_ptr_i       (parent_ptr),
    .facts_i            (facts),
    .leaf_units_i       (leaf_units),
    .cur_pos_i          (cur_pos),
    .cur_byte_i         (cur_byte),
    .node_i             (node_row),
    .parent_i           (parent_row),
    .conv_i             (conv_row),
    .collapse_leaf_i    (collapse_leaf),
    .bottom_leaf_i      (bottom_leaf),
    .new_leaf_i         (new_leaf),
    .new_hop_i          (leaf_new_hop),
    .bottom_i           (bottom),
    .ins_ptr_i          (ins_ptr),
    .conv_ptr_i         (conv_ptr),
    .rem_ptr_i          (restore_rebase ? restore_ptr : rem_ptr),
    .bottom_leaf_ptr_i  (bottom_leaf_ptr),
    .bottom_result_ptr_i(bottom_result_ptr),
    .log_i              (log),
    .alloc_rsp_valid_i  (alloc_answer),
    .alloc_rsp_i        (alloc_rsp_i),
    .copy_load_i        (copy_load),
    .rsp_read_i         (rsp_read),
    .rsp_data_i         (bus_rsp_i.rdata),
    .move_start_o       (move_start),
    .move_restart_o     (move_restart),
    .move_give_up_o     (move_give_up),
    .move_again_o       (move_again),
    .move_fallback_o    (move_fallback),
    .move_scan_left_o   (move_scan_left),
    .move_read_req_o    (move_read_req),
    .alloc_first_o      (alloc_step_first),
    .alloc_next_o       (alloc_step_next),
    .restart_o          (alloc_step_restart),
    .chain_resume_o     (chain_resume),
    .alloc_req_o        (alloc_next),
    .alt_refused_o      (alt_refused),
    .alt_unadmitted_o   (alt_unadmitted),
    .build_first_o      (build_step_first),
    .build_next_o       (build_step_next),
    .shrink_busy_o      (shrink_busy),
    .copy_o             (build_copy),
    .write_o            (build_write),
    .copy_req_o         (build_copy_req),
    .commit_o           (commit_write),
    .shrink_free_valid_o(shrink_free_valid),
    .shrink_free_o      (shrink_free)
  );

  // BUS AND COPY REQUESTS
  logic      bus_load;
  logic      commit_take;
  logic      commit_done;
  logic      copy_stray;

  // Ports of the access unit, shared with a restore
  logic      restore_busy;
  logic      access_bus_valid;
  upd_req_t  access_bus_req;
  logic      access_copy_valid;
  copy_req_t access_copy_req;

  pys_lpm_upd_access u_access (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .state_i          (state),
    .step_i           (step),
    .walk_i           (walk),
    .root_index_i     (root_index),
    .build_copy_i     (build_copy),
    .build_write_i    (build_write),
    .build_copy_req_i (build_copy_req),
    .commit_write_i   (commit_write),
    .move_read_valid_i(move_scan_left),
    .move_read_i      (move_read_req),
    .bus_req_valid_o  (access_bus_valid),
    .bus_req_ready_i  (bus_req_ready_i),
    .bus_req_o        (access_bus_req),
    .bus_rsp_valid_i  (bus_rsp_valid_i && !restore_busy),
    .bus_rsp_i        (bus_rsp_i),
    .copy_valid_o     (access_copy_valid),
    .copy_ready_i     (copy_ready_i),
    .copy_req_o       (access_copy_req),
    .copy_done_i      (copy_done_i && !restore_busy),
    .bus_load_o       (bus_load),
    .copy_load_o      (copy_load),
    .rsp_read_o       (rsp_read),
    .rsp_write_o      (rsp_write),
    .commit_take_o    (commit_take),
    .commit_o         (commit_done),
    .version_o        (version_o),
    .stall_o          (stall_o),
    .copy_stray_o     (copy_stray)
  );

  // FREES AND COMPLETION
  logic      start_frees;
  logic      skip_frees;
  logic      fail_start;
  logic      frees_done;
  logic      fail_done;
  logic      cpl_take;

  logic      restore_free_valid;
  logic      restore_free_take;
  free_req_t restore_free;

  pys_lpm_upd_finish u_finish (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (state),
    .plan_i             (plan),
    .path_ptr_i         (path_ptr),
    .log_i              (log),
    .log_count_i        (log_count),
    .family_i           (cmd.family),
    .leaf_units_i       (leaf_units),
    .version_i          (version_o),
    .tag_i              (cmd.tag),
    .cpl_done_i         (cpl_done),
    .shrink_free_valid_i(shrink_free_valid),
    .shrink_free_i      (shrink_free),
    .keep_old_i         (restore_busy),
    .extra_valid_i      (restore_free_valid),
    .extra_i            (restore_free),
    .extra_take_o       (restore_free_take),
    .giveback_valid_i   (giveback_valid),
    .giveback_i         (giveback),
    .giveback_take_o    (giveback_take),
    .start_frees_i      (start_frees),
    .skip_frees_i       (skip_frees),
    .fail_start_i       (fail_start),
    .frees_done_o       (frees_done),
    .fail_done_o        (fail_done),
    .cpl_take_o         (cpl_take),
    .free_valid_o       (free_valid_o),
    .free_ready_i       (free_ready_i),
    .free_req_o         (free_req_o),
    .cpl_valid_o        (cpl_valid_o),
    .cpl_ready_i        (cpl_ready_i),
    .cpl_o              (cpl_o)
  );

  // RESERVE RESTORE
  logic      restore_bus_valid;
  upd_req_t  restore_bus_req;
  logic      restore_copy_valid;
  copy_req_t restore_copy_req;

  pys_lpm_upd_restore u_restore (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_frees && plan.rem.need && rem_ptr.from_reserve),
    .rem_i          (plan.rem),
    .rem_ptr_i      (rem_ptr),
    .anchor_i       (commit_write),
    .alloc_idle_i   (alloc_idle_i),
    .free_busy_i    (free_valid_o),
    .busy_o         (restore_busy),
    .rebase_o       (restore_rebase),
    .old_ptr_o      (restore_ptr),
    .bus_req_valid_o(restore_bus_valid),
    .bus_req_ready_i(bus_req_ready_i),
    .bus_req_o      (restore_bus_req),
    .bus_rsp_valid_i(bus_rsp_valid_i),
    .bus_rsp_i      (bus_rsp_i),
    .copy_valid_o   (restore_copy_valid),
    .copy_ready_i   (copy_ready_i),
    .copy_req_o     (restore_copy_req),
    .copy_done_i    (copy_done_i),
    .free_valid_o   (restore_free_valid),
    .free_take_i    (restore_free_take),
    .free_req_o     (restore_free)
  );

  assign bus_req_valid_o = access_bus_valid || restore_bus_valid;
  assign bus_req_o       = restore_busy ? restore_bus_req : access_bus_req;
  assign copy_valid_o    = access_copy_valid || restore_copy_valid;
  assign copy_req_o      = restore_busy ? restore_copy_req : access_copy_req;

  logic kind_refused;  // the refused command was a collapse or a shrink

  assign kind_refused = (plan.plan == PlanCollapse) || (plan.plan == PlanShrink);
  assign start_frees = (state == StCommitAnswer) && rsp_write;
  assign skip_frees  = (dec_capture && (dec_state == StFinish))
                    || ((state == StIdle) && cmd_valid_i && started && cmd_i.malformed)
                    || ((state == StFailFree) && fail_done && !kind_refused && retried
                        && !move_later)
                    || walk_error;
  assign fail_start = ((state == StAlloc) && alloc_answer && !alloc_rsp_i.ok && !move_start
                       && !alloc_retry_start)
                   || move_restart || move_give_up;

  // ALLOCATION RECORD
  logic alloc_stray;

  pys_lpm_upd_blocks u_blocks (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (state),
    .start_i            (dec_capture && (dec_state == StAlloc)),
    .command_i          (cmd_valid_i && started),
    .fail_done_i        (fail_done),
    .move_again_i       (move_later),
    .move_start_i       (move_start),
    .alt_refused_i      (alt_refused),
    .alt_unadmitted_i   (alt_unadmitted),
    .shrink_busy_i      (shrink_busy),
    .build_load_i       (bus_load || copy_load),
    .alloc_first_i      (alloc_step_first),
    .alloc_next_i       (alloc_step_next),
    .restart_i          (alloc_step_restart),
    .chain_resume_i     (chain_resume),
    .request_i          (alloc_next),
    .build_first_i      (build_step_first),
    .build_next_i       (build_step_next),
    .alloc_valid_o      (alloc_valid_o),
    .alloc_ready_i      (alloc_ready_i),
    .alloc_req_o        (alloc_req_o),
    .alloc_rsp_valid_i  (alloc_rsp_valid_i),
    .alloc_rsp_i        (alloc_rsp_i),
    .answer_o           (alloc_answer),
    .stray_o            (alloc_stray),
    .retry_start_o      (alloc_retry_start),
    .retry_o            (alloc_retry),
    .giveback_valid_o   (giveback_valid),
    .giveback_take_i    (giveback_take),
    .giveback_o         (giveback),
    .step_o             (step),
    .chain_index_o      (chain_index),
    .log_o              (log),
    .log_count_o        (log_count),
    .last_stage_o       (last_stage),
    .ins_ptr_o          (ins_ptr),
    .conv_ptr_o         (conv_ptr),
    .rem_ptr_o          (rem_ptr),
    .bottom_leaf_ptr_o  (bottom_leaf_ptr),
    .bottom_result_ptr_o(bottom_result_ptr)
  );

  // INTERNAL ERRORS
  logic error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= walk_error || alloc_stray || copy_stray;
    end
  end

  // CONTROL
  pys_lpm_upd_control u_control (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_valid_i     (cmd_valid_i),
    .cmd_ready_o     (cmd_ready_o),
    .cmd_i           (cmd_i),
    .capture_i       (dec_capture),
    .capture_state_i (dec_state),
    .plan_d_i        (plan_d),
    .walk_d_i        (walk_d),
    .split_bottom_i  (split_bottom),
    .walk_error_i    (walk_error),
    .bus_load_i      (bus_load),
    .rsp_read_i      (rsp_read),
    .rsp_write_i     (rsp_write),
    .commit_take_i   (commit_take),
    .step_i          (step),
    .alloc_answer_i  (alloc_answer),
    .alloc_ok_i      (alloc_rsp_i.ok),
    .retry_start_i   (alloc_retry_start),
    .alloc_idle_i    (alloc_idle_i),
    .move_start_i    (move_start),
    .move_again_i    (move_again),
    .move_give_up_i  (move_give_up),
    .move_fallback_i (move_fallback),
    .move_scan_left_i(move_scan_left),
    .cpl_take_i      (cpl_take),
    .frees_done_i    (frees_done),
    .fail_done_i     (fail_done),
    .kind_refused_i  (kind_refused),
    .state_o         (state),
    .started_o       (started),
    .retried_o       (retried),
    .no_shrink_o     (no_shrink),
    .move_later_o    (move_later),
    .cmd_o           (cmd),
    .walk_o          (walk),
    .plan_o          (plan),
    .bottom_o        (bottom),
    .cpl_done_o      (cpl_done)
  );

  // OUTPUTS
  assign busy_o      = (state != StIdle) || cpl_valid_o || free_valid_o;
  assign commit_o    = commit_done;
  assign cpl_event_o = cpl_take;
  assign error_o     = error_q;

  // Parts of the command used only by the units below
  logic unused_cmd;
  assign unused_cmd = ^{cmd.malformed, cmd.nh};

  // ASSERTIONS
`ifndef SYNTHESIS
  bit error_allowed;
  initial error_allowed = $test$plusargs("internal_error_allowed");
`endif
  `PYS_ASSERT(error_unprovoked_a, !error_o || error_allowed, clk_i, rst_ni)
  `PYS_ASSERT(restore_in_finish_a, restore_busy |-> (state == StFinish), clk_i, rst_ni)
  `PYS_ASSERT(restore_ports_alone_a, restore_busy |-> !access_bus_valid && !access_copy_valid,
              clk_i, rst_ni)
  `PYS_ASSERT(alloc_in_state_a, alloc_valid_o |-> (state == StAlloc), clk_i, rst_ni)
  `PYS_COVER(retry_c, (state == StFailIdle) && alloc_idle_i, clk_i, rst_ni)
  `PYS_COVER(convert_c, commit_o && (plan.plan == PlanConvert), clk_i, rst_ni)
  `PYS_COVER(split_c, commit_o && (plan.plan == PlanSplit), clk_i, rst_ni)
  `PYS_COVER(empty_path_c, commit_o && plan.path_free, clk_i, rst_ni)
  `PYS_COVER(collapse_c, commit_o && (plan.plan == PlanCollapse), clk_i, rst_ni)
  `PYS_COVER(collapse_refused_c, (state == StFailFree) && (plan.plan == PlanCollapse), clk_i,
             rst_ni)
  `PYS_COVER(shrink_c, commit_o && (plan.plan == PlanShrink), clk_i, rst_ni)
  `PYS_COVER(shrink_at_root_c, commit_o && (plan.plan == PlanShrink) && plan.anchor_root, clk_i,
             rst_ni)
  `PYS_COVER(shrink_refused_c, (state == StFailFree) && (plan.plan == PlanShrink), clk_i, rst_ni)

endmodule
