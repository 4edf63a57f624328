// Command state machine of the update engine with its command, walk and plan records.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_control
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // COMMANDS
  input  logic cmd_valid_i,
  output logic cmd_ready_o,
  input  cmd_t cmd_i,

  // WALK AND PLAN
  input logic       capture_i,
  input upd_state_e capture_state_i,
  input plan_t      plan_d_i,
  input walk_t      walk_d_i,
  input bottom_t    split_bottom_i,
  input logic       walk_error_i,

  // BUS
  input logic bus_load_i,
  input logic rsp_read_i,
  input logic rsp_write_i,
  input logic commit_take_i,

  // ALLOCATION AND MOVES
  input step_e step_i,
  input logic  alloc_answer_i,
  input logic  alloc_ok_i,
  input logic  retry_start_i,
  input logic  alloc_idle_i,
  input logic  move_start_i,
  input logic  move_again_i,
  input logic  move_give_up_i,
  input logic  move_fallback_i,
  input logic  move_scan_left_i,

  // FINISH
  input logic cpl_take_i,
  input logic frees_done_i,
  input logic fail_done_i,
  input logic kind_refused_i,

  // RECORDS
  output upd_state_e state_o,
  output logic       started_o,
  output logic       retried_o,
  output logic       no_shrink_o,
  output logic       move_later_o,  // the refused group asks again in a later bank
  output cmd_t       cmd_o,
  output walk_t      walk_o,
  output plan_t      plan_o,
  output bottom_t    bottom_o,
  output logic       cpl_done_o
);

  // REGISTERS
  upd_state_e state_q;
  logic       started_q;
  logic       retried_q;
  logic       no_shrink_q;
  logic       shrink_retried_q;
  logic       shrink_wait_q;
  logic       move_again_q;
  cmd_t       cmd_q;
  walk_t      walk_q;
  plan_t      plan_q;
  bottom_t    bottom_q;
  logic       cpl_done_q;

  // COMMAND START
  // A new command and a retry both start from a plan that changes nothing
  plan_t      empty_plan;

  assign empty_plan = idle_plan(plan_q);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      started_q        <= 1'b0;
      retried_q        <= 1'b0;
      no_shrink_q      <= 1'b0;
      shrink_retried_q <= 1'b0;
      shrink_wait_q    <= 1'b0;
      move_again_q     <= 1'b0;
      cmd_q            <= '0;
      walk_q           <= '0;
      plan_q           <= '0;
      bottom_q         <= '0;
      cpl_done_q       <= 1'b0;
    end else begin
      started_q <= 1'b1;

      // Plan
      if (capture_i) begin
        state_q <= capture_state_i;
        plan_q  <= plan_d_i;
        walk_q  <= walk_d_i;
        if (state_q == StLeafDecode) begin
          bottom_q             <= split_bottom_i;
          bottom_q.leaf_need   <= split_bottom_i.leaf_need && (plan_d_i.plan == PlanSplit);
          bottom_q.result_need <= split_bottom_i.result_need && (plan_d_i.plan == PlanSplit);
        end
        if (capture_state_i == StFinish) begin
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
          if (bus_load_i) begin
            state_q <= StRootWait;
          end
        end

        StNodeRead: begin
          if (bus_load_i) begin
            state_q <= StNodeWait;
          end
        end

        StNodeWait: begin
          if (rsp_read_i) begin
            state_q <= StInfo;
          end
        end

        StInfo: begin
          state_q <= StDecode;
        end

        StLeafRead: begin
          if (bus_load_i) begin
            state_q <= StLeafWait;
          end
        end

        StLeafWait: begin
          if (rsp_read_i) begin
            state_q <= StLeafPrep;
          end
        end

        StCollapseRead: begin
          if (bus_load_i) begin
            state_q <= StCollapseWait;
          end
        end

        StCollapseWait: begin
          if (rsp_read_i) begin
            state_q <= StEmpty;
          end
        end

        StLeafPrep: begin
          state_q <= StLeafDecode;
        end

        StAlloc: begin
          if (step_i == StepDone) begin
            state_q <= StBuild;
          end
          if (alloc_answer_i) begin
            if (move_start_i && (plan_q.plan == PlanConvert) && (step_i == StepRem)) begin
              // The parent's group starts at its list array, so every block goes back and the
              // allocation starts again from the bitmap array
              move_again_q <= 1'b1;
              state_q      <= StFailFree;
            end else if (move_start_i) begin
              state_q <= StMoveRead;
              // A slice of the parent's list array would stay in the old bank, so a conversion
              // that moves its parent's group copies the list array and frees it whole
              if ((plan_q.plan == PlanConvert) && plan_q.rem_slice && (step_i == StepChain)) begin
                plan_q.rem.need <= 1'b1;
                plan_q.rem_slice <= 1'b0;
                plan_q.fix[0] <= block(
                    MEM_BANK,
                    plan_q.rem.req.stage_lo,
                    plan_q.rem.src,
                    scale(
                        plan_q.rem.count, plan_q.rem.elem),
                    array_resv(
                        cmd_q.family, CODE_LIST, scale(plan_q.rem.count, plan_q.rem.elem))
                );
              end
            end else if (!alloc_ok_i && !retry_start_i) begin
              move_again_q <= move_again_i;
              state_q      <= StFailFree;
            end
          end
        end

        StMoveRead: begin
          if (move_give_up_i) begin
            move_again_q <= move_fallback_i;
            state_q      <= StFailFree;
          end else if (!move_scan_left_i) begin
            state_q <= StAlloc;
          end else if (bus_load_i) begin
            state_q <= StMoveWait;
          end
        end

        StMoveWait: begin
          if (rsp_read_i) begin
            state_q <= StMoveRead;
          end
        end

        StBuild: begin
          if (step_i == StepDone) begin
            state_q <= StCommit;
          end
        end

        StCommit: begin
          if (bus_load_i) begin
            state_q <= StCommitWait;
          end
        end

        StCommitWait: begin
          if (commit_take_i) begin
            state_q <= StCommitAnswer;
          end
        end

        StCommitAnswer: begin
          if (rsp_write_i) begin
            cpl_done_q <= 1'b0;
            state_q    <= StFinish;
          end
        end

        StFinish: begin
          if (cpl_take_i) begin
            cpl_done_q <= 1'b1;
          end
          if ((cpl_done_q || cpl_take_i) && frees_done_i) begin
            state_q <= StIdle;
          end
        end

        StFailFree: begin
          if (fail_done_i) begin
            move_again_q <= 1'b0;
            if (move_again_q) begin
              // The moving groups take their blocks again, after the nodes of a group that has
              // just started are read
              state_q <= StMoveRead;
            end else if (kind_refused_i && !shrink_retried_q) begin
              shrink_wait_q <= 1'b1;
              state_q       <= StFailIdle;
            end else if (kind_refused_i) begin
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
      if (walk_error_i) begin
        plan_q        <= empty_plan;
        plan_q.status <= ST_INTERNAL;
        cpl_done_q    <= 1'b0;
        state_q       <= StFinish;
      end
    end
  end

  // OUTPUTS
  assign cmd_ready_o  = (state_q == StIdle) && started_q;
  assign state_o      = state_q;
  assign started_o    = started_q;
  assign retried_o    = retried_q;
  assign no_shrink_o  = no_shrink_q;
  assign move_later_o = move_again_q;
  assign cmd_o        = cmd_q;
  assign walk_o       = walk_q;
  assign plan_o       = plan_q;
  assign bottom_o     = bottom_q;
  assign cpl_done_o   = cpl_done_q;

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `PYS_ASSERT(cmd_taken_a, (cmd_valid_i && cmd_ready_o) |=> (state_q != StIdle), clk_i, rst_ni)
  `PYS_ASSERT(cpl_in_finish_a, cpl_take_i |-> (state_q == StFinish), clk_i, rst_ni)
  `PYS_ASSERT(answer_in_alloc_a, alloc_answer_i |-> (state_q == StAlloc), clk_i, rst_ni)
  `PYS_ASSERT(capture_in_walk_a, capture_i |-> (state_q != StIdle) && (state_q != StFinish), clk_i,
              rst_ni)

endmodule
