// Update access paths: a shared bus row, per-memory link paths and grants, and answers routed by tag.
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

  // BUS ROW AND LINK PATHS
  output upd_bus_t                 bus_o,
  output upd_link_t [NumAlloc-1:0] link_o,

  // MEMORIES
  output logic [NumTargets-1:0]              mem_up_valid_o,
  input  logic [NumTargets-1:0]              mem_up_ready_i,
  output logic [  NumAlloc-1:0]              mem_up_link_o,
  output logic [NumTargets-1:0][UpdSrcW-1:0] mem_up_tag_o,
  input  logic [NumTargets-1:0]              mem_rsp_valid_i,
  input  logic [NumTargets-1:0][UpdSrcW-1:0] mem_rsp_tag_i,
  input  logic [NumTargets-1:0]              mem_rsp_write_i,
  input  logic [NumTargets-1:0][   RowW-1:0] mem_rdata_i
);

  localparam int unsigned NumSrc = 3;
  localparam logic [TargetW-1:0] ResultTarget = TargetW'(NumBanks);
  localparam logic [TargetW-1:0] RootTarget = TargetW'(NumBanks + 1);
  localparam int unsigned PendW = 3;

  // Index of a master in the per-memory round robin, equal to its source tag
  localparam int unsigned Eng = 0;
  localparam int unsigned Copy = 1;
  localparam int unsigned Alloc = 2;

  // The row owner doubles as the source tag of a bus grant
  if (UpdSrcEngine != 0 || UpdSrcCopy != 1 || UpdSrcAlloc != 2
      || ROW_ENGINE != 0 || ROW_COPIER != 1) begin : gen_tag_check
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

  // Read data is cut to the width of the memory, which answers zero above it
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

  // ROW OWNER
  // The owner is chosen a cycle ahead, so the row select is a flop and does
  // not wait for the grants. It passes only once the owner is taken or idle.
  row_owner_e               row_owner_q;
  row_owner_e               row_owner_d;
  logic                     owner_valid;
  logic                     other_valid;
  logic                     owner_taken;
  // The memory, stage and source of the owner's request are read by the checks only
  /* verilator lint_off UNUSEDSIGNAL */
  upd_req_t                 owner_req;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (row_owner_q == ROW_COPIER) begin
      owner_valid = copy_req_valid_i;
      other_valid = eng_req_valid_i;
      owner_req   = copy_req_i;
    end else begin
      owner_valid = eng_req_valid_i;
      other_valid = copy_req_valid_i;
      owner_req   = eng_req_i;
    end
  end

  assign owner_taken = eng_taken || copy_taken;
  assign row_owner_d = (other_valid && (owner_taken || !owner_valid))
                     ? row_owner_e'(~row_owner_q) : row_owner_q;

  // BUS ROW
  assign bus_o.write = owner_req.write;
  assign bus_o.row = owner_req.row;
  assign bus_o.mask = owner_req.mask;
  assign bus_o.wdata = owner_req.wdata;

  // LINK PATHS
  for (genvar m = 0; m < NumAlloc; m++) begin : g_link
    assign link_o[m].write = alloc_req_i[m].write;
    assign link_o[m].row   = alloc_req_i[m].row;
    assign link_o[m].mask  = alloc_req_i[m].mask;
    assign link_o[m].word  = alloc_req_i[m].wdata[LinkWordW-1:0];
  end

  // PER-MEMORY GRANTS
  // Only the row owner can be a candidate besides the allocator port, and the
  // copier never addresses the root table. Each master's win over the
  // allocator port is decided from its own request, and the row owner joins
  // only in the last gate, because row_owner_q also drives the whole bus row
  // and arrives late through its buffers.
  logic [NumTargets-1:0][NumSrc-1:0] select;  // picked source, before the memory is ready
  logic [NumTargets-1:0][NumSrc-1:0] grant;
  logic [NumTargets-1:0][       1:0] first_q;  // master tried first in this memory

  for (genvar t = 0; t < NumTargets; t++) begin : g_target
    localparam bit HasCopy = (t != 32'(RootTarget));

    logic [1:0] pick;
    logic       eng_wins;
    logic       copy_wins;
    logic       alloc_valid;

    if (t < NumAlloc) begin : g_alloc_port
      assign alloc_valid = alloc_req_valid_i[t];
    end else begin : g_no_alloc_port
      assign alloc_valid = 1'b0;
    end

    // Round robin from first_q over the engine, the copier and the allocator
    // port, in that order. The engine goes before the port only from its own
    // turn, and the copier from its own turn and the engine's.
    always_comb begin
      eng_wins = eng_req_valid_i && eng_free && (eng_target == TargetW'(t))
              && (!alloc_valid || first_q[t] == 2'(Eng));
      copy_wins = HasCopy && copy_req_valid_i && copy_free && (copy_target == TargetW'(t))
               && (!alloc_valid || first_q[t] != 2'(Alloc));

      select[t] = '0;
      select[t][Eng] = eng_wins && (row_owner_q == ROW_ENGINE);
      select[t][Copy] = copy_wins && (row_owner_q == ROW_COPIER);
      select[t][Alloc] = alloc_valid && !select[t][Eng] && !select[t][Copy];
      grant[t] = (active_q && mem_up_ready_i[t]) ? select[t] : '0;

      pick = 2'(Alloc);
      if (select[t][Eng]) begin
        pick = 2'(Eng);
      end else if (select[t][Copy]) begin
        pick = 2'(Copy);
      end
    end

    // Granted only in a cycle the wrapper takes it, so a grant never waits
    assign mem_up_valid_o[t] = (grant[t] != '0);
    assign mem_up_tag_o[t]   = select[t][Alloc] ? UpdSrcAlloc : UpdSrcW'(row_owner_q);

    if (t < NumAlloc) begin : g_link_select
      assign mem_up_link_o[t] = select[t][Alloc];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q[t] <= '0;
      end else if (grant[t] != '0) begin
        first_q[t] <= (pick == 2'(NumSrc - 1)) ? 2'd0 : pick + 2'd1;
      end
    end
  end

  // MASTER READY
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
      row_owner_q        <= ROW_ENGINE;
      eng_pend_q         <= '0;
      eng_pend_target_q  <= '0;
      copy_pend_q        <= '0;
      copy_pend_target_q <= '0;
    end else begin
      active_q    <= 1'b1;
      row_owner_q <= row_owner_d;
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
`ifndef SYNTHESIS
  // Waits counted for the bounds of the round robin and the row owner
  logic [NumAlloc-1:0][1:0] alloc_wait_q;  // ready cycles of its memory a port waited
  logic [1:0] owner_wait_q;  // ready cycles the owner waited while it could go
  logic [1:0] eng_turns_q;  // copier takes while the engine waits
  logic [1:0] copy_turns_q;  // engine takes while the copier waits
  logic owner_free;
  logic [TargetW-1:0] owner_target;
  logic owner_could_go;

  assign owner_free = (row_owner_q == ROW_COPIER) ? copy_free : eng_free;
  assign owner_target = target_of(owner_req);
  assign owner_could_go = owner_valid && owner_free && mem_up_ready_i[owner_target];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_wait_q <= '0;
      owner_wait_q <= '0;
      eng_turns_q  <= '0;
      copy_turns_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumAlloc; m++) begin
        if (!active_q || !alloc_req_valid_i[m] || alloc_req_ready_o[m]) begin
          alloc_wait_q[m] <= '0;
        end else if (mem_up_ready_i[m] && alloc_wait_q[m] != '1) begin
          alloc_wait_q[m] <= alloc_wait_q[m] + 2'd1;
        end
      end
      if (!active_q || !owner_valid || owner_taken) begin
        owner_wait_q <= '0;
      end else if (owner_could_go && owner_wait_q != '1) begin
        owner_wait_q <= owner_wait_q + 2'd1;
      end
      if (!eng_req_valid_i || eng_taken) begin
        eng_turns_q <= '0;
      end else if (copy_taken && eng_turns_q != '1) begin
        eng_turns_q <= eng_turns_q + 2'd1;
      end
      if (!copy_req_valid_i || copy_taken) begin
        copy_turns_q <= '0;
      end else if (eng_taken && copy_turns_q != '1) begin
        copy_turns_q <= copy_turns_q + 2'd1;
      end
    end
  end
`endif

  for (genvar t = 0; t < NumTargets; t++) begin : g_target_checks
    `PYS_ASSERT(one_grant_a, $onehot0(grant[t]), clk_i, rst_ni)
    `PYS_ASSERT(offer_taken_a, mem_up_valid_o[t] |-> mem_up_ready_i[t], clk_i, rst_ni)
    if (t < NumAlloc) begin : g_bus_check
      `PYS_ASSERT(bus_routed_a,
                  mem_up_valid_o[t] && !mem_up_link_o[t]
                  |-> owner_target == TargetW'(t) && mem_up_tag_o[t] == UpdSrcW'(row_owner_q),
                  clk_i, rst_ni)
    end else begin : g_root_check
      `PYS_ASSERT(
          bus_routed_a,
          mem_up_valid_o[t] |-> owner_target == TargetW'(t) && mem_up_tag_o[t] == UpdSrcEngine,
          clk_i, rst_ni)
    end
  end

  for (genvar m = 0; m < NumAlloc; m++) begin : g_alloc_checks
`ifndef SYNTHESIS
    localparam int unsigned DataW = data_width(m);
    localparam int unsigned WordW = (m == 32'(ResultTarget)) ? 2 * NextHopW : LinkWordW;
`endif

    `PYS_ASSERT(link_routed_a,
                mem_up_valid_o[m] && mem_up_link_o[m]
                |-> alloc_req_ready_o[m] && mem_up_tag_o[m] == UpdSrcAlloc
                    && link_o[m].write == alloc_req_i[m].write
                    && link_o[m].row == alloc_req_i[m].row
                    && link_o[m].mask == alloc_req_i[m].mask,
                clk_i, rst_ni)
    `PYS_ASSERT(link_repeat_a,
                alloc_req_valid_i[m] && alloc_req_i[m].write
                |-> alloc_req_i[m].wdata[DataW-1:0]
                    == {(DataW / WordW) {alloc_req_i[m].wdata[WordW-1:0]}},
                clk_i, rst_ni)
    `PYS_ASSERT(alloc_answer_routed_a,
                alloc_rsp_valid_o[m] == (mem_rsp_valid_i[m] && mem_rsp_tag_i[m] == UpdSrcAlloc)
                && (!alloc_rsp_valid_o[m] || alloc_rsp_o[m].rdata == answer_data[m]),
                clk_i, rst_ni)
    `PYS_ASSERT(alloc_served_a, alloc_wait_q[m] < 2'd3, clk_i, rst_ni)
  end

  `PYS_ASSERT(
      bus_owner_a,
      (eng_req_ready_o || copy_req_ready_o) |-> bus_o == {owner_req.write, owner_req.row, owner_req.mask, owner_req.wdata},
      clk_i, rst_ni)
  `PYS_ASSERT(one_bus_take_a, !(eng_req_ready_o && copy_req_ready_o), clk_i, rst_ni)
  `PYS_ASSERT(
      owner_only_a,
      (!eng_req_ready_o || row_owner_q == ROW_ENGINE) && (!copy_req_ready_o || row_owner_q == ROW_COPIER),
      clk_i, rst_ni)
  `PYS_ASSERT(owner_served_a, owner_wait_q < 2'd2, clk_i, rst_ni)
  `PYS_ASSERT(row_turn_a, eng_turns_q < 2'd2 && copy_turns_q < 2'd2, clk_i, rst_ni)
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
  `PYS_COVER(row_handover_c, eng_req_valid_i && copy_req_valid_i && row_owner_d != row_owner_q,
             clk_i, rst_ni)
  `PYS_COVER(
      eng_switch_c,
      eng_taken && eng_pend_q == PendW'(1) && eng_rsp_valid_o && eng_pend_target_q != eng_target,
      clk_i, rst_ni)

endmodule
