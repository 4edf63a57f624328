// Formal wrapper of the update bus arbiter, with each memory modelled by its port contract.
module pys_lpm_upd_arb_props
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumSrc = 3,
  localparam int unsigned WaitW = 3,
  localparam int unsigned DataW = 4,
  localparam int unsigned NumMems = NumStages + 2,
  localparam int unsigned MemIdW = 5
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic     [NumSrc-1:0]               req_valid_i,
  input upd_req_t [NumSrc-1:0]               req_raw_i,
  input logic     [NumMems-1:0]              lookup_busy_i,  // lookup side of each memory
  input logic     [NumStages-1:0][DataW-1:0] bank_rdata_raw_i,
  input logic     [DataW-1:0]                root_rdata_raw_i,
  input logic     [DataW-1:0]                result_rdata_raw_i
);

  localparam int unsigned RootId = NumStages;
  localparam int unsigned ResultId = NumStages + 1;

  // NARROW DATA
  // Write and read data are free in their low DataW bits only and zero above.
  // Every bit goes through the same mux, and full widths make the proof too slow.
  upd_req_t [NumSrc-1:0]                req;
  logic [NumStages-1:0][RowW-1:0]       bank_rdata;
  logic [RootW-1:0]                     root_rdata;
  logic [ResultLanes*NextHopW-1:0]      result_rdata;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      req[k] = req_raw_i[k];
      req[k].wdata = RowW'(req_raw_i[k].wdata[DataW-1:0]);
    end
    for (int s = 0; s < NumStages; s++) begin
      bank_rdata[s] = RowW'(bank_rdata_raw_i[s]);
    end
  end

  assign root_rdata = RootW'(root_rdata_raw_i);
  assign result_rdata = (ResultLanes * NextHopW)'(result_rdata_raw_i);

  logic [NumSrc-1:0]              req_ready;
  logic [NumSrc-1:0]              rsp_valid;
  upd_rsp_t [NumSrc-1:0]          rsp;
  logic [NumStages-1:0]           bank_up_valid;
  logic                           root_up_valid;
  logic                           result_up_valid;
  logic                           up_write;
  logic [UpdRowW-1:0]             up_row;
  logic [UnitsPerRow-1:0]         up_mask;
  logic [RowW-1:0]                up_wdata;
  logic [UpdSrcW-1:0]             up_tag;

  // MEMORY MODELS
  // One held request per memory, performed in the first cycle without a
  // lookup and answered one cycle later, with the tag it was taken with.
  logic [NumMems-1:0]             mem_up_valid;
  logic [NumMems-1:0]             mem_ready;
  logic [NumMems-1:0]             mem_perform;
  logic [NumMems-1:0]             held_q = '0;
  logic [NumMems-1:0][UpdSrcW-1:0] held_tag_q;
  logic [NumMems-1:0]             held_write_q;
  logic [NumMems-1:0]             answer_q = '0;
  logic [NumMems-1:0][UpdSrcW-1:0] answer_tag_q;
  logic [NumMems-1:0]             answer_write_q;

  assign mem_up_valid = {result_up_valid, root_up_valid, bank_up_valid};

  always_comb begin
    for (int m = 0; m < NumMems; m++) begin
      mem_ready[m]   = !held_q[m] || !lookup_busy_i[m];
      mem_perform[m] = held_q[m] && !lookup_busy_i[m];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q   <= '0;
      answer_q <= '0;
    end else begin
      answer_q <= mem_perform;
      for (int m = 0; m < NumMems; m++) begin
        if (mem_perform[m]) begin
          held_q[m]         <= 1'b0;
          answer_tag_q[m]   <= held_tag_q[m];
          answer_write_q[m] <= held_write_q[m];
        end
        if (mem_up_valid[m]) begin
          held_q[m]       <= 1'b1;
          held_tag_q[m]   <= up_tag;
          held_write_q[m] <= up_write;
        end
      end
    end
  end

  pys_lpm_upd_arb u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_valid_i       (req_valid_i),
    .req_ready_o       (req_ready),
    .req_i             (req),
    .rsp_valid_o       (rsp_valid),
    .rsp_o             (rsp),
    .bank_up_valid_o   (bank_up_valid),
    .bank_up_ready_i   (mem_ready[NumStages-1:0]),
    .bank_rsp_valid_i  (answer_q[NumStages-1:0]),
    .bank_rsp_tag_i    (answer_tag_q[NumStages-1:0]),
    .bank_rsp_write_i  (answer_write_q[NumStages-1:0]),
    .bank_rdata_i      (bank_rdata),
    .root_up_valid_o   (root_up_valid),
    .root_up_ready_i   (mem_ready[RootId]),
    .root_rsp_valid_i  (answer_q[RootId]),
    .root_rsp_tag_i    (answer_tag_q[RootId]),
    .root_rsp_write_i  (answer_write_q[RootId]),
    .root_rdata_i      (root_rdata),
    .result_up_valid_o (result_up_valid),
    .result_up_ready_i (mem_ready[ResultId]),
    .result_rsp_valid_i(answer_q[ResultId]),
    .result_rsp_tag_i  (answer_tag_q[ResultId]),
    .result_rsp_write_i(answer_write_q[ResultId]),
    .result_rdata_i    (result_rdata),
    .up_write_o        (up_write),
    .up_row_o          (up_row),
    .up_mask_o         (up_mask),
    .up_wdata_o        (up_wdata),
    .up_tag_o          (up_tag)
  );

  // RESET
  logic started_q = 1'b0;
  logic active_q = 1'b0;  // the arbiter takes nothing in the first cycle after reset

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    active_q <= started_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // TARGET OF EACH MASTER
  logic [NumSrc-1:0]              target_ready;
  logic [NumSrc-1:0][MemIdW-1:0]  target_id;
  logic [NumSrc-1:0]              taken;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      target_id[k] = (req[k].mem == MEM_ROOT) ? MemIdW'(RootId)
                   : (req[k].mem == MEM_RESULT) ? MemIdW'(ResultId) : MemIdW'(req[k].stage);
      target_ready[k] = ((req[k].mem == MEM_BANK && 32'(req[k].stage) < NumStages)
                         || req[k].mem == MEM_ROOT || req[k].mem == MEM_RESULT)
                     && mem_ready[target_id[k]];
      taken[k] = req_valid_i[k] && req_ready[k];
    end
  end

  // TAKEN REQUEST
  upd_req_t          taken_req;
  logic              any_taken;
  logic [UpdSrcW-1:0] taken_src;

  always_comb begin
    taken_req = '0;
    taken_src = '0;
    for (int k = 0; k < NumSrc; k++) begin
      if (taken[k]) begin
        taken_req = req[k];
        taken_src = UpdSrcW'(k);
      end
    end
  end

  assign any_taken = |taken;

  // REQUESTS IN FLIGHT PER MASTER
  // A master may have requests in one memory only, and at most two there.
  // The oldest two are kept in order to check where each answer comes from.
  logic [NumSrc-1:0][1:0]             level_q;
  logic [NumSrc-1:0][1:0][MemIdW-1:0] inflight_id_q;
  logic [NumSrc-1:0][1:0]             inflight_write_q;
  logic [NumSrc-1:0][NumMems-1:0]     answer_from;
  logic [NumSrc-1:0]                  answered;
  logic [NumSrc-1:0][MemIdW-1:0]      answer_id;
  logic [NumSrc-1:0]                  may_move;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      answer_id[k] = '0;
      for (int m = 0; m < NumMems; m++) begin
        answer_from[k][m] = answer_q[m] && (32'(answer_tag_q[m]) == k);
        if (answer_from[k][m]) begin
          answer_id[k] = MemIdW'(m);
        end
      end
      answered[k] = |answer_from[k];
      may_move[k] = (level_q[k] == 2'd0) || (inflight_id_q[k][0] == target_id[k])
                 || ((level_q[k] == 2'd1) && answered[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      for (int k = 0; k < NumSrc; k++) begin
        logic [2:0] level;
        level = {1'b0, level_q[k]};
        if (answered[k]) begin
          inflight_id_q[k][0]    <= inflight_id_q[k][1];
          inflight_write_q[k][0] <= inflight_write_q[k][1];
          level                  = level - 1'b1;
        end
        if (taken[k]) begin
          inflight_id_q[k][level[0]]    <= target_id[k];
          inflight_write_q[k][level[0]] <= req[k].write;
          level                         = level + 1'b1;
        end
        level_q[k] <= level[1:0];
      end
    end
  end

  // WAIT COUNTERS
  // A master counts the cycles it has been eligible and not served.
  logic [NumSrc-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSrc; k++) begin
      if (!rst_ni || !(active_q && req_valid_i[k] && target_ready[k] && may_move[k])
          || req_ready[k]) begin
        wait_q[k] <= '0;
      end else if (wait_q[k] != '1) begin
        wait_q[k] <= wait_q[k] + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic [NumStages+1:0] target_valid;

  assign target_valid = {bank_up_valid, root_up_valid, result_up_valid};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      one_grant_a: assert ((req_ready & (req_ready - 1'b1)) == '0);
      one_target_a: assert ((target_valid & (target_valid - 1'b1)) == '0);
      root_valid_a: assert (root_up_valid == (any_taken && taken_req.mem == MEM_ROOT));
      result_valid_a: assert (result_up_valid == (any_taken && taken_req.mem == MEM_RESULT));
      fields_routed_a: assert (!any_taken
                               || (up_write == taken_req.write && up_row == taken_req.row
                                   && up_mask == taken_req.mask && up_wdata == taken_req.wdata
                                   && up_tag == taken_src));
    end
  end

  for (genvar k = 0; k < NumSrc; k++) begin : g_src
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ready_rule_a: assert (!req_ready[k] || (req_valid_i[k] && target_ready[k]));
        one_memory_a: assert (!req_ready[k] || may_move[k]);
        one_answer_a: assert ((answer_from[k] & (answer_from[k] - 1'b1)) == '0);
        answer_routed_a: assert (rsp_valid[k] == answered[k]);
        answer_in_order_a: assert (!answered[k]
                                   || (level_q[k] != 2'd0
                                       && answer_id[k] == inflight_id_q[k][0]
                                       && rsp[k].write == inflight_write_q[k][0]));
        answer_fields_a: assert (!answered[k]
                                 || (32'(rsp[k].src) == k
                                     && rsp[k].rdata == ((answer_id[k] == MemIdW'(RootId))
                                                         ? RowW'(root_rdata)
                                                         : (answer_id[k] == MemIdW'(ResultId))
                                                         ? RowW'(result_rdata)
                                                         : bank_rdata[answer_id[k]])));
        inflight_bound_a: assert (level_q[k] != 2'd3);
        inflight_count_a: assert (u_dut.pend_q[k] == level_q[k]);
        inflight_memory_a: assert (level_q[k] == 2'd0 || u_dut.pend_id_q[k] == inflight_id_q[k][0]);
        served_in_time_a: assert (wait_q[k] < WaitW'(NumSrc));
      end
    end
  end

  // INDUCTION HELPERS
  // Requests of a master sit only in the memory it last went to, and its
  // count and shadow list match what that memory holds and answers.
  for (genvar k = 0; k < NumSrc; k++) begin : g_helper
    logic [MemIdW-1:0] pend_id;
    logic              held_here;
    logic              answer_here;

    assign pend_id     = u_dut.pend_id_q[k];
    assign held_here   = held_q[pend_id] && (32'(held_tag_q[pend_id]) == k);
    assign answer_here = answer_q[pend_id] && (32'(answer_tag_q[pend_id]) == k);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        pend_id_range_a: assert (32'(pend_id) < NumMems);
        pend_count_a: assert (32'(u_dut.pend_q[k]) == 32'(held_here) + 32'(answer_here));
        shadow_newest_a: assert (!held_here
                                 || inflight_write_q[k][level_q[k] - 2'd1] == held_write_q[pend_id]);
        shadow_memory_a: assert (level_q[k] != 2'd2 || inflight_id_q[k][1] == pend_id);
        shadow_oldest_a: assert (!answer_here || inflight_write_q[k][0] == answer_write_q[pend_id]);
      end
    end

    for (genvar m = 0; m < NumMems; m++) begin : g_mem
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          held_owner_a: assert (!(held_q[m] && 32'(held_tag_q[m]) == k) || 32'(pend_id) == m);
          answer_owner_a: assert (!(answer_q[m] && 32'(answer_tag_q[m]) == k) || 32'(pend_id) == m);
        end
      end
    end
  end

  for (genvar m = 0; m < NumMems; m++) begin : g_tag
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        held_tag_a: assert (!held_q[m] || 32'(held_tag_q[m]) < NumSrc);
        answer_tag_a: assert (!answer_q[m] || 32'(answer_tag_q[m]) < NumSrc);
      end
    end
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_bank
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        bank_valid_a: assert (bank_up_valid[s]
                              == (any_taken && taken_req.mem == MEM_BANK
                                  && 32'(taken_req.stage) == s));
      end
    end
  end

endmodule
