// Allocator handshake of the update engine and the record of the blocks one command takes.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_blocks
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e state_i,
  input logic       start_i,        // the plan enters allocation
  input logic       command_i,      // a command is offered to the idle engine
  input logic       fail_done_i,
  input logic       move_again_i,      // the moving group asks again in another bank
  input logic       move_start_i,
  input logic       alt_refused_i,     // the step has an alternative request for a refusal
  input logic       alt_unadmitted_i,  // and for a grant that its bank did not admit
  input logic       shrink_busy_i,
  input logic       build_load_i,      // a build write or copy was taken
  input step_e      alloc_first_i,
  input step_e      alloc_next_i,
  input step_e      restart_i,         // first step after a restart of a moving group
  input logic       [LogIdxW-1:0] chain_resume_i,
  input alloc_req_t request_i,
  input step_e      build_first_i,
  input step_e      build_next_i,

  // ALLOCATOR
  output logic       alloc_valid_o,
  input  logic       alloc_ready_i,
  output alloc_req_t alloc_req_o,
  input  logic       alloc_rsp_valid_i,
  input  alloc_rsp_t alloc_rsp_i,
  output logic       answer_o,           // an answer to a request that was taken
  output logic       stray_o,            // an answer with no request outstanding, ignored
  output logic       retry_start_o,      // the step asks again with its alternative
  output logic       retry_o,

  // BLOCK GIVEN BACK AT ONCE
  output logic      giveback_valid_o,
  input  logic      giveback_take_i,
  output free_req_t giveback_o,

  // RECORD
  output step_e                          step_o,
  output logic       [      LogIdxW-1:0] chain_index_o,
  output free_req_t  [AllocLogDepth-1:0] log_o,
  output logic       [      LogIdxW-1:0] log_count_o,
  output logic       [       StageW-1:0] last_stage_o,
  output alloc_rsp_t                     ins_ptr_o,
  output alloc_rsp_t                     conv_ptr_o,
  output alloc_rsp_t                     rem_ptr_o,
  output alloc_rsp_t                     bottom_leaf_ptr_o,
  output alloc_rsp_t                     bottom_result_ptr_o
);

  // REGISTERS
  step_e                          step_q;
  logic       [      LogIdxW-1:0] chain_index_q;
  logic                           alloc_valid_q;
  alloc_req_t                     alloc_req_q;
  logic                           alloc_wait_q;
  free_req_t  [AllocLogDepth-1:0] log_q;
  logic       [      LogIdxW-1:0] log_count_q;
  logic       [       StageW-1:0] last_stage_q;
  alloc_rsp_t                     ins_ptr_q;
  alloc_rsp_t                     conv_ptr_q;
  alloc_rsp_t                     rem_ptr_q;
  alloc_rsp_t                     bottom_leaf_ptr_q;
  alloc_rsp_t                     bottom_result_ptr_q;

  logic                           retry_q;
  logic                           giveback_valid_q;
  free_req_t                      giveback_q;

  logic                           alloc_take;
  logic                           retry_start;
  logic                           giveback_start;

  assign alloc_take = alloc_valid_q && alloc_ready_i;
  assign stray_o    = alloc_rsp_valid_i && !alloc_wait_q && !alloc_take;
  assign answer_o   = alloc_rsp_valid_i && !stray_o;

  // A grant that is not kept goes back before the next request, so that its bank can count it
  assign retry_start = answer_o && (state_i == StAlloc) && !retry_q
                    && ((alt_refused_i && !alloc_rsp_i.ok)
                        || (alt_unadmitted_i && alloc_rsp_i.ok && !alloc_rsp_i.admitted));
  assign giveback_start = answer_o && (state_i == StAlloc) && alloc_rsp_i.ok
                       && (retry_start || move_start_i);

  // STEPS AND LOG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q              <= StepDone;
      chain_index_q       <= '0;
      alloc_valid_q       <= 1'b0;
      alloc_req_q         <= '0;
      alloc_wait_q        <= 1'b0;
      retry_q             <= 1'b0;
      giveback_valid_q    <= 1'b0;
      giveback_q          <= '0;
      log_q               <= '0;
      log_count_q         <= '0;
      last_stage_q        <= '0;
      ins_ptr_q           <= '0;
      conv_ptr_q          <= '0;
      rem_ptr_q           <= '0;
      bottom_leaf_ptr_q   <= '0;
      bottom_result_ptr_q <= '0;
    end else begin
      if (alloc_take) begin
        alloc_valid_q <= 1'b0;
      end

      if (giveback_start) begin
        giveback_valid_q <= 1'b1;
        giveback_q       <= '{
            mem: alloc_req_q.mem,
            stage: alloc_rsp_i.stage,
            addr: alloc_rsp_i.addr,
            size: alloc_req_q.size,
            resv: alloc_req_q.resv,
            deferred: 1'b0
        };
      end else if (giveback_take_i) begin
        giveback_valid_q <= 1'b0;
      end
      if (retry_start) begin
        retry_q <= 1'b1;
      end

      if (start_i) begin
        retry_q             <= 1'b0;
        step_q              <= alloc_first_i;
        chain_index_q       <= '0;
        log_count_q         <= '0;
        bottom_leaf_ptr_q   <= '0;
        bottom_result_ptr_q <= '0;
      end

      unique case (state_i)
        StIdle: begin
          if (command_i) begin
            log_count_q <= '0;
          end
        end

        StAlloc: begin
          if (step_q == StepDone) begin
            step_q        <= build_first_i;
            chain_index_q <= LogIdxW'(1);
          end else if (!alloc_valid_q && !alloc_wait_q && !shrink_busy_i
                       && !giveback_valid_q) begin
            alloc_valid_q <= 1'b1;
            alloc_req_q   <= request_i;
          end
          if (alloc_take) begin
            alloc_wait_q <= 1'b1;
          end
          if (answer_o) begin
            alloc_wait_q <= 1'b0;
            if (!move_start_i && !retry_start && alloc_rsp_i.ok) begin
              log_q[log_count_q] <= '{
                mem: alloc_req_q.mem,
                stage: alloc_rsp_i.stage,
                addr: alloc_rsp_i.addr,
                size: alloc_req_q.size,
                resv: alloc_req_q.resv,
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
              // The chain follows a restarted group's arrays, so it picks up its own count again
              if ((alloc_next_i == StepChain) && (step_q != StepChain)) begin
                chain_index_q <= chain_resume_i;
              end
              step_q        <= alloc_next_i;
              retry_q       <= 1'b0;
            end
          end
        end

        StBuild: begin
          if ((step_q != StepDone) && build_load_i) begin
            chain_index_q <= chain_index_q + 1'b1;
            step_q        <= build_next_i;
          end
        end

        StFailFree: begin
          if (fail_done_i) begin
            log_count_q <= '0;
            if (move_again_i) begin
              // The moving group takes its blocks again, led by the group that was refused
              retry_q             <= 1'b0;
              step_q              <= restart_i;
              chain_index_q       <= '0;
              bottom_leaf_ptr_q   <= '0;
              bottom_result_ptr_q <= '0;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // OUTPUTS
  assign retry_start_o       = retry_start;
  assign retry_o             = retry_q;
  assign giveback_valid_o    = giveback_valid_q;
  assign giveback_o          = giveback_q;
  assign alloc_valid_o       = alloc_valid_q;
  assign alloc_req_o         = alloc_req_q;
  assign step_o              = step_q;
  assign chain_index_o       = chain_index_q;
  assign log_o               = log_q;
  assign log_count_o         = log_count_q;
  assign last_stage_o        = last_stage_q;
  assign ins_ptr_o           = ins_ptr_q;
  assign conv_ptr_o          = conv_ptr_q;
  assign rem_ptr_o           = rem_ptr_q;
  assign bottom_leaf_ptr_o   = bottom_leaf_ptr_q;
  assign bottom_result_ptr_o = bottom_result_ptr_q;

  // ASSERTIONS
  `PYS_ASSERT(alloc_hold_a, (alloc_valid_o && !alloc_ready_i) |=> (alloc_valid_o && $stable
                            (alloc_req_o)), clk_i, rst_ni)
  `PYS_ASSERT(alloc_range_a, alloc_valid_o |-> (alloc_req_o.stage_lo <= alloc_req_o.stage_hi),
              clk_i, rst_ni)
  `PYS_ASSERT(one_outstanding_a, alloc_valid_o |-> !alloc_wait_q, clk_i, rst_ni)
  `PYS_ASSERT(alloc_log_bound_a, log_count_q <= LogIdxW'(AllocLogDepth), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(step_known_a, step_q, clk_i, rst_ni)
  `PYS_ASSERT(giveback_before_request_a, giveback_valid_q |-> !alloc_valid_q, clk_i, rst_ni)
  `PYS_ASSERT(giveback_immediate_a, giveback_valid_q |-> !giveback_q.deferred, clk_i, rst_ni)
  `PYS_ASSERT(retry_once_a, retry_start |-> !retry_q, clk_i, rst_ni)
  `PYS_COVER(retry_room_c, retry_start && alloc_rsp_i.ok, clk_i, rst_ni)
  `PYS_COVER(retry_refused_c, retry_start && !alloc_rsp_i.ok, clk_i, rst_ni)

endmodule
