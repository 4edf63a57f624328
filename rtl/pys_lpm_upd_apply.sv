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

  // STEPS
  output step_e      alloc_first_o,
  output step_e      alloc_next_o,
  output alloc_req_t alloc_req_o,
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
    .free_valid_o     (shrink_free_valid_o),
    .free_o           (shrink_free_o)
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
    .shrink_alloc_any_i (shrink_alloc_any),
    .shrink_alloc_more_i(shrink_alloc_more),
    .shrink_alloc_req_i (shrink_alloc_req),
    .shrink_copy_any_i  (shrink_copy_any),
    .shrink_copy_more_i (shrink_copy_more),
    .alloc_first_o      (alloc_first_o),
    .alloc_next_o       (alloc_next_o),
    .alloc_req_o        (alloc_req_o),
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
