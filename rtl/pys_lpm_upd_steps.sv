// Order of the allocation and build steps of a plan, and the request of each allocation step.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_steps
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock and reset serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  // Records come in whole and only some of their fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  cmd_t                     cmd_i,
  input  plan_t                    plan_d_i,             // plan being captured
  input  plan_t                    plan_i,
  input  bottom_t                  bottom_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  step_e                    step_i,
  input  logic       [LogIdxW-1:0] chain_index_i,
  input  logic       [ StageW-1:0] last_stage_i,         // stage of the block taken last
  input  logic                     node_bitmap_i,        // the split node is a bitmap node
  input  logic                     retry_i,              // the step asks for its alternative
  input  logic                     shrink_alloc_any_i,   // a shrink takes arrays per code
  input  logic                     shrink_alloc_more_i,
  input  alloc_req_t               shrink_alloc_req_i,
  input  logic                     shrink_copy_any_i,    // a shrink copies quarter arrays
  input  logic                     shrink_copy_more_i,
  input  logic                     move_i,               // the group of the first request moves
  input  logic                     move_own_i,           // its copy went back to its own bank
  input  logic       [ StageW-1:0] move_stage_i,         // its new bank
  input  logic       [ StageW-1:0] move_lo_i,
  input  logic       [ StageW-1:0] move_hi_i,
  input  logic    [NumStages-1:0]  move_mask_i,          // banks it has tried
  input  logic                     removal_move_i,       // the group of the removal copy moves
  input  logic                     removal_own_i,
  input  logic       [ StageW-1:0] removal_lo_i,
  input  logic       [ StageW-1:0] removal_hi_i,
  input  logic    [NumStages-1:0]  removal_mask_i,
  input  logic                     conv_move_i,          // B's leaf group moves
  input  logic                     conv_own_i,
  input  logic                     move_alloc_any_i,     // the group has other arrays to move
  input  logic                     move_alloc_left_i,    // a group that does not lead has some left
  input  logic                     move_alloc_more_i,
  input  logic                     lead_i,               // a restarted group takes its blocks first
  input  step_e                    lead_step_i,          // the step of its refused array
  input  logic                     lead_left_i,          // it has other arrays to take
  input  step_e                    skip_step_i,          // a lead's step left out of the usual order
  input  alloc_req_t               move_alloc_req_i,
  input  logic                     move_copy_more_i,
  output step_e                    alloc_first_o,
  output step_e                    alloc_next_o,
  output step_e                    restart_o,            // first step after a restart
  output logic       [LogIdxW-1:0] chain_resume_o,       // chain index when the usual order resumes
  output alloc_req_t               alloc_req_o,
  output logic                     alt_refused_o,        // a refusal asks for the alternative
  output logic                     alt_unadmitted_o,     // so does a grant that was not admitted
  output step_e                    build_first_o,
  output step_e                    build_next_o
);

  logic is_insert;

  assign is_insert     = (cmd_i.op == OP_INSERT);

  // ALLOCATION ORDER
  assign alloc_first_o = plan_d_i.ins.need ? StepChain : (plan_d_i.rem.need ? StepRem : StepDone);

  // Usual order, less the refused array of a lead
  function automatic step_e follow(input step_e step, input logic [LogIdxW-1:0] index);
    step_e next;
    next = StepDone;
    if ((step == StepChain) && ((index + 1'b1) < plan_i.chain_count)) begin
      next = StepChain;
    end else if ((step == StepShrink) && shrink_alloc_more_i) begin
      next = StepShrink;
    end else if ((step == StepMove) && move_alloc_more_i) begin
      next = StepMove;
    end else if ((step <= StepChain) && bottom_i.leaf_need) begin
      next = StepBottomLeaf;
    end else if ((step <= StepBottomLeaf) && bottom_i.result_need) begin
      next = StepBottomResult;
    end else if ((step <= StepBottomResult) && plan_i.conv.need && (skip_step_i != StepConv)) begin
      next = StepConv;
    end else if ((step <= StepConv) && plan_i.rem.need && (skip_step_i != StepRem)) begin
      next = StepRem;
    end else if ((step <= StepRem) && (plan_i.plan == PlanShrink) && shrink_alloc_any_i) begin
      next = StepShrink;
    end else if ((step <= StepShrink) && move_alloc_left_i) begin
      next = StepMove;
    end
    return next;
  endfunction

  // RESTART ORDER
  // After a restart the refused group takes its refused array and its other arrays first, and
  // the plan's requests then follow in their usual order without that array
  step_e usual_first;

  assign usual_first = plan_i.ins.need ? StepChain : (plan_i.rem.need ? StepRem : StepDone);
  assign restart_o = lead_i ? lead_step_i : usual_first;
  assign chain_resume_o = (lead_step_i == StepChain) ? LogIdxW'(1) : '0;

  always_comb begin
    step_e resume;
    resume       = (lead_step_i == StepChain) ? follow(StepChain, '0) : usual_first;
    alloc_next_o = follow(step_i, chain_index_i);
    if (lead_i && (step_i == lead_step_i) && ((step_i != StepChain) || (chain_index_i == '0))) begin
      alloc_next_o = lead_left_i ? StepMove : resume;
    end else if (lead_i && (step_i == StepMove) && !move_alloc_more_i) begin
      alloc_next_o = resume;
    end
  end

  // ALLOCATION REQUEST
  // A chain node goes into the first list array of the node placed just before it
  logic       [StageW-1:0] chain_limit;
  alloc_req_t              chain_req;

  assign chain_limit = stage_limit(cmd_i.family, bottom_i.start + LevelW'(chain_index_i));
  assign chain_req = first_internal_req(
      cmd_i.family,
      last_stage_i,
      (chain_index_i == LogIdxW'(1)) && node_bitmap_i && !plan_i.anchor_root,
      chain_limit,
      AllocSizeW'(ListUnits),
      !is_insert
  );

  always_comb begin
    alt_refused_o    = 1'b0;
    alt_unadmitted_o = 1'b0;
    if ((step_i == StepChain) && !retry_i) begin
      if (chain_index_i == '0) begin
        alt_refused_o    = plan_i.alt_refused && !move_i;
        alt_unadmitted_o = plan_i.alt_unadmitted && !move_i;
      end else begin
        alt_unadmitted_o = cmd_i.family == FAM_IPV6;
      end
    end
  end

  always_comb begin
    alloc_req_o = plan_i.ins.req;
    unique case (step_i)
      StepChain: begin
        if (retry_i) begin
          alloc_req_o = plan_i.ins_alt;
        end
        if ((chain_index_i == '0) && move_i) begin
          alloc_req_o.stage_lo   = move_lo_i;
          alloc_req_o.stage_hi   = move_hi_i;
          alloc_req_o.stage_pref = move_lo_i;
          alloc_req_o.stage_mask = move_mask_i;
          alloc_req_o.policy     = PLACE_ROOM;
          alloc_req_o.covered    = 1'b0;
        end
        if ((chain_index_i == '0) && move_own_i) begin
          alloc_req_o.covered = 1'b1;
        end
        if (chain_index_i != '0) begin
          alloc_req_o = retry_i ? room_req(chain_req, chain_limit) : chain_req;
        end
      end
      StepBottomLeaf: begin
        alloc_req_o = first_leaf_req(cmd_i.family, last_stage_i, AllocSizeW'(bottom_i.leaf_units),
                                     !is_insert);
      end
      StepBottomResult: begin
        alloc_req_o = result_req(AllocSizeW'(bottom_i.result_count), !is_insert);
      end
      StepConv: begin
        alloc_req_o = plan_i.conv.req;
        if (conv_move_i) begin
          alloc_req_o.stage_lo   = removal_lo_i;
          alloc_req_o.stage_hi   = removal_hi_i;
          alloc_req_o.stage_pref = removal_lo_i;
          alloc_req_o.stage_mask = removal_mask_i;
          alloc_req_o.policy     = PLACE_ROOM;
          alloc_req_o.covered    = 1'b0;
        end else if (conv_own_i) begin
          alloc_req_o.covered = 1'b1;
        end else if (plan_i.conv_from_prev
            || (move_i && (plan_i.conv.req.stage_lo != plan_i.conv.req.stage_hi))) begin
          alloc_req_o.stage_lo   = last_stage_i + 1'b1;
          alloc_req_o.stage_pref = pref_stage(last_stage_i, leaf_gap(cmd_i.family), LastStage);
        end
      end
      StepRem: begin
        alloc_req_o = plan_i.rem.req;
        if (removal_move_i) begin
          alloc_req_o.stage_lo   = removal_lo_i;
          alloc_req_o.stage_hi   = removal_hi_i;
          alloc_req_o.stage_pref = removal_lo_i;
          alloc_req_o.stage_mask = removal_mask_i;
          alloc_req_o.policy     = PLACE_ROOM;
          alloc_req_o.covered    = 1'b0;
        end else if (removal_own_i) begin
          alloc_req_o.covered = 1'b1;
        end else if (move_i && (plan_i.plan == PlanConvert)) begin
          // The parent's list array loses the list in the group's new bank
          alloc_req_o.stage_lo   = move_stage_i;
          alloc_req_o.stage_hi   = move_stage_i;
          alloc_req_o.stage_pref = move_stage_i;
        end
      end
      StepShrink: begin
        alloc_req_o = shrink_alloc_req_i;
      end
      StepMove: begin
        alloc_req_o = move_alloc_req_i;
      end
      default: begin
      end
    endcase
  end

  // BUILD ORDER
  always_comb begin
    if (plan_i.chain_count > LogIdxW'(1)) begin
      build_first_o = StepChain;
    end else if (bottom_i.leaf_need) begin
      build_first_o = StepBottomLeaf;
    end else if (bottom_i.result_need) begin
      build_first_o = StepBottomResult;
    end else if (plan_i.conv.need) begin
      build_first_o = StepConv;
    end else if (plan_i.ins.need) begin
      build_first_o = StepIns;
    end else if (plan_i.rem.need) begin
      build_first_o = StepRem;
    end else if ((plan_i.plan == PlanShrink) && shrink_copy_any_i) begin
      build_first_o = StepShrink;
    end else if (move_alloc_any_i) begin
      build_first_o = StepMove;
    end else begin
      build_first_o = StepDone;
    end
  end

  always_comb begin
    build_next_o = StepDone;
    if ((step_i == StepChain) && ((chain_index_i + 1'b1) < plan_i.chain_count)) begin
      build_next_o = StepChain;
    end else if ((step_i == StepShrink) && shrink_copy_more_i) begin
      build_next_o = StepShrink;
    end else if ((step_i == StepMove) && move_copy_more_i) begin
      build_next_o = StepMove;
    end else if ((step_i <= StepChain) && bottom_i.leaf_need) begin
      build_next_o = StepBottomLeaf;
    end else if ((step_i <= StepBottomLeaf) && bottom_i.result_need) begin
      build_next_o = StepBottomResult;
    end else if ((step_i <= StepBottomResult) && plan_i.conv.need) begin
      build_next_o = StepConv;
    end else if ((step_i <= StepConv) && plan_i.ins.need) begin
      build_next_o = StepIns;
    end else if ((step_i <= StepIns) && plan_i.rem.need) begin
      build_next_o = StepRem;
    end else if ((step_i <= StepRem) && (plan_i.plan == PlanShrink) && shrink_copy_any_i) begin
      build_next_o = StepShrink;
    end else if ((step_i <= StepShrink) && move_alloc_any_i) begin
      build_next_o = StepMove;
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(lead_move_a, (lead_i && (step_i == StepMove)) |-> lead_left_i, clk_i, rst_ni)
  `PYS_ASSERT(chain_in_log_a, (step_i == StepChain) |-> (chain_index_i < LogIdxW'(AllocLogDepth)),
              clk_i, rst_ni)

endmodule
