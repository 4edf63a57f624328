// Update access paths: one round-robin arbiter per memory, with answers routed by tag.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_arb
  import pys_lpm_pkg::*;
#(
  parameter int unsigned NumBanks = NumStages,  // smaller only in the proof
  localparam int unsigned NumAlloc = NumBanks + 1,
  localparam int unsigned NumTargets = NumBanks + 2,  // banks, result memory, root table
  localparam int unsigned TargetW = $clog2(NumTargets)
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // UPDATE ENGINE
  input  logic     eng_req_valid_i,
  output logic     eng_req_ready_o,
  input  upd_req_t eng_req_i,
  output logic     eng_rsp_valid_o,
  output upd_rsp_t eng_rsp_o,

  // ARRAY COPIER
  input  logic     copy_req_valid_i,
  output logic     copy_req_ready_o,
  input  upd_req_t copy_req_i,
  output logic     copy_rsp_valid_o,
  output upd_rsp_t copy_rsp_o,

  // ALLOCATOR, ONE PORT PER BANK AND FOR THE RESULT MEMORY
  input  logic     [NumAlloc-1:0] alloc_req_valid_i,
  output logic     [NumAlloc-1:0] alloc_req_ready_o,
  input  upd_req_t [NumAlloc-1:0] alloc_req_i,
  output logic     [NumAlloc-1:0] alloc_rsp_valid_o,
  output upd_rsp_t [NumAlloc-1:0] alloc_rsp_o,

  // MEMORIES
  output logic     [NumTargets-1:0]              mem_up_valid_o,
  input  logic     [NumTargets-1:0]              mem_up_ready_i,
  output upd_req_t [NumTargets-1:0]              mem_up_o,
  input  logic     [NumTargets-1:0]              mem_rsp_valid_i,
  input  logic     [NumTargets-1:0][UpdSrcW-1:0] mem_rsp_tag_i,
  input  logic     [NumTargets-1:0]              mem_rsp_write_i,
  input  logic     [NumTargets-1:0][   RowW-1:0] mem_rdata_i
);

  localparam int unsigned NumSrc = 3;
  localparam logic [TargetW-1:0] ResultTarget = TargetW'(NumBanks);
  localparam logic [TargetW-1:0] RootTarget = TargetW'(NumBanks + 1);
  localparam int unsigned PendW = 3;

  // Index of a master in the per-memory round robin, equal to its source tag
  localparam int unsigned Eng = 0;
  localparam int unsigned Copy = 1;
  localparam int unsigned Alloc = 2;

  if (UpdSrcEngine != 0 || UpdSrcCopy != 1 || UpdSrcAlloc != 2) begin : gen_tag_check
    $error("pys_lpm_upd_arb expects source tags 0, 1 and 2");
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [TargetW-1:0] target_of(input upd_req_t req);  // memory and stage only
    unique case (req.mem)
      MEM_RESULT: return ResultTarget;
      MEM_ROOT: return RootTarget;
      default: return TargetW'(req.stage);
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Write data and read data are cut to the width of the memory, because
  // its wrapper uses no more and answers zero above it.
  function automatic int unsigned data_width(input int unsigned target);
    if (target == 32'(ResultTarget)) begin
      return ResultLanes * NextHopW;
    end else if (target == 32'(RootTarget)) begin
      return RootW;
    end
    return RowW;
  endfunction

  logic               active_q;  // nothing is taken in reset or in the first cycle after it

  // ONE MEMORY PER MASTER
  // The engine and the copier may have requests outstanding in one memory at
  // a time, so their answers come from that memory alone, in order and at
  // most one per cycle. A master may move on in the cycle its last answer arrives.
  logic [  PendW-1:0] eng_pend_q;
  logic [TargetW-1:0] eng_pend_target_q;
  logic [  PendW-1:0] copy_pend_q;
  logic [TargetW-1:0] copy_pend_target_q;
  logic [TargetW-1:0] eng_target;
  logic [TargetW-1:0] copy_target;
  logic               eng_free;
  logic               copy_free;
  logic               eng_taken;
  logic               copy_taken;

  assign eng_target = target_of(eng_req_i);
  assign copy_target = target_of(copy_req_i);
  assign eng_free = (eng_pend_q == '0) || (eng_pend_target_q == eng_target)
                 || ((eng_pend_q == PendW'(1)) && eng_rsp_valid_o);
  assign copy_free = (copy_pend_q == '0) || (copy_pend_target_q == copy_target)
                  || ((copy_pend_q == PendW'(1)) && copy_rsp_valid_o);

  // PER-MEMORY ARBITERS
  // The copier never addresses the root table, and allocator port m serves
  // memory m only, so those sources have no path to the other memories.
  logic [NumTargets-1:0][NumSrc-1:0] eligible;
  logic [NumTargets-1:0][NumSrc-1:0] select;  // picked source, before the memory is ready
  logic [NumTargets-1:0][NumSrc-1:0] grant;
  logic [NumTargets-1:0][       1:0] first_q;  // master tried first in this memory

  for (genvar t = 0; t < NumTargets; t++) begin : g_target
    localparam int unsigned DataW = data_width(t);
    localparam bit HasCopy = (t != 32'(RootTarget));

    logic     [       1:0] pick;
    logic     [       2:0] candidate;
    logic                  alloc_valid;
    upd_req_t              alloc_req;
    upd_req_t [NumSrc-1:0] offer;  // each source's request, cut to this memory

    if (t < NumAlloc) begin : g_alloc_port
      assign alloc_valid = alloc_req_valid_i[t];
      assign alloc_req   = alloc_req_i[t];
    end else begin : g_no_alloc_port
      assign alloc_valid = 1'b0;
      assign alloc_req   = '0;
    end

    always_comb begin
      offer[Eng]         = eng_req_i;
      offer[Eng].wdata   = RowW'(eng_req_i.wdata[DataW-1:0]);
      offer[Alloc]       = alloc_req;
      offer[Alloc].wdata = RowW'(alloc_req.wdata[DataW-1:0]);
      offer[Copy]        = '0;
      eligible[t][Eng]   = eng_req_valid_i && (eng_target == TargetW'(t)) && eng_free;
      eligible[t][Copy]  = 1'b0;
      eligible[t][Alloc] = alloc_valid;
      if (HasCopy) begin
        offer[Copy]       = copy_req_i;
        offer[Copy].wdata = RowW'(copy_req_i.wdata[DataW-1:0]);
        eligible[t][Copy] = copy_req_valid_i && (copy_target == TargetW'(t)) && copy_free;
      end

      // Round robin from first_q, wrapped without a modulo
      pick = first_q[t];
      for (int step = NumSrc - 1; step >= 0; step--) begin
        candidate = {1'b0, first_q[t]} + 3'(step);
        if (candidate >= 3'(NumSrc)) begin
          candidate = candidate - 3'(NumSrc);
        end
        if (eligible[t][candidate[1:0]]) begin
          pick = candidate[1:0];
        end
      end

      select[t] = '0;
      if (eligible[t] != '0) begin
        select[t][pick] = 1'b1;
      end
      grant[t] = (active_q && mem_up_ready_i[t]) ? select[t] : '0;
    end

    // Offered only in a cycle the wrapper takes it, so an offer never waits
    assign mem_up_valid_o[t] = (grant[t] != '0);

    // AND-OR select from the one-hot pick. The fields are left to the wrapper,
    // which reads them only with mem_up_valid_o.
    always_comb begin
      mem_up_o[t] = '0;
      for (int unsigned source = 0; source < NumSrc; source++) begin
        mem_up_o[t] |= offer[source] & {$bits(upd_req_t) {select[t][source]}};
      end
      mem_up_o[t].src = '0;
      for (int unsigned source = 0; source < NumSrc; source++) begin
        mem_up_o[t].src |= select[t][source] ? UpdSrcW'(source) : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q[t] <= '0;
      end else if (grant[t] != '0) begin
        first_q[t] <= (pick == 2'(NumSrc - 1)) ? 2'd0 : pick + 2'd1;
      end
    end
  end

  // GRANTS
  always_comb begin
    eng_taken  = 1'b0;
    copy_taken = 1'b0;
    for (int unsigned t = 0; t < NumTargets; t++) begin
      eng_taken |= grant[t][Eng];
      copy_taken |= grant[t][Copy];
    end
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      alloc_req_ready_o[m] = grant[m][Alloc];
    end
  end

  assign eng_req_ready_o  = eng_taken;
  assign copy_req_ready_o = copy_taken;

  // ANSWERS
  // The engine and the copier each take answers from one memory at a time, so
  // their answer vectors are one-hot and the read data is an AND-OR.
  logic [NumTargets-1:0]           eng_answers;
  logic [NumTargets-1:0]           copy_answers;
  logic [NumTargets-1:0][RowW-1:0] answer_data;  // read data cut to the memory's width

  for (genvar t = 0; t < NumTargets; t++) begin : g_answer
    localparam int unsigned DataW = data_width(t);

    assign answer_data[t] = RowW'(mem_rdata_i[t][DataW-1:0]);
    assign eng_answers[t] = mem_rsp_valid_i[t] && (mem_rsp_tag_i[t] == UpdSrcEngine);
    assign copy_answers[t] = mem_rsp_valid_i[t] && (mem_rsp_tag_i[t] == UpdSrcCopy)
                          && (t != 32'(RootTarget));
  end

  always_comb begin
    eng_rsp_valid_o  = (eng_answers != '0);
    eng_rsp_o        = '0;
    eng_rsp_o.src    = UpdSrcEngine;
    copy_rsp_valid_o = (copy_answers != '0);
    copy_rsp_o       = '0;
    copy_rsp_o.src   = UpdSrcCopy;
    for (int unsigned t = 0; t < NumTargets; t++) begin
      eng_rsp_o.write |= eng_answers[t] && mem_rsp_write_i[t];
      eng_rsp_o.rdata |= answer_data[t] & {RowW{eng_answers[t]}};
      copy_rsp_o.write |= copy_answers[t] && mem_rsp_write_i[t];
      copy_rsp_o.rdata |= answer_data[t] & {RowW{copy_answers[t]}};
    end
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      alloc_rsp_valid_o[m] = mem_rsp_valid_i[m] && (mem_rsp_tag_i[m] == UpdSrcAlloc);
      alloc_rsp_o[m].src   = UpdSrcAlloc;
      alloc_rsp_o[m].write = mem_rsp_write_i[m];
      alloc_rsp_o[m].rdata = answer_data[m];
    end
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q           <= 1'b0;
      eng_pend_q         <= '0;
      eng_pend_target_q  <= '0;
      copy_pend_q        <= '0;
      copy_pend_target_q <= '0;
    end else begin
      active_q    <= 1'b1;
      eng_pend_q  <= eng_pend_q + PendW'(eng_taken) - PendW'(eng_rsp_valid_o);
      copy_pend_q <= copy_pend_q + PendW'(copy_taken) - PendW'(copy_rsp_valid_o);
      if (eng_taken) begin
        eng_pend_target_q <= eng_target;
      end
      if (copy_taken) begin
        copy_pend_target_q <= copy_target;
      end
    end
  end

  // ASSERTIONS
  for (genvar t = 0; t < NumTargets; t++) begin : g_target_checks
    `PYS_ASSERT(one_grant_a, $onehot0(grant[t]), clk_i, rst_ni)
    `PYS_ASSERT(offer_taken_a, mem_up_valid_o[t] |-> mem_up_ready_i[t], clk_i, rst_ni)
    `PYS_ASSERT(offer_routed_a, mem_up_valid_o[t] |-> target_of(mem_up_o[t]) == TargetW'(t), clk_i,
                rst_ni)
  end

  `PYS_ASSERT(eng_one_memory_a, $onehot0(eng_answers), clk_i, rst_ni)
  `PYS_ASSERT(copy_one_memory_a, $onehot0(copy_answers), clk_i, rst_ni)
  `PYS_ASSERT(eng_answer_pending_a, eng_rsp_valid_o |-> eng_pend_q != '0, clk_i, rst_ni)
  `PYS_ASSERT(copy_answer_pending_a, copy_rsp_valid_o |-> copy_pend_q != '0, clk_i, rst_ni)
  `PYS_ASSERT(eng_answer_target_a, eng_rsp_valid_o |-> eng_answers[eng_pend_target_q], clk_i,
              rst_ni)
  `PYS_ASSERT(copy_answer_target_a, copy_rsp_valid_o |-> copy_answers[copy_pend_target_q], clk_i,
              rst_ni)
  `PYS_ASSERT(eng_pend_range_a, eng_pend_q <= PendW'(3), clk_i, rst_ni)
  `PYS_ASSERT(copy_pend_range_a, copy_pend_q <= PendW'(3), clk_i, rst_ni)
  `PYS_ASSERT(eng_hold_a, eng_req_valid_i && !eng_req_ready_o |=> eng_req_valid_i && $stable
                          (eng_req_i), clk_i, rst_ni)
  `PYS_ASSERT(copy_hold_a, copy_req_valid_i && !copy_req_ready_o |=> copy_req_valid_i && $stable
                           (copy_req_i), clk_i, rst_ni)
  `PYS_ASSERT(closed_after_reset_a, !active_q |-> mem_up_valid_o == '0, clk_i, rst_ni)
  `PYS_ASSERT(copy_not_root_a, copy_req_valid_i |-> (copy_req_i.mem != MEM_ROOT), clk_i, rst_ni)
  `PYS_ASSERT(root_engine_answer_a,
              mem_rsp_valid_i[RootTarget] |-> (mem_rsp_tag_i[RootTarget] == UpdSrcEngine), clk_i,
              rst_ni)
  `PYS_COVER(parallel_grants_c, $countones(mem_up_valid_o) > 1, clk_i, rst_ni)
  `PYS_COVER(
      eng_switch_c,
      eng_taken && eng_pend_q == PendW'(1) && eng_rsp_valid_o && eng_pend_target_q != eng_target,
      clk_i, rst_ni)

endmodule
