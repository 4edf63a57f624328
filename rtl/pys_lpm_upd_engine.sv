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

  // REGISTERS
  upd_state_e                      state_q;
  logic                            started_q;
  logic                            retried_q;
  logic                            no_shrink_q;
  logic                            shrink_retried_q;
  logic                            shrink_wait_q;
  logic                            move_again_q;
  cmd_t                            cmd_q;
  walk_t                           walk_q;
  node_ptr_t                       parent_ptr_q;
  plan_t                           plan_q;
  node_facts_t                     facts_q;
  node_facts_t                     parent_facts_q;
  bottom_t                         bottom_q;
  logic        [       LevelW-1:0] split_level_q;
  logic                            leaf_same_q;
  node_ptr_t   [    MaxLevels-1:0] path_ptr_q;
  logic        [    MaxLevels-1:0] path_single_q;
  logic        [              7:0] cur_pos_q;
  logic        [              7:0] cur_byte_q;
  logic        [              7:0] parent_byte_q;

  // Allocation results
  alloc_rsp_t                      ins_ptr_q;
  alloc_rsp_t                      conv_ptr_q;
  alloc_rsp_t                      rem_ptr_q;
  alloc_rsp_t                      bottom_leaf_ptr_q;
  alloc_rsp_t                      bottom_result_ptr_q;
  free_req_t   [AllocLogDepth-1:0] log_q;
  logic        [      LogIdxW-1:0] log_count_q;
  logic        [       StageW-1:0] last_stage_q;

  // Sequencing
  step_e                           step_q;
  logic        [      LogIdxW-1:0] chain_index_q;
  logic                            alloc_wait_q;
  logic                            alloc_valid_q;
  alloc_req_t                      alloc_req_q;
  logic                            cpl_done_q;

  // COMMAND VIEW
  logic        [              4:0] leaf_units;
  logic        [              7:0] cur_byte;
  logic        [              7:0] parent_byte;
  logic        [              2:0] cur_rel;
  logic        [              7:0] cur_pos;
  logic        [     RootIdxW-1:0] root_index;

  assign leaf_units  = (cmd_q.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);
  assign cur_byte    = key_byte(cmd_q.prefix, walk_q.level);
  assign parent_byte = key_byte(cmd_q.prefix, walk_q.level - 1'b1);
  assign cur_rel     = 3'(cmd_q.len - {1'b0, walk_q.level, 3'b000} - 8'd1);
  assign cur_pos     = prefix_pos(cur_byte, cur_rel);
  assign root_index  = {cmd_q.family, cmd_q.vrf};

  // WALK ROWS
  logic                        rsp_read;
  logic                        rsp_write;
  logic        [    LeafW-1:0] rsp_data;
  logic        [    LeafW-1:0] leaf_q;
  logic        [     RowW-1:0] node_q;
  logic        [     RowW-1:0] parent_q;
  logic        [     RowW-1:0] conv_q;
  logic        [    LeafW-1:0] collapse_leaf_q;
  logic        [PairLeafW-1:0] bottom_leaf_q;
  node_facts_t                 node_facts;
  node_facts_t                 parent_facts;
  logic                        leaf_same;
  logic        [     RowW-1:0] leaf_new_hop;
  logic        [     RowW-1:0] new_leaf;
  logic        [   LevelW-1:0] split_level;
  bottom_t                     split_bottom;
  logic                        dec_capture;
  logic                        dec_descend;
  upd_state_e                  dec_state;
  plan_t                       plan_d;
  walk_t                       walk_d;

  pys_lpm_upd_walk u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state_q),
    .cmd_i          (cmd_q),
    .walk_i         (walk_q),
    .parent_bitmap_i(parent_ptr_q.code == CODE_BITMAP),
    .cur_pos_i      (cur_pos_q),
    .cur_byte_i     (cur_byte_q),
    .parent_byte_i  (parent_byte_q),
    .split_level_i  (split_level_q),
    .rsp_read_i     (rsp_read),
    .bus_rsp_i      (bus_rsp_i),
    .capture_i      (dec_capture),
    .descend_i      (dec_descend),
    .plan_i         (plan_d.plan),
    .leaf_i         (leaf_q),
    .rsp_data_o     (rsp_data),
    .node_o         (node_q),
    .parent_o       (parent_q),
    .conv_o         (conv_q),
    .collapse_leaf_o(collapse_leaf_q),
    .bottom_leaf_o  (bottom_leaf_q),
    .node_facts_o   (node_facts),
    .parent_facts_o (parent_facts),
    .leaf_same_o    (leaf_same),
    .leaf_new_hop_o (leaf_new_hop),
    .new_leaf_o     (new_leaf),
    .split_level_o  (split_level),
    .split_bottom_o (split_bottom)
  );

  // PLAN
  pys_lpm_upd_plan u_plan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_i      (state_q),
    .cmd_i        (cmd_q),
    .root_valid_i (rsp_read && (state_q == StRootWait)),
    .root_i       (root_entry_t'(bus_rsp_i.rdata[RootW-1:0])),
    .facts_i      (facts_q),
    .parent_i     (parent_facts_q),
    .same_i       (leaf_same_q),
    .split_start_i(split_bottom.start),
    .split_level_i(split_level_q),
    .path_ptr_i   (path_ptr_q),
    .path_single_i(path_single_q),
    .no_shrink_i  (no_shrink_q),
    .plan_i       (plan_q),
    .walk_i       (walk_q),
    .capture_o    (dec_capture),
    .descend_o    (dec_descend),
    .state_o      (dec_state),
    .plan_o       (plan_d),
    .walk_o       (walk_d)
  );

  // PLAN APPLICATION
  logic                         alloc_answer;  // an answer to a request that was taken
  logic                         move_start;  // the group's own bank refused the edited array
  logic                         move_give_up;  // no bank lies before the children of the group
  logic                         move_again;
  logic                         move_scan_left;
  upd_req_t                     move_read_req;
  logic                         shrink_busy;
  logic       [ShrinkFrees-1:0] shrink_free_valid;
  free_req_t  [ShrinkFrees-1:0] shrink_free;
  step_e                        alloc_step_first;
  step_e                        alloc_step_next;
  alloc_req_t                   alloc_next;
  step_e                        build_step_first;
  step_e                        build_step_next;
  logic                         build_copy;
  upd_req_t                     build_write;
  copy_req_t                    build_copy_req;
  upd_req_t                     commit_write;
  logic                         copy_load;

  // A restore shows the build its commit again, with the old base of the removal
  logic                         restore_rebase;
  alloc_rsp_t                   restore_ptr;

  pys_lpm_upd_apply u_apply (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (restore_rebase ? StCommit : state_q),
    .state_d_i          (dec_state),
    .capture_i          (dec_capture),
    .step_i             (step_q),
    .chain_index_i      (chain_index_q),
    .last_stage_i       (last_stage_q),
    .cmd_i              (cmd_q),
    .plan_d_i           (plan_d),
    .plan_i             (plan_q),
    .walk_i             (walk_q),
    .parent_ptr_i       (parent_ptr_q),
    .facts_i            (facts_q),
    .leaf_units_i       (leaf_units),
    .cur_pos_i          (cur_pos_q),
    .cur_byte_i         (cur_byte_q),
    .node_i             (node_q),
    .parent_i           (parent_q),
    .conv_i             (conv_q),
    .collapse_leaf_i    (collapse_leaf_q),
    .bottom_leaf_i      (bottom_leaf_q),
    .new_leaf_i         (new_leaf),
    .new_hop_i          (leaf_new_hop),
    .bottom_i           (bottom_q),
    .ins_ptr_i          (ins_ptr_q),
    .conv_ptr_i         (conv_ptr_q),
    .rem_ptr_i          (restore_rebase ? restore_ptr : rem_ptr_q),
    .bottom_leaf_ptr_i  (bottom_leaf_ptr_q),
    .bottom_result_ptr_i(bottom_result_ptr_q),
    .log_i              (log_q),
    .alloc_rsp_valid_i  (alloc_answer),
    .alloc_rsp_i        (alloc_rsp_i),
    .copy_load_i        (copy_load),
    .rsp_read_i         (rsp_read),
    .rsp_data_i         (bus_rsp_i.rdata),
    .move_start_o       (move_start),
    .move_give_up_o     (move_give_up),
    .move_again_o       (move_again),
    .move_scan_left_o   (move_scan_left),
    .move_read_req_o    (move_read_req),
    .alloc_first_o      (alloc_step_first),
    .alloc_next_o       (alloc_step_next),
    .alloc_req_o        (alloc_next),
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
    .state_i          (state_q),
    .step_i           (step_q),
    .walk_i           (walk_q),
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
  logic      walk_error;  // the walk met a node that no committed table holds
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
    .state_i            (state_q),
    .plan_i             (plan_q),
    .path_ptr_i         (path_ptr_q),
    .log_i              (log_q),
    .log_count_i        (log_count_q),
    .leaf_units_i       (leaf_units),
    .version_i          (version_o),
    .tag_i              (cmd_q.tag),
    .cpl_done_i         (cpl_done_q),
    .shrink_free_valid_i(shrink_free_valid),
    .shrink_free_i      (shrink_free),
    .keep_old_i         (restore_busy),
    .extra_valid_i      (restore_free_valid),
    .extra_i            (restore_free),
    .extra_take_o       (restore_free_take),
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
    .start_i        (start_frees && plan_q.rem.need && rem_ptr_q.from_reserve),
    .rem_i          (plan_q.rem),
    .rem_ptr_i      (rem_ptr_q),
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

  assign kind_refused = (plan_q.plan == PlanCollapse) || (plan_q.plan == PlanShrink);
  assign start_frees = (state_q == StCommitAnswer) && rsp_write;
  assign skip_frees  = (dec_capture && (dec_state == StFinish))
                    || ((state_q == StIdle) && cmd_valid_i && started_q && cmd_i.malformed)
                    || ((state_q == StFailFree) && fail_done && !kind_refused && retried_q
                        && !move_again_q)
                    || walk_error;
  assign fail_start = ((state_q == StAlloc) && alloc_answer && !alloc_rsp_i.ok && !move_start)
                   || move_give_up;

  logic alloc_take;

  assign alloc_take = alloc_valid_q && alloc_ready_i;

  // INTERNAL ERRORS
  logic       alloc_stray;  // allocation answer with no request outstanding, ignored
  logic       bad_pointer;  // the walk would follow a pointer to a stage that does not exist
  logic       bad_node;  // a node with no prefix and no child
  logic       bad_leaf;  // a leaf longer than its family allows
  logic [7:0] stored_len;
  logic       error_q;

  assign alloc_stray  = alloc_rsp_valid_i && !alloc_wait_q && !alloc_take;
  assign alloc_answer = alloc_rsp_valid_i && !alloc_stray;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    leaf4_t stored4;  // only the length is checked here
    leaf6_t stored6;
    // verilator lint_on UNUSEDSIGNAL
    stored4    = leaf4_t'(leaf_q[$bits(leaf4_t)-1:0]);
    stored6    = leaf6_t'(leaf_q);
    stored_len = (cmd_q.family == FAM_IPV6) ? stored6.len : LenW'(stored4.len);
  end

  assign bad_pointer = dec_capture
                    && (((dec_state == StNodeRead) && (walk_d.node_ptr.stage > LastStage))
                     || ((dec_state == StLeafRead) && (walk_d.leaf_ptr.stage > LastStage)));
  assign bad_node = (state_q == StInfo) && (node_facts.entries == '0);
  assign bad_leaf = (state_q == StLeafPrep)
                 && (stored_len > ((cmd_q.family == FAM_IPV6) ? 8'd128 : 8'd32));
  assign walk_error = bad_pointer || bad_node || bad_leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= walk_error || alloc_stray || copy_stray;
    end
  end

  // COMMAND START
  // A new command and a retry both start from a plan that changes nothing
  plan_t empty_plan;

  assign empty_plan = idle_plan(plan_q);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= StIdle;
      started_q           <= 1'b0;
      retried_q           <= 1'b0;
      no_shrink_q         <= 1'b0;
      shrink_retried_q    <= 1'b0;
      shrink_wait_q       <= 1'b0;
      move_again_q        <= 1'b0;
      cmd_q               <= '0;
      walk_q              <= '0;
      parent_ptr_q        <= '0;
      plan_q              <= '0;
      facts_q             <= '0;
      parent_facts_q      <= '0;
      bottom_q            <= '0;
      split_level_q       <= '0;
      leaf_same_q         <= 1'b0;
      path_ptr_q          <= '0;
      path_single_q       <= '0;
      cur_pos_q           <= 8'd1;
      cur_byte_q          <= '0;
      parent_byte_q       <= '0;
      ins_ptr_q           <= '0;
      conv_ptr_q          <= '0;
      rem_ptr_q           <= '0;
      bottom_leaf_ptr_q   <= '0;
      bottom_result_ptr_q <= '0;
      log_q               <= '0;
      log_count_q         <= '0;
      last_stage_q        <= '0;
      step_q              <= StepDone;
      chain_index_q       <= '0;
      alloc_wait_q        <= 1'b0;
      cpl_done_q          <= 1'b0;
      alloc_valid_q       <= 1'b0;
      alloc_req_q         <= '0;
    end else begin
      started_q <= 1'b1;

      // Allocator handshake
      if (alloc_take) begin
        alloc_valid_q <= 1'b0;
      end

      // Plan
      if (dec_capture) begin
        state_q <= dec_state;
        plan_q  <= plan_d;
        walk_q  <= walk_d;
        if (dec_descend) begin
          parent_ptr_q <= walk_q.node_ptr;
        end
        if (state_q == StLeafDecode) begin
          bottom_q             <= split_bottom;
          bottom_q.leaf_need   <= split_bottom.leaf_need && (plan_d.plan == PlanSplit);
          bottom_q.result_need <= split_bottom.result_need && (plan_d.plan == PlanSplit);
        end
        if (dec_state == StAlloc) begin
          step_q              <= alloc_step_first;
          chain_index_q       <= '0;
          log_count_q         <= '0;
          bottom_leaf_ptr_q   <= '0;
          bottom_result_ptr_q <= '0;
        end
        if (dec_state == StFinish) begin
          plan_q.path_free <= 1'b0;
          cpl_done_q       <= 1'b0;
        end
      end

      unique case (state_q)
        StIdle: begin
          if (cmd_valid_i && started_q) begin
            cmd_q            <= cmd_i;
            retried_q        <= 1'b0;
            no_shrink_q      <= 1'b0;
            shrink_retried_q <= 1'b0;
            plan_q           <= empty_plan;
            walk_q           <= '0;
            bottom_q         <= '0;
            log_count_q      <= '0;
            if (cmd_i.malformed) begin
              plan_q.status <= ST_MALFORMED;
              cpl_done_q    <= 1'b0;
              state_q       <= StFinish;
            end else begin
              state_q <= StRootRead;
            end
          end
        end

        StRootRead: begin
          if (bus_load) begin
            state_q <= StRootWait;
          end
        end

        StNodeRead: begin
          if (bus_load) begin
            state_q <= StNodeWait;
          end
        end

        StNodeWait: begin
          // The walk level is settled here, so the node decode starts from registers
          cur_pos_q     <= cur_pos;
          cur_byte_q    <= cur_byte;
          parent_byte_q <= parent_byte;
          if (rsp_read) begin
            state_q <= StInfo;
          end
        end

        StInfo: begin
          facts_q                     <= node_facts;
          parent_facts_q              <= parent_facts;
          path_ptr_q[walk_q.level]    <= walk_q.node_ptr;
          path_single_q[walk_q.level] <= node_facts.single;
          state_q                     <= StDecode;
        end

        StLeafRead: begin
          if (bus_load) begin
            state_q <= StLeafWait;
          end
        end

        StLeafWait: begin
          if (rsp_read) begin
            state_q <= StLeafPrep;
          end
        end

        StCollapseRead: begin
          if (bus_load) begin
            state_q <= StCollapseWait;
          end
        end

        StCollapseWait: begin
          if (rsp_read) begin
            state_q <= StEmpty;
          end
        end

        StLeafPrep: begin
          split_level_q <= split_level;
          leaf_same_q   <= leaf_same;
          state_q       <= StLeafDecode;
        end

        StAlloc: begin
          if (step_q == StepDone) begin
            state_q       <= StBuild;
            step_q        <= build_step_first;
            chain_index_q <= LogIdxW'(1);
          end else if (!alloc_valid_q && !alloc_wait_q && !shrink_busy) begin
            alloc_valid_q <= 1'b1;
            alloc_req_q   <= alloc_next;
          end
          if (alloc_take) begin
            alloc_wait_q <= 1'b1;
          end
          if (alloc_answer) begin
            alloc_wait_q <= 1'b0;
            if (move_start) begin
              state_q <= StMoveRead;
              // A slice of the parent's list array would stay in the old bank, so a conversion
              // that moves copies the list array and frees it whole
              if ((plan_q.plan == PlanConvert) && plan_q.rem_slice) begin
                plan_q.rem.need <= 1'b1;
                plan_q.rem_slice <= 1'b0;
                plan_q.fix[0] <= block(
                    MEM_BANK,
                    plan_q.rem.req.stage_lo,
                    plan_q.rem.src,
                    scale(
                        plan_q.rem.count, plan_q.rem.elem)
                );
              end
            end else if (!alloc_rsp_i.ok) begin
              move_again_q <= move_again;
              state_q      <= StFailFree;
            end else begin
              log_q[log_count_q] <= '{
                  mem: alloc_req_q.mem,
                  stage: alloc_rsp_i.stage,
                  addr: alloc_rsp_i.addr,
                  size: alloc_req_q.size,
                  deferred: 1'b0
              };
              log_count_q <= log_count_q + 1'b1;
              last_stage_q <= alloc_rsp_i.stage;
              unique case (step_q)
                StepChain: begin
                  if (chain_index_q == '0) begin
                    ins_ptr_q <= alloc_rsp_i;
                  end
                end
                StepBottomLeaf:   bottom_leaf_ptr_q <= alloc_rsp_i;
                StepBottomResult: bottom_result_ptr_q <= alloc_rsp_i;
                StepConv:         conv_ptr_q <= alloc_rsp_i;
                StepRem:          rem_ptr_q <= alloc_rsp_i;
                default: begin
                end
              endcase
              chain_index_q <= chain_index_q + 1'b1;
              step_q        <= alloc_step_next;
            end
          end
        end

        StMoveRead: begin
          if (move_give_up) begin
            state_q <= StFailFree;
          end else if (!move_scan_left) begin
            state_q <= StAlloc;
          end else if (bus_load) begin
            state_q <= StMoveWait;
          end
        end

        StMoveWait: begin
          if (rsp_read) begin
            state_q <= StMoveRead;
          end
        end

        StBuild: begin
          if (step_q == StepDone) begin
            state_q <= StCommit;
          end else if (bus_load || copy_load) begin
            chain_index_q <= chain_index_q + 1'b1;
            step_q        <= build_step_next;
          end
        end

        StCommit: begin
          if (bus_load) begin
            state_q <= StCommitWait;
          end
        end

        StCommitWait: begin
          if (commit_take) begin
            state_q <= StCommitAnswer;
          end
        end

        StCommitAnswer: begin
          if (rsp_write) begin
            cpl_done_q <= 1'b0;
            state_q    <= StFinish;
          end
        end

        StFinish: begin
          if (cpl_take) begin
            cpl_done_q <= 1'b1;
          end
          if ((cpl_done_q || cpl_take) && frees_done) begin
            state_q <= StIdle;
          end
        end

        StFailFree: begin
          if (fail_done) begin
            log_count_q  <= '0;
            move_again_q <= 1'b0;
            if (move_again_q) begin
              // The moving group takes its blocks again from the first request, in a later bank
              state_q             <= StAlloc;
              step_q              <= StepChain;
              chain_index_q       <= '0;
              bottom_leaf_ptr_q   <= '0;
              bottom_result_ptr_q <= '0;
            end else if (kind_refused && !shrink_retried_q) begin
              shrink_wait_q <= 1'b1;
              state_q       <= StFailIdle;
            end else if (kind_refused) begin
              // A collapse or shrink never causes no-memory, so walk again for the plain delete
              no_shrink_q <= 1'b1;
              plan_q      <= empty_plan;
              walk_q      <= '0;
              bottom_q    <= '0;
              state_q     <= StRootRead;
            end else if (retried_q) begin
              plan_q        <= empty_plan;
              plan_q.status <= ST_NO_MEMORY;
              cpl_done_q    <= 1'b0;
              state_q       <= StFinish;
            end else begin
              state_q <= StFailIdle;
            end
          end
        end

        StFailIdle: begin
          // Walk once more after the reclamation queue has drained
          if (alloc_idle_i) begin
            retried_q        <= retried_q || !shrink_wait_q;
            shrink_retried_q <= shrink_retried_q || shrink_wait_q;
            shrink_wait_q    <= 1'b0;
            plan_q           <= empty_plan;
            walk_q           <= '0;
            bottom_q         <= '0;
            state_q          <= StRootRead;
          end
        end

        default: begin
        end
      endcase

      // The walk has allocated and written nothing, so the command ends here
      if (walk_error) begin
        plan_q        <= empty_plan;
        plan_q.status <= ST_INTERNAL;
        cpl_done_q    <= 1'b0;
        state_q       <= StFinish;
      end
    end
  end

  // STORED LEAF
  always_ff @(posedge clk_i) begin
    if ((state_q == StLeafWait) && rsp_read) begin
      leaf_q <= (cmd_q.family == FAM_IPV6) ? rsp_data[LeafW-1:0] : LeafW'(rsp_data[UnitW-1:0]);
    end
  end

  // OUTPUTS
  assign cmd_ready_o   = (state_q == StIdle) && started_q;
  assign alloc_valid_o = alloc_valid_q;
  assign alloc_req_o   = alloc_req_q;
  assign busy_o        = (state_q != StIdle) || cpl_valid_o || free_valid_o;
  assign commit_o      = commit_done;
  assign cpl_event_o   = cpl_take;
  assign error_o       = error_q;

  // Parts of the command used only by the units below
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.malformed, cmd_q.nh};

  // ASSERTIONS
  `PYS_ASSERT(alloc_hold_a, (alloc_valid_o && !alloc_ready_i) |=> (alloc_valid_o && $stable
                            (alloc_req_o)), clk_i, rst_ni)
`ifndef SYNTHESIS
  bit error_allowed;
  initial error_allowed = $test$plusargs("internal_error_allowed");
`endif
  `PYS_ASSERT(error_unprovoked_a, !error_o || error_allowed, clk_i, rst_ni)
  `PYS_ASSERT(alloc_range_a, alloc_valid_o |-> (alloc_req_o.stage_lo <= alloc_req_o.stage_hi),
              clk_i, rst_ni)
  `PYS_ASSERT(alloc_log_bound_a, log_count_q <= LogIdxW'(AllocLogDepth), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `PYS_ASSERT(restore_in_finish_a, restore_busy |-> (state_q == StFinish), clk_i, rst_ni)
  `PYS_ASSERT(restore_ports_alone_a, restore_busy |-> !access_bus_valid && !access_copy_valid,
              clk_i, rst_ni)
  `PYS_COVER(retry_c, (state_q == StFailIdle) && alloc_idle_i, clk_i, rst_ni)
  `PYS_COVER(convert_c, commit_o && (plan_q.plan == PlanConvert), clk_i, rst_ni)
  `PYS_COVER(split_c, commit_o && (plan_q.plan == PlanSplit), clk_i, rst_ni)
  `PYS_COVER(empty_path_c, commit_o && plan_q.path_free, clk_i, rst_ni)
  `PYS_COVER(collapse_c, commit_o && (plan_q.plan == PlanCollapse), clk_i, rst_ni)
  `PYS_COVER(collapse_refused_c, (state_q == StFailFree) && (plan_q.plan == PlanCollapse), clk_i,
             rst_ni)
  `PYS_COVER(shrink_c, commit_o && (plan_q.plan == PlanShrink), clk_i, rst_ni)
  `PYS_COVER(shrink_at_root_c, commit_o && (plan_q.plan == PlanShrink) && plan_q.anchor_root,
             clk_i, rst_ni)
  `PYS_COVER(shrink_refused_c, (state_q == StFailFree) && (plan_q.plan == PlanShrink), clk_i,
             rst_ni)

endmodule
