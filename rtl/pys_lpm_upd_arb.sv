// Update access bus: round-robin arbiter from the update masters to the memories, with answers routed by tag.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_arb
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumSrc = 3  // engine, copier, allocator
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // MASTERS
  input  logic     [NumSrc-1:0] req_valid_i,
  output logic     [NumSrc-1:0] req_ready_o,
  input  upd_req_t [NumSrc-1:0] req_i,
  output logic     [NumSrc-1:0] rsp_valid_o,
  output upd_rsp_t [NumSrc-1:0] rsp_o,

  // NODE BANKS
  output logic [NumStages-1:0]              bank_up_valid_o,
  input  logic [NumStages-1:0]              bank_up_ready_i,
  input  logic [NumStages-1:0]              bank_rsp_valid_i,
  input  logic [NumStages-1:0][UpdSrcW-1:0] bank_rsp_tag_i,
  input  logic [NumStages-1:0]              bank_rsp_write_i,
  input  logic [NumStages-1:0][   RowW-1:0] bank_rdata_i,

  // ROOT TABLE
  output logic               root_up_valid_o,
  input  logic               root_up_ready_i,
  input  logic               root_rsp_valid_i,
  input  logic [UpdSrcW-1:0] root_rsp_tag_i,
  input  logic               root_rsp_write_i,
  input  logic [  RootW-1:0] root_rdata_i,

  // RESULT MEMORY
  output logic                            result_up_valid_o,
  input  logic                            result_up_ready_i,
  input  logic                            result_rsp_valid_i,
  input  logic [             UpdSrcW-1:0] result_rsp_tag_i,
  input  logic                            result_rsp_write_i,
  input  logic [ResultLanes*NextHopW-1:0] result_rdata_i,

  // SHARED REQUEST FIELDS
  output logic                   up_write_o,
  output logic [    UpdRowW-1:0] up_row_o,
  output logic [UnitsPerRow-1:0] up_mask_o,
  output logic [       RowW-1:0] up_wdata_o,
  output logic [    UpdSrcW-1:0] up_tag_o
);

  localparam int unsigned SrcIdxW = $clog2(NumSrc);
  localparam int unsigned NumMems = NumStages + 2;  // banks, root table, result memory
  localparam int unsigned MemIdW = $clog2(NumMems);
  localparam int unsigned RootId = NumStages;
  localparam int unsigned ResultId = NumStages + 1;
  localparam int unsigned PendW = 2;  // at most two requests of a master in one memory

  logic     [ NumSrc-1:0]              target_ready;
  logic     [ NumSrc-1:0][ MemIdW-1:0] target_id;
  logic     [ NumSrc-1:0]              same_memory;
  logic     [ NumSrc-1:0]              eligible;
  logic     [ NumSrc-1:0]              grant;
  logic     [SrcIdxW-1:0]              grant_index;
  logic     [SrcIdxW-1:0]              next_index;
  logic     [SrcIdxW-1:0]              rr_first_q;  // tried first in this cycle
  logic                                active_q;
  upd_req_t                            chosen;
  logic                                taken;

  // ANSWERS
  logic     [NumMems-1:0]              mem_rsp_valid;
  logic     [NumMems-1:0][UpdSrcW-1:0] mem_rsp_tag;
  logic     [NumMems-1:0]              mem_rsp_write;
  logic     [NumMems-1:0][   RowW-1:0] mem_rdata;
  logic     [ NumSrc-1:0][NumMems-1:0] rsp_hit;
  logic     [ NumSrc-1:0]              rsp_any;
  logic     [ NumSrc-1:0][  PendW-1:0] pend_q;  // requests taken and not yet answered
  logic     [ NumSrc-1:0][ MemIdW-1:0] pend_id_q;  // memory of those requests

  // TARGET READY PER SOURCE
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      unique case (req_i[k].mem)
        MEM_BANK: begin
          target_ready[k] = (32'(req_i[k].stage) < NumStages) && bank_up_ready_i[req_i[k].stage];
          target_id[k]    = MemIdW'(req_i[k].stage);
        end
        MEM_ROOT: begin
          target_ready[k] = root_up_ready_i;
          target_id[k]    = MemIdW'(RootId);
        end
        MEM_RESULT: begin
          target_ready[k] = result_up_ready_i;
          target_id[k]    = MemIdW'(ResultId);
        end
        default: begin
          target_ready[k] = 1'b0;
          target_id[k]    = '0;
        end
      endcase
    end
  end

  // ONE MEMORY PER MASTER
  // A master may have requests waiting in only one memory at a time. One
  // memory answers in the order it took the requests and at most once per
  // cycle, so each master gets at most one answer per cycle. A master may
  // move on to another memory in the cycle its last answer arrives.
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      same_memory[k] = (pend_q[k] == '0) || (pend_id_q[k] == target_id[k])
                    || ((pend_q[k] == PendW'(1)) && rsp_any[k]);
      eligible[k] = active_q && req_valid_i[k] && target_ready[k] && same_memory[k];
    end
  end

  // ROUND-ROBIN PICK
  // Only sources whose target is free this cycle compete, so a busy bank
  // never holds up a request to another memory.
  function automatic logic [SrcIdxW-1:0] rr_source(input logic [SrcIdxW-1:0] first,
                                                   input int unsigned step);
    int unsigned index;
    index = 32'(first) + step;
    if (index >= NumSrc) begin
      index = index - NumSrc;
    end
    return SrcIdxW'(index);
  endfunction

  always_comb begin
    grant       = '0;
    grant_index = '0;
    for (int step = NumSrc - 1; step >= 0; step--) begin
      if (eligible[rr_source(rr_first_q, step)]) begin
        grant                              = '0;
        grant[rr_source(rr_first_q, step)] = 1'b1;
        grant_index                        = rr_source(rr_first_q, step);
      end
    end
  end

  assign taken       = |grant;
  assign req_ready_o = grant;
  assign next_index  = (grant_index == SrcIdxW'(NumSrc - 1)) ? '0 : grant_index + 1'b1;

  // No request is taken in reset or in the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_first_q <= '0;
    end else if (taken) begin
      rr_first_q <= next_index;
    end
  end

  // REQUEST ROUTING
  always_comb begin
    chosen = '0;
    for (int k = 0; k < NumSrc; k++) begin
      chosen = chosen | (req_i[k] & {$bits(upd_req_t) {grant[k]}});
    end
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      bank_up_valid_o[s] = taken && (chosen.mem == MEM_BANK) && (32'(chosen.stage) == s);
    end
  end

  assign root_up_valid_o   = taken && (chosen.mem == MEM_ROOT);
  assign result_up_valid_o = taken && (chosen.mem == MEM_RESULT);
  assign up_write_o        = chosen.write;
  assign up_row_o          = chosen.row;
  assign up_mask_o         = chosen.mask;
  assign up_wdata_o        = chosen.wdata;
  assign up_tag_o          = UpdSrcW'(grant_index);

  // ANSWER ROUTING
  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      mem_rsp_valid[s] = bank_rsp_valid_i[s];
      mem_rsp_tag[s]   = bank_rsp_tag_i[s];
      mem_rsp_write[s] = bank_rsp_write_i[s];
      mem_rdata[s]     = bank_rdata_i[s];
    end
    mem_rsp_valid[RootId]   = root_rsp_valid_i;
    mem_rsp_tag[RootId]     = root_rsp_tag_i;
    mem_rsp_write[RootId]   = root_rsp_write_i;
    mem_rdata[RootId]       = RowW'(root_rdata_i);
    mem_rsp_valid[ResultId] = result_rsp_valid_i;
    mem_rsp_tag[ResultId]   = result_rsp_tag_i;
    mem_rsp_write[ResultId] = result_rsp_write_i;
    mem_rdata[ResultId]     = RowW'(result_rdata_i);
  end

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      for (int m = 0; m < NumMems; m++) begin
        rsp_hit[k][m] = mem_rsp_valid[m] && (32'(mem_rsp_tag[m]) == k);
      end
      rsp_any[k]     = |rsp_hit[k];
      rsp_valid_o[k] = rsp_any[k];
      rsp_o[k].src   = UpdSrcW'(k);
      rsp_o[k].write = |(rsp_hit[k] & mem_rsp_write);
      rsp_o[k].rdata = '0;
      for (int m = 0; m < NumMems; m++) begin
        rsp_o[k].rdata = rsp_o[k].rdata | (mem_rdata[m] & {RowW{rsp_hit[k][m]}});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      pend_id_q <= '0;
    end else begin
      for (int k = 0; k < NumSrc; k++) begin
        pend_q[k] <= pend_q[k] + PendW'(grant[k]) - PendW'(rsp_any[k]);
        if (grant[k]) begin
          pend_id_q[k] <= target_id[k];
        end
      end
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned WaitW = $clog2(NumSrc) + 1;

  logic [NumSrc-1:0] accepted;
  logic any_accepted;
  /* verilator lint_off UNUSEDSIGNAL */
  upd_req_t accepted_req;  // src is checked against the master index
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumSrc-1:0] target_free;
  logic [NumSrc-1:0][WaitW-1:0] wait_q;  // cycles eligible and not served
  logic [NumSrc-1:0][PendW-1:0] shadow_level_q;
  logic [NumSrc-1:0][PendW-1:0][MemIdW-1:0] shadow_id_q;  // memory of each request in flight
  logic [NumSrc-1:0][PendW-1:0] shadow_write_q;
  logic [NumSrc-1:0][MemIdW-1:0] answer_id;

  always_comb begin
    accepted_req = '0;
    for (int k = 0; k < NumSrc; k++) begin
      accepted[k] = req_valid_i[k] && req_ready_o[k];
      target_free[k] = (req_i[k].mem == MEM_BANK && 32'(req_i[k].stage) < NumStages
                        && bank_up_ready_i[req_i[k].stage])
                    || (req_i[k].mem == MEM_ROOT && root_up_ready_i)
                    || (req_i[k].mem == MEM_RESULT && result_up_ready_i);
      if (accepted[k]) begin
        accepted_req = req_i[k];
      end
      answer_id[k] = '0;
      for (int m = 0; m < NumMems; m++) begin
        if (rsp_hit[k][m]) begin
          answer_id[k] = MemIdW'(m);
        end
      end
    end
  end

  assign any_accepted = |accepted;

  // A shadow list of the requests of each master in flight, oldest first,
  // checks that every answer comes from the memory of the oldest request,
  // with its write flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q         <= '0;
      shadow_level_q <= '0;
      shadow_id_q    <= '0;
      shadow_write_q <= '0;
    end else begin
      for (int k = 0; k < NumSrc; k++) begin
        logic [PendW:0] level;
        level = {1'b0, shadow_level_q[k]};
        if (rsp_any[k]) begin
          shadow_id_q[k][0]    <= shadow_id_q[k][1];
          shadow_write_q[k][0] <= shadow_write_q[k][1];
          level = level - 1'b1;
        end
        if (accepted[k]) begin
          shadow_id_q[k][level[0]]    <= target_id[k];
          shadow_write_q[k][level[0]] <= req_i[k].write;
          level = level + 1'b1;
        end
        shadow_level_q[k] <= PendW'(level);
        if (!(active_q && req_valid_i[k] && target_free[k] && same_memory[k]) || req_ready_o[k]) begin
          wait_q[k] <= '0;
        end else if (wait_q[k] != '1) begin
          wait_q[k] <= wait_q[k] + 1'b1;
        end
      end
    end
  end
`endif

  // ASSERTIONS
  for (genvar k = 0; k < NumSrc; k++) begin : g_src_check
    `PYS_ASSERT_KNOWN(req_valid_known_a, req_valid_i[k], clk_i, rst_ni)
    `PYS_ASSERT(req_hold_a,
                (req_valid_i[k] && !req_ready_o[k]) |=> (req_valid_i[k] && $stable(req_i[k])),
                clk_i, rst_ni)
    `PYS_ASSERT(req_src_a, req_valid_i[k] |-> (32'(req_i[k].src) == k), clk_i, rst_ni)
    `PYS_ASSERT(req_mem_a, req_valid_i[k] |-> (req_i[k].mem != 2'd3), clk_i, rst_ni)
    `PYS_ASSERT(
        req_stage_a,
        (req_valid_i[k] && (req_i[k].mem == MEM_BANK)) |-> (32'(req_i[k].stage) < NumStages), clk_i,
        rst_ni)
    `PYS_ASSERT(ready_rule_a, req_ready_o[k] |-> (req_valid_i[k] && target_ready[k]), clk_i, rst_ni)
    `PYS_ASSERT(one_memory_a, req_ready_o[k] |-> same_memory[k], clk_i, rst_ni)
    `PYS_ASSERT(rr_turn_a, (eligible[k] && (32'(rr_first_q) == k)) |-> req_ready_o[k], clk_i,
                rst_ni)
    `PYS_ASSERT(one_answer_a, $onehot0(rsp_hit[k]), clk_i, rst_ni)
    `PYS_ASSERT(answer_expected_a, rsp_valid_o[k] |-> (pend_q[k] != '0), clk_i, rst_ni)
    `PYS_ASSERT(pend_bound_a, pend_q[k] <= PendW'(2), clk_i, rst_ni)
    `PYS_ASSERT(shadow_level_a, shadow_level_q[k] == pend_q[k], clk_i, rst_ni)
    `PYS_ASSERT(answer_in_order_a,
                rsp_valid_o[k]
                |-> (answer_id[k] == shadow_id_q[k][0]
                     && rsp_o[k].write == shadow_write_q[k][0]),
                clk_i, rst_ni)
    `PYS_ASSERT(
        answer_fields_a,
        rsp_valid_o[k] |-> (32'(rsp_o[k].src) == k && rsp_o[k].rdata == mem_rdata[answer_id[k]]),
        clk_i, rst_ni)
    `PYS_ASSERT(served_in_time_a, wait_q[k] < WaitW'(NumSrc), clk_i, rst_ni)
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_bank_check
    `PYS_ASSERT(bank_ready_a, bank_up_valid_o[s] |-> bank_up_ready_i[s], clk_i, rst_ni)
    `PYS_ASSERT(bank_valid_a,
                bank_up_valid_o[s]
                  == (any_accepted && accepted_req.mem == MEM_BANK && 32'(accepted_req.stage) == s),
                clk_i, rst_ni)
  end

  `PYS_ASSERT(one_grant_a, $onehot0(req_ready_o), clk_i, rst_ni)
  `PYS_ASSERT(root_ready_a, root_up_valid_o |-> root_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(result_ready_a, result_up_valid_o |-> result_up_ready_i, clk_i, rst_ni)
  `PYS_ASSERT(one_target_a, $onehot0({bank_up_valid_o, root_up_valid_o, result_up_valid_o}), clk_i,
              rst_ni)
  `PYS_ASSERT(rr_first_range_a, 32'(rr_first_q) < NumSrc, clk_i, rst_ni)
  `PYS_ASSERT(root_valid_a, root_up_valid_o == (any_accepted && accepted_req.mem == MEM_ROOT),
              clk_i, rst_ni)
  `PYS_ASSERT(result_valid_a,
              result_up_valid_o == (any_accepted && accepted_req.mem == MEM_RESULT), clk_i, rst_ni)
  `PYS_ASSERT(
      fields_routed_a,
      any_accepted |-> up_write_o == accepted_req.write && up_row_o == accepted_req.row && up_mask_o == accepted_req.mask && up_wdata_o == accepted_req.wdata && up_tag_o == accepted_req.src,
      clk_i, rst_ni)

endmodule
