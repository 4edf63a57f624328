// Formal wrapper of the update arbiter, with memories that keep the update port contract.
module pys_lpm_upd_arb_props
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumBanks = 2,  // two banks stand for twenty
  localparam int unsigned NumAlloc = NumBanks + 1,
  localparam int unsigned NumTargets = NumBanks + 2,
  localparam int unsigned TargetW = $clog2(NumTargets),
  localparam int unsigned WaitW = 2,
  localparam int unsigned DataW = 2
) (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic                                 eng_req_valid_i,
  input upd_req_t                             eng_req_raw_i,
  input logic                                 copy_req_valid_i,
  input upd_req_t                             copy_req_raw_i,
  input logic     [  NumAlloc-1:0]            alloc_req_valid_i,
  input logic     [  NumAlloc-1:0]            alloc_write_i,
  input logic     [  NumAlloc-1:0][      1:0] alloc_row_i,
  input logic     [  NumAlloc-1:0][      1:0] alloc_mask_i,
  input logic     [  NumAlloc-1:0][DataW-1:0] alloc_word_i,
  input logic     [NumTargets-1:0]            lookup_busy_i,  // lookups use the memory
  input logic     [NumTargets-1:0][DataW-1:0] rdata_raw_i
);

  // NARROW DATA
  // Data is free in its low DataW bits only. Every bit of the bus row goes
  // through the same multiplexer, and link words repeat as the allocator writes them.
  upd_req_t                                   eng_req;
  upd_req_t                                   copy_req;
  upd_req_t [  NumAlloc-1:0]                  alloc_req;
  logic     [NumTargets-1:0][       RowW-1:0] mem_rdata;

  always_comb begin
    eng_req        = eng_req_raw_i;
    eng_req.wdata  = RowW'(eng_req_raw_i.wdata[DataW-1:0]);
    copy_req       = copy_req_raw_i;
    copy_req.wdata = RowW'(copy_req_raw_i.wdata[DataW-1:0]);
    for (int m = 0; m < NumAlloc; m++) begin
      alloc_req[m]       = '0;
      alloc_req[m].mem   = (m == NumBanks) ? MEM_RESULT : MEM_BANK;
      alloc_req[m].stage = (m == NumBanks) ? '0 : StageW'(m);
      alloc_req[m].write = alloc_write_i[m];
      alloc_req[m].row   = UpdRowW'(alloc_row_i[m]);
      alloc_req[m].mask  = UnitsPerRow'(alloc_mask_i[m]);
      alloc_req[m].wdata = (m == NumBanks)
                         ? RowW'({(ResultLanes / 2) {(2 * NextHopW)'(alloc_word_i[m])}})
                         : {UnitsPerRow{UnitW'(alloc_word_i[m])}};
      alloc_req[m].src   = UpdSrcAlloc;
    end
    for (int t = 0; t < NumTargets; t++) begin
      mem_rdata[t] = RowW'(rdata_raw_i[t]);
    end
  end

  logic                                    eng_req_ready;
  logic                                    eng_rsp_valid;
  upd_rsp_t                                eng_rsp;
  logic                                    copy_req_ready;
  logic                                    copy_rsp_valid;
  upd_rsp_t                                copy_rsp;
  logic      [  NumAlloc-1:0]              alloc_req_ready;
  logic      [  NumAlloc-1:0]              alloc_rsp_valid;
  upd_rsp_t  [  NumAlloc-1:0]              alloc_rsp;
  upd_bus_t                                bus;
  upd_link_t [  NumAlloc-1:0]              link;
  logic      [NumTargets-1:0]              mem_up_valid;
  logic      [NumTargets-1:0]              mem_up_ready;
  logic      [  NumAlloc-1:0]              mem_up_link;
  logic      [NumTargets-1:0][UpdSrcW-1:0] mem_up_tag;
  logic      [NumTargets-1:0]              mem_rsp_valid;
  logic      [NumTargets-1:0][UpdSrcW-1:0] mem_rsp_tag;
  logic      [NumTargets-1:0]              mem_rsp_write;

  pys_lpm_upd_arb #(
    .NumBanks(NumBanks)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .eng_req_valid_i  (eng_req_valid_i),
    .eng_req_ready_o  (eng_req_ready),
    .eng_req_i        (eng_req),
    .eng_rsp_valid_o  (eng_rsp_valid),
    .eng_rsp_o        (eng_rsp),
    .copy_req_valid_i (copy_req_valid_i),
    .copy_req_ready_o (copy_req_ready),
    .copy_req_i       (copy_req),
    .copy_rsp_valid_o (copy_rsp_valid),
    .copy_rsp_o       (copy_rsp),
    .alloc_req_valid_i(alloc_req_valid_i),
    .alloc_req_ready_o(alloc_req_ready),
    .alloc_req_i      (alloc_req),
    .alloc_rsp_valid_o(alloc_rsp_valid),
    .alloc_rsp_o      (alloc_rsp),
    .bus_o            (bus),
    .link_o           (link),
    .mem_up_valid_o   (mem_up_valid),
    .mem_up_ready_i   (mem_up_ready),
    .mem_up_link_o    (mem_up_link),
    .mem_up_tag_o     (mem_up_tag),
    .mem_rsp_valid_i  (mem_rsp_valid),
    .mem_rsp_tag_i    (mem_rsp_tag),
    .mem_rsp_write_i  (mem_rsp_write),
    .mem_rdata_i      (mem_rdata)
  );

  // RESET
  logic started_q = 1'b0;
  logic active_q = 1'b0;  // nothing is taken in the first cycle after reset

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    active_q  <= started_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // MASTERS
  // The engine and the copier hold their requests until taken. The copier
  // never addresses the root table.
  logic     eng_hold_q;
  upd_req_t eng_req_q;
  logic     copy_hold_q;
  upd_req_t copy_req_q;

  always_ff @(posedge clk_i) begin
    eng_hold_q  <= rst_ni && eng_req_valid_i && !eng_req_ready;
    eng_req_q   <= eng_req;
    copy_hold_q <= rst_ni && copy_req_valid_i && !copy_req_ready;
    copy_req_q  <= copy_req;
  end

  always_comb begin
    if (eng_hold_q) begin
      assume (eng_req_valid_i && eng_req == eng_req_q);
    end
    if (copy_hold_q) begin
      assume (copy_req_valid_i && copy_req == copy_req_q);
    end
    assume (eng_req.mem inside {MEM_BANK, MEM_ROOT, MEM_RESULT});
    assume (copy_req.mem inside {MEM_BANK, MEM_ROOT, MEM_RESULT});
    assume (eng_req.mem != MEM_BANK || 32'(eng_req.stage) < NumBanks);
    assume (copy_req.mem != MEM_BANK || 32'(copy_req.stage) < NumBanks);
    assume (!copy_req_valid_i || copy_req.mem != MEM_ROOT);
  end

  // MEMORIES
  // Each memory holds one request in its update register and performs it in
  // a cycle in which the lookups leave it idle, then answers in the next cycle.
  logic [NumTargets-1:0]              held_q;
  logic [NumTargets-1:0][UpdSrcW-1:0] held_tag_q;
  logic [NumTargets-1:0]              held_write_q;
  logic [NumTargets-1:0]              perform;
  logic [NumTargets-1:0]              answer_q;
  logic [NumTargets-1:0][UpdSrcW-1:0] answer_tag_q;
  logic [NumTargets-1:0]              answer_write_q;
  logic [NumTargets-1:0]              take_link;
  logic [NumTargets-1:0]              take_write;
  logic [NumTargets-1:0]              alloc_taken;

  assign take_link   = NumTargets'(mem_up_link);
  assign alloc_taken = NumTargets'(alloc_req_ready);

  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      perform[t]      = held_q[t] && !lookup_busy_i[t];
      mem_up_ready[t] = !held_q[t] || perform[t];
      take_write[t]   = take_link[t] ? link[t].write : bus.write;
    end
  end

  assign mem_rsp_valid = answer_q;
  assign mem_rsp_tag   = answer_tag_q;
  assign mem_rsp_write = answer_write_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTargets; t++) begin
      if (!rst_ni) begin
        held_q[t]   <= 1'b0;
        answer_q[t] <= 1'b0;
      end else begin
        answer_q[t]       <= perform[t];
        answer_tag_q[t]   <= held_tag_q[t];
        answer_write_q[t] <= held_write_q[t];
        if (mem_up_valid[t]) begin
          held_q[t]       <= 1'b1;
          held_tag_q[t]   <= mem_up_tag[t];
          held_write_q[t] <= take_write[t];
        end else if (perform[t]) begin
          held_q[t] <= 1'b0;
        end
      end
    end
  end

  // REFERENCE COUNTS OF OUTSTANDING REQUESTS
  function automatic logic [TargetW-1:0] target_of(input upd_req_t req);
    unique case (req.mem)
      MEM_RESULT: return TargetW'(NumBanks);
      MEM_ROOT: return TargetW'(NumBanks + 1);
      default: return TargetW'(req.stage);
    endcase
  endfunction

  logic [NumTargets-1:0][1:0] eng_in_q;  // engine requests taken and not yet answered, per memory
  logic [NumTargets-1:0][1:0] copy_in_q;
  logic [NumTargets-1:0]      eng_answers;
  logic [NumTargets-1:0]      copy_answers;

  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      eng_answers[t]  = mem_rsp_valid[t] && mem_rsp_tag[t] == UpdSrcEngine;
      copy_answers[t] = mem_rsp_valid[t] && mem_rsp_tag[t] == UpdSrcCopy;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTargets; t++) begin
      if (!rst_ni) begin
        eng_in_q[t]  <= '0;
        copy_in_q[t] <= '0;
      end else begin
        eng_in_q[t] <= eng_in_q[t]
                     + 2'(eng_req_valid_i && eng_req_ready && target_of(eng_req) == TargetW'(t))
                     - 2'(eng_answers[t]);
        copy_in_q[t] <= copy_in_q[t]
                      + 2'(copy_req_valid_i && copy_req_ready && target_of(copy_req) == TargetW'(t))
                      - 2'(copy_answers[t]);
      end
    end
  end

  // A master may go when nothing of its own is outstanding in another memory,
  // counting an answer that arrives in this cycle as no longer outstanding.
  logic eng_may_go;
  logic copy_may_go;

  always_comb begin
    eng_may_go  = 1'b1;
    copy_may_go = 1'b1;
    for (int t = 0; t < NumTargets; t++) begin
      if (TargetW'(t) != target_of(eng_req)
          && eng_in_q[t] != '0 && !(eng_in_q[t] == 2'd1 && eng_answers[t])) begin
        eng_may_go = 1'b0;
      end
      if (TargetW'(t) != target_of(copy_req)
          && copy_in_q[t] != '0 && !(copy_in_q[t] == 2'd1 && copy_answers[t])) begin
        copy_may_go = 1'b0;
      end
    end
  end

  // REFERENCE ROW OWNER
  // The row passes to the other master once the owner is taken or idle.
  row_owner_e owner_q;
  logic       owner_valid;
  logic       other_valid;
  logic       owner_taken;
  logic       owner_may_go;
  upd_req_t   owner_req;

  always_comb begin
    if (owner_q == ROW_COPIER) begin
      owner_valid  = copy_req_valid_i;
      other_valid  = eng_req_valid_i;
      owner_taken  = copy_req_ready;
      owner_may_go = copy_may_go;
      owner_req    = copy_req;
    end else begin
      owner_valid  = eng_req_valid_i;
      other_valid  = copy_req_valid_i;
      owner_taken  = eng_req_ready;
      owner_may_go = eng_may_go;
      owner_req    = eng_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= ROW_ENGINE;
    end else if (other_valid && (owner_taken || !owner_valid)) begin
      owner_q <= row_owner_e'(~owner_q);
    end
  end

  // WAIT COUNTERS
  // An allocator port counts the ready cycles of its memory in which it
  // waited, the owner those in which it could also go, and the engine and the
  // copier the takes of the other one while they wait.
  logic [NumAlloc-1:0][WaitW-1:0] wait_q;
  logic [   WaitW-1:0]            owner_wait_q;
  logic [   WaitW-1:0]            eng_turns_q;
  logic [   WaitW-1:0]            copy_turns_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumAlloc; m++) begin
      if (!rst_ni || !active_q || !alloc_req_valid_i[m] || alloc_req_ready[m]) begin
        wait_q[m] <= '0;
      end else if (mem_up_ready[m] && wait_q[m] != '1) begin
        wait_q[m] <= wait_q[m] + 1'b1;
      end
    end
    if (!rst_ni || !active_q || !owner_valid || owner_taken) begin
      owner_wait_q <= '0;
    end else if (owner_may_go && mem_up_ready[target_of(owner_req)] && owner_wait_q != '1) begin
      owner_wait_q <= owner_wait_q + 1'b1;
    end
    if (!rst_ni || !eng_req_valid_i || eng_req_ready) begin
      eng_turns_q <= '0;
    end else if (copy_req_ready && eng_turns_q != '1) begin
      eng_turns_q <= eng_turns_q + 1'b1;
    end
    if (!rst_ni || !copy_req_valid_i || copy_req_ready) begin
      copy_turns_q <= '0;
    end else if (eng_req_ready && copy_turns_q != '1) begin
      copy_turns_q <= copy_turns_q + 1'b1;
    end
  end

  // PROPERTIES
  logic [NumTargets-1:0] eng_busy;
  logic [NumTargets-1:0] copy_busy;

  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      eng_busy[t]  = (eng_in_q[t] != '0);
      copy_busy[t] = (copy_in_q[t] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      eng_one_memory_a: assert ((eng_busy & (eng_busy - 1'b1)) == '0);
      copy_one_memory_a: assert ((copy_busy & (copy_busy - 1'b1)) == '0);
      eng_answer_a: assert (eng_rsp_valid == (eng_answers != '0));
      copy_answer_a: assert (copy_rsp_valid == (copy_answers != '0));
      eng_ready_rule_a: assert (!eng_req_ready || (eng_req_valid_i && active_q));
      copy_ready_rule_a: assert (!copy_req_ready || (copy_req_valid_i && active_q));
      one_bus_take_a: assert (!(eng_req_ready && copy_req_ready));
      owner_only_a: assert ((!eng_req_ready || owner_q == ROW_ENGINE)
                            && (!copy_req_ready || owner_q == ROW_COPIER));
      eng_routed_a: assert (!eng_req_ready
                            || (mem_up_valid[target_of(eng_req)]
                                && !take_link[target_of(eng_req)]
                                && mem_up_tag[target_of(eng_req)] == UpdSrcEngine
                                && bus.write == eng_req.write
                                && bus.row == eng_req.row
                                && bus.mask == eng_req.mask
                                && bus.wdata == eng_req.wdata));
      copy_routed_a: assert (!copy_req_ready
                             || (mem_up_valid[target_of(copy_req)]
                                 && !take_link[target_of(copy_req)]
                                 && mem_up_tag[target_of(copy_req)] == UpdSrcCopy
                                 && bus.write == copy_req.write
                                 && bus.row == copy_req.row
                                 && bus.mask == copy_req.mask
                                 && bus.wdata == copy_req.wdata));
      owner_served_a: assert (owner_wait_q < WaitW'(2));
      row_turn_a: assert (eng_turns_q < WaitW'(2) && copy_turns_q < WaitW'(2));
    end
  end

  for (genvar t = 0; t < NumTargets; t++) begin : g_target
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        offer_taken_a: assert (!mem_up_valid[t] || mem_up_ready[t]);
        offer_target_a: assert (!mem_up_valid[t]
                                || (take_link[t] && mem_up_tag[t] == UpdSrcAlloc
                                    && alloc_taken[t])
                                || (!take_link[t] && mem_up_tag[t] == UpdSrcEngine
                                    && eng_req_ready && target_of(eng_req) == TargetW'(t))
                                || (!take_link[t] && mem_up_tag[t] == UpdSrcCopy
                                    && copy_req_ready && target_of(copy_req) == TargetW'(t)));
        eng_answer_data_a: assert (!eng_answers[t]
                                   || (eng_rsp.write == mem_rsp_write[t]
                                       && eng_rsp.rdata == mem_rdata[t]));
        copy_answer_data_a: assert (!copy_answers[t]
                                    || (copy_rsp.write == mem_rsp_write[t]
                                        && copy_rsp.rdata == mem_rdata[t]));
        eng_count_a: assert (eng_in_q[t] != 2'd3);
        copy_count_a: assert (copy_in_q[t] != 2'd3);
      end
    end
  end

  for (genvar m = 0; m < NumAlloc; m++) begin : g_alloc
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        alloc_ready_rule_a: assert (!alloc_req_ready[m] || (alloc_req_valid_i[m] && active_q));
        link_routed_a: assert (!alloc_req_ready[m]
                               || (mem_up_valid[m] && take_link[m]
                                   && mem_up_tag[m] == UpdSrcAlloc
                                   && link[m].write == alloc_req[m].write
                                   && link[m].row == alloc_req[m].row
                                   && link[m].mask == alloc_req[m].mask
                                   && link[m].word == alloc_req[m].wdata[LinkWordW-1:0]));
        alloc_answer_a: assert (alloc_rsp_valid[m]
                                == (mem_rsp_valid[m] && mem_rsp_tag[m] == UpdSrcAlloc));
        alloc_answer_data_a: assert (!alloc_rsp_valid[m] || alloc_rsp[m].rdata == mem_rdata[m]);
        alloc_served_a: assert (wait_q[m] < WaitW'(3));
      end
    end
  end

endmodule
