// Bank choice and block order for one allocation request.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_place
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = NumStages + 1,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned SpareW = 18,
  parameter int unsigned BankReserveOrder = 10,
  parameter int unsigned ResultReserveOrder = 7
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       start_i,
  input alloc_req_t req_i,

  // FREE SPACE
  input logic [NumMems-1:0][NumOrders-1:0] order_list_i,
  input logic [NumMems-1:0][NumOrders-1:0] order_ready_i,
  input logic [NumMems-1:0][CountW-1:0] free_count_i,
  input  logic [NumMems-1:0][CountW-1:0]    big_count_i,   // free units in blocks of the reserve order or more
  input logic [NumStages-1:0][SpareW-1:0] spare_i,  // signed

  // CHOICE
  output logic                  done_o,
  output logic                  ok_o,
  output logic                  admitted_o,
  output logic                  legal_o,     // size, memory and range can be served
  output logic [   MemIdxW-1:0] mem_o,
  output logic [    OrderW-1:0] order_o,
  output logic [AllocSizeW-1:0] need_o       // units or pairs
);

  localparam int unsigned NeedW = AllocSizeW + 1;
  localparam int unsigned BankCountW = BankMaxOrder + 1;
  localparam logic [MemIdxW-1:0] ResultMem = MemIdxW'(NumStages);
  localparam int unsigned MaxNeed = 1 << BankMaxOrder;
  localparam int unsigned DemandW = NeedW + 1;
  localparam int unsigned ValueW = BankCountW + 1;
  localparam logic [SpareW-1:0] SpareOffset = SpareW'(65536);

  // Tournament widths, two rounds per cycle
  localparam int unsigned Round1 = (NumStages + 1) / 2;
  localparam int unsigned Round2 = (Round1 + 1) / 2;
  localparam int unsigned Round3 = (Round2 + 1) / 2;
  localparam int unsigned Round4 = (Round3 + 1) / 2;

  if (Round4 != 2) begin : gen_round_check
    $error("pys_lpm_alloc_place expects four rounds to leave two banks");
  end

  typedef enum logic [1:0] {
    RankNone   = 2'd0,  // does not fit
    RankFits   = 2'd1,  // fits and does not admit
    RankAdmits = 2'd2,  // admits, before stage_pref or for PLACE_ROOM
    RankPref   = 2'd3   // admits at or after stage_pref
  } rank_e;

  typedef struct packed {
    rank_e              rank;
    logic [ValueW-1:0]  value;
    logic [MemIdxW-1:0] bank;
  } contender_t;

  // The lower bank wins unless the higher one has a strictly larger key
  function automatic contender_t better(input contender_t low, input contender_t high);
    if ({high.rank, high.value} > {low.rank, low.value}) begin
      return high;
    end
    return low;
  endfunction

  // STEP 1: SIZE AND ORDER
  logic                     valid1_q;
  alloc_req_t               req1_q;
  logic       [  NeedW-1:0] need;
  logic                     need_legal;
  logic       [ OrderW-1:0] order;
  logic       [ OrderW-1:0] reserve_order;
  logic       [ CountW-1:0] reserve_step;
  logic       [ CountW-1:0] keep_big;
  logic       [DemandW-1:0] demand;

  // Splitting a block of the reserve order or more costs the size rounded up to
  // that order, and one block of that order must stay free afterwards
  always_comb begin
    reserve_order = (req1_q.mem == MEM_RESULT) ? OrderW'(ResultReserveOrder) : OrderW'(BankReserveOrder);
    reserve_step = CountW'(1) << reserve_order;
    keep_big = reserve_step + ((CountW'(need) + reserve_step - 1'b1) & ~(reserve_step - 1'b1));
  end

  always_comb begin
    if (req1_q.mem == MEM_RESULT) begin
      need = (NeedW'(req1_q.size) + 1'b1) >> 1;
    end else begin
      need = NeedW'(req1_q.size);
    end
    need_legal = (need != '0) && (32'(need) <= MaxNeed) && (req1_q.mem != MEM_ROOT);
    demand     = DemandW'(need) + DemandW'(req1_q.resv);

    order      = OrderW'(NumOrders - 1);
    for (int k = NumOrders - 1; k >= 0; k--) begin
      if ((NeedW'(1) << k) >= need) begin
        order = OrderW'(k);
      end
    end
  end

  // STEP 2: CANDIDATES
  logic                        valid2_q;
  logic                        legal2_q;
  logic                        is_result2_q;
  place_e                      policy2_q;
  logic                        covered2_q;
  logic       [    StageW-1:0] stage_pref2_q;
  logic       [ NumStages-1:0] stage_mask2_q;
  logic       [   DemandW-1:0] demand2_q;
  logic       [    StageW-1:0] stage_lo2_q;
  logic       [    StageW-1:0] stage_hi2_q;
  logic       [    OrderW-1:0] order2_q;
  logic       [AllocSizeW-1:0] need2_q;
  logic                        reserve_ok2_q;
  logic       [    OrderW-1:0] reserve_order2_q;
  logic       [    CountW-1:0] keep_big2_q;
  logic       [ NumOrders-1:0] order_mask;
  logic       [ NumOrders-1:0] small_mask;  // orders from the request up to below the reserve order
  logic       [   NumMems-1:0] fits;
  logic       [   NumMems-1:0] spares;  // granting keeps the reserve
  logic       [ NumStages-1:0] admits;
  contender_t [ NumStages-1:0] entrant;
  logic                        result_ok;

  always_comb begin
    order_mask = {NumOrders{1'b1}} << order2_q;
    small_mask = order_mask & ~({NumOrders{1'b1}} << reserve_order2_q);
    for (int unsigned m = 0; m < NumMems; m++) begin
      fits[m] = (((order_list_i[m] | order_ready_i[m]) & order_mask) != '0);
      spares[m] = reserve_ok2_q
               || ((order_ready_i[m] & order_mask) != '0)
               || ((order_list_i[m] & small_mask) != '0)
               || (big_count_i[m] >= keep_big2_q);
    end
    for (int unsigned b = 0; b < NumStages; b++) begin
      admits[b] = covered2_q ||
          ($signed({spare_i[b][SpareW-1], spare_i[b]}) >= $signed({1'b0, demand2_q}));
      entrant[b].bank = MemIdxW'(b);
      if (!legal2_q
          || is_result2_q
          || (StageW'(b) < stage_lo2_q)
          || (StageW'(b) > stage_hi2_q)
          || stage_mask2_q[b]
          || !fits[b]
          || !spares[b]) begin
        entrant[b].rank  = RankNone;
        entrant[b].value = '0;
      end else if (admits[b] && policy2_q != PLACE_ROOM) begin
        entrant[b].rank = (StageW'(b) >= stage_pref2_q) ? RankPref : RankAdmits;
        entrant[b].value = (policy2_q == PLACE_EMPTY) ? ValueW'(free_count_i[b][BankCountW-1:0]) : '0;
      end else begin
        entrant[b].rank  = admits[b] ? RankAdmits : RankFits;
        entrant[b].value = ValueW'(spare_i[b] + SpareOffset);
      end
    end
    result_ok = legal2_q && is_result2_q && fits[ResultMem] && spares[ResultMem];
  end

  // STEP 3: TWO ROUNDS
  logic                        valid3_q;
  logic                        legal3_q;
  logic                        is_result3_q;
  logic                        result_ok3_q;
  logic       [    OrderW-1:0] order3_q;
  logic       [AllocSizeW-1:0] need3_q;
  contender_t [ NumStages-1:0] entrant3_q;
  contender_t [    Round1-1:0] round1;
  contender_t [    Round2-1:0] round2;

  always_comb begin
    for (int unsigned i = 0; i < Round1; i++) begin
      round1[i] = (2 * i + 1 < NumStages) ? better(entrant3_q[2*i], entrant3_q[2*i+1]) :
          entrant3_q[2*i];
    end
    for (int unsigned i = 0; i < Round2; i++) begin
      round2[i] = (2 * i + 1 < Round1) ? better(round1[2*i], round1[2*i+1]) : round1[2*i];
    end
  end

  // STEP 4: TWO MORE ROUNDS
  logic                        valid4_q;
  logic                        legal4_q;
  logic                        is_result4_q;
  logic                        result_ok4_q;
  logic       [    OrderW-1:0] order4_q;
  logic       [AllocSizeW-1:0] need4_q;
  contender_t [    Round2-1:0] round2_q;
  contender_t [    Round3-1:0] round3;
  contender_t [    Round4-1:0] round4;

  always_comb begin
    for (int unsigned i = 0; i < Round3; i++) begin
      round3[i] = (2 * i + 1 < Round2) ? better(round2_q[2*i], round2_q[2*i+1]) : round2_q[2*i];
    end
    for (int unsigned i = 0; i < Round4; i++) begin
      round4[i] = (2 * i + 1 < Round3) ? better(round3[2*i], round3[2*i+1]) : round3[2*i];
    end
  end

  // STEP 5: FINAL ROUND AND CHOICE
  logic                        valid5_q;
  logic                        legal5_q;
  logic                        is_result5_q;
  logic                        result_ok5_q;
  logic       [    OrderW-1:0] order5_q;
  logic       [AllocSizeW-1:0] need5_q;
  contender_t [    Round4-1:0] round4_q;
  contender_t                  best;

  assign best    = better(round4_q[0], round4_q[1]);
  assign done_o  = valid5_q;
  assign legal_o = legal5_q;
  assign order_o = order5_q;
  assign need_o  = need5_q;

  // The result memory has no admission test
  always_comb begin
    if (is_result5_q) begin
      ok_o       = result_ok5_q;
      admitted_o = result_ok5_q;
      mem_o      = ResultMem;
    end else begin
      ok_o       = (best.rank != RankNone);
      admitted_o = best.rank[1];
      mem_o      = best.bank;
    end
  end

  logic unused_bits;
  assign unused_bits = ^best.value;

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
    end else begin
      valid1_q <= start_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
    end
  end

  // PIPELINE
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      req1_q <= req_i;
    end
    if (valid1_q) begin
      legal2_q         <= need_legal;
      is_result2_q     <= (req1_q.mem == MEM_RESULT);
      policy2_q        <= req1_q.policy;
      covered2_q       <= req1_q.covered;
      stage_pref2_q    <= req1_q.stage_pref;
      stage_mask2_q    <= req1_q.stage_mask;
      demand2_q        <= demand;
      stage_lo2_q      <= req1_q.stage_lo;
      stage_hi2_q      <= req1_q.stage_hi;
      order2_q         <= order;
      need2_q          <= AllocSizeW'(need);
      reserve_ok2_q    <= req1_q.reserve_ok;
      reserve_order2_q <= reserve_order;
      keep_big2_q      <= keep_big;
    end
    if (valid2_q) begin
      legal3_q     <= legal2_q && (is_result2_q || stage_lo2_q <= stage_hi2_q);
      is_result3_q <= is_result2_q;
      result_ok3_q <= result_ok;
      order3_q     <= order2_q;
      need3_q      <= need2_q;
      entrant3_q   <= entrant;
    end
    if (valid3_q) begin
      legal4_q     <= legal3_q;
      is_result4_q <= is_result3_q;
      result_ok4_q <= result_ok3_q;
      order4_q     <= order3_q;
      need4_q      <= need3_q;
      round2_q     <= round2;
    end
    if (valid4_q) begin
      legal5_q     <= legal4_q;
      is_result5_q <= is_result4_q;
      result_ok5_q <= result_ok4_q;
      order5_q     <= order4_q;
      need5_q      <= need4_q;
      round4_q     <= round4;
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(start_spacing_a, start_i |-> !(valid1_q || valid2_q || valid3_q || valid4_q), clk_i,
              rst_ni)
  `PYS_ASSERT(choice_known_a, done_o |-> !$isunknown({ok_o, mem_o}), clk_i, rst_ni)
  `PYS_ASSERT(order_holds_need_a, done_o && ok_o |-> (32'(need_o) <= (32'd1 << order_o)), clk_i,
              rst_ni)
  `PYS_ASSERT(choice_in_range_a, done_o && ok_o && !is_result5_q |-> mem_o < ResultMem, clk_i,
              rst_ni)
  `PYS_ASSERT(admitted_granted_a, done_o && admitted_o |-> ok_o, clk_i, rst_ni)
  // The request register holds until the next start, which comes no earlier than done_o
  `PYS_ASSERT(choice_not_masked_a, done_o && ok_o && !is_result5_q |-> !req1_q.stage_mask[mem_o],
              clk_i, rst_ni)
  `PYS_ASSERT(
      choice_in_stages_a,
      done_o && ok_o && !is_result5_q |-> StageW'(mem_o) >= req1_q.stage_lo && StageW'(mem_o) <= req1_q.stage_hi,
      clk_i, rst_ni)
  `PYS_ASSERT(policy_known_a,
              valid2_q && legal2_q && !is_result2_q |-> policy2_q != place_e'(2'd3), clk_i, rst_ni)
  `PYS_COVER(fits_not_admitted_c, done_o && ok_o && !admitted_o, clk_i, rst_ni)
  `PYS_COVER(masked_bank_c,
             valid2_q && legal2_q && !is_result2_q && (stage_mask2_q & fits[NumStages-1:0]) != '0,
             clk_i, rst_ni)

endmodule
