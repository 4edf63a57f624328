// Allocator front end: bank choice, dispatch to the memory sequencers, drain and routing of frees.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_front
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = AllocMems,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned BlockAddrW = ResultPairW,
  localparam int unsigned CursorW = BlockAddrW + 2,
  localparam int unsigned QueueCountW = 7,
  localparam int unsigned SpareW = 18
) (
  input logic clk_i,
  input logic rst_ni,

  // ALLOCATION
  input  logic       alloc_valid_i,
  output logic       alloc_ready_o,
  input  alloc_req_t alloc_req_i,
  output logic       alloc_rsp_valid_o,
  output alloc_rsp_t alloc_rsp_o,

  // RESERVATIONS
  input  logic [NumStages-1:0][SpareW-1:0] spare_i,
  output logic                             grant_o,        // a bank answer with ok set
  output logic [   StageW-1:0]             grant_stage_o,
  output logic [    ResvW-1:0]             grant_resv_o,

  // RECLAMATION QUEUE
  input  logic      queued_i,    // a free is taken into the queue in this cycle
  input  logic      rc_valid_i,
  output logic      rc_ready_o,
  input  free_req_t rc_req_i,

  // SEQUENCERS
  output logic [   NumMems-1:0]                 seq_alloc_valid_o,
  input  logic [   NumMems-1:0]                 seq_alloc_ready_i,
  output logic [    OrderW-1:0]                 seq_order_o,
  output logic [AllocSizeW-1:0]                 seq_need_o,
  output logic                                  seq_reserve_ok_o,
  input  logic [   NumMems-1:0]                 seq_answer_valid_i,
  input  logic [   NumMems-1:0]                 seq_answer_ok_i,
  input  logic [   NumMems-1:0]                 seq_answer_cut_i,
  input  logic [   NumMems-1:0][BlockAddrW-1:0] seq_answer_addr_i,
  output logic [   NumMems-1:0]                 seq_free_valid_o,
  input  logic [   NumMems-1:0]                 seq_free_ready_i,
  output logic [   CursorW-1:0]                 seq_free_end_o,
  output logic [   CursorW-1:0]                 seq_free_left_o,
  output logic                                  hold_refill_o,
  output logic [   NumMems-1:0]                 drain_o,
  input  logic [   NumMems-1:0][ NumOrders-1:0] list_valid_i,
  input  logic [   NumMems-1:0][ NumOrders-1:0] ready_orders_i,
  input  logic [   NumMems-1:0][    CountW-1:0] free_count_i,
  input  logic [   NumMems-1:0][    CountW-1:0] big_count_i,
  input  logic [   NumMems-1:0]                 drained_i,

  input  logic sweep_done_i,
  output logic busy_o
);

  localparam logic [MemIdxW-1:0] ResultMem = MemIdxW'(NumStages);
  localparam int unsigned BankReserveOrder = 10;
  localparam int unsigned ResultReserveOrder = 7;

  typedef enum logic [2:0] {
    FrIdle,
    FrPlace,
    FrDispatch,
    FrWait,
    FrDrain
  } front_state_e;

  front_state_e state_q, state_d;
  alloc_req_t req_q;
  logic retry_q, retry_d;
  logic [MemIdxW-1:0] mem_q, mem_d;
  logic [OrderW-1:0] order_q, order_d;
  logic [AllocSizeW-1:0] need_q, need_d;
  logic [NumMems-1:0] candidates;
  logic               take;
  logic               place_start;
  logic               place_done;
  logic               place_ok;
  logic               place_admitted;
  logic admitted_q, admitted_d;
  logic                         place_legal;
  logic       [    MemIdxW-1:0] place_mem;
  logic       [     OrderW-1:0] place_order;
  logic       [ AllocSizeW-1:0] place_need;
  logic                         answer;
  logic                         answer_ok;
  logic                         rsp_valid_q;
  alloc_rsp_t                   rsp_q;

  // FREES TAKEN NO LATER THAN THE REQUEST
  logic       [QueueCountW-1:0] queue_count_q;  // frees in the reclamation queue
  logic       [QueueCountW-1:0] older_q;  // those of them taken no later than the request
  logic                         rc_pop;
  logic       [QueueCountW-1:0] queue_count_next;

  assign take             = alloc_valid_i && alloc_ready_o;
  assign rc_pop           = rc_valid_i && rc_ready_o;
  assign queue_count_next = queue_count_q + QueueCountW'(queued_i) - QueueCountW'(rc_pop);

  // BANK CHOICE
  pys_lpm_alloc_place #(
    .BankReserveOrder  (BankReserveOrder),
    .ResultReserveOrder(ResultReserveOrder)
  ) u_place (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (place_start),
    .req_i        (take ? alloc_req_i : req_q),
    .order_list_i (list_valid_i),
    .order_ready_i(ready_orders_i),
    .free_count_i (free_count_i),
    .big_count_i  (big_count_i),
    .spare_i      (spare_i),
    .done_o       (place_done),
    .ok_o         (place_ok),
    .admitted_o   (place_admitted),
    .legal_o      (place_legal),
    .mem_o        (place_mem),
    .order_o      (place_order),
    .need_o       (place_need)
  );

  always_comb begin
    candidates = '0;
    if (req_q.mem == MEM_RESULT) begin
      candidates[ResultMem] = 1'b1;
    end else if (req_q.mem == MEM_BANK) begin
      for (int unsigned b = 0; b < NumStages; b++) begin
        candidates[b] = (StageW'(b) >= req_q.stage_lo)
                     && (StageW'(b) <= req_q.stage_hi)
                     && !req_q.stage_mask[b];
      end
    end
  end

  // REQUEST SEQUENCE
  always_comb begin
    state_d           = state_q;
    retry_d           = retry_q;
    mem_d             = mem_q;
    order_d           = order_q;
    need_d            = need_q;
    admitted_d        = admitted_q;
    place_start       = 1'b0;
    answer            = 1'b0;
    answer_ok         = 1'b0;
    alloc_ready_o     = 1'b0;
    seq_alloc_valid_o = '0;
    drain_o           = '0;

    unique case (state_q)
      FrIdle: begin
        alloc_ready_o = sweep_done_i;
        if (take) begin
          retry_d     = 1'b0;
          place_start = 1'b1;
          state_d     = FrPlace;
        end
      end

      FrPlace: begin
        if (place_done) begin
          if (place_ok) begin
            // Offered at once, held in FrDispatch while the sequencer is busy
            seq_alloc_valid_o[place_mem] = 1'b1;
            mem_d                        = place_mem;
            order_d                      = place_order;
            need_d                       = place_need;
            admitted_d                   = place_admitted;
            state_d                      = seq_alloc_ready_i[place_mem] ? FrWait : FrDispatch;
          end else if (place_legal && !retry_q) begin
            state_d = FrDrain;
          end else begin
            answer  = 1'b1;
            state_d = FrIdle;
          end
        end
      end

      FrDispatch: begin
        seq_alloc_valid_o[mem_q] = 1'b1;
        if (seq_alloc_ready_i[mem_q]) begin
          state_d = FrWait;
        end
      end

      // A miss means the choice saw a block that has since left the lists
      FrWait: begin
        if (seq_answer_valid_i[mem_q]) begin
          if (seq_answer_ok_i[mem_q] || retry_q) begin
            answer    = 1'b1;
            answer_ok = seq_answer_ok_i[mem_q];
            state_d   = FrIdle;
          end else begin
            state_d = FrDrain;
          end
        end
      end

      FrDrain: begin
        drain_o = candidates;
        if (older_q == '0 && ((drained_i | ~candidates) == '1)) begin
          retry_d     = 1'b1;
          place_start = 1'b1;
          state_d     = FrPlace;
        end
      end

      default: begin
        state_d = FrIdle;
      end
    endcase
  end

  assign seq_order_o      = (state_q == FrPlace) ? place_order : order_q;
  assign seq_need_o       = (state_q == FrPlace) ? place_need : need_q;
  assign seq_reserve_ok_o = req_q.reserve_ok;
  assign hold_refill_o    = (state_q != FrIdle);
  assign busy_o           = (state_q != FrIdle) || rsp_valid_q;

  // FREE ROUTING
  // After a drain nothing reaches the lists of a candidate until the answer,
  // so the second choice cannot miss.
  logic [MemIdxW-1:0] free_mem;
  logic [CursorW-1:0] free_cursor;
  logic [CursorW-1:0] free_left;
  logic               free_legal;
  logic               free_pass;

  always_comb begin
    if (rc_req_i.mem == MEM_RESULT) begin
      free_mem    = ResultMem;
      free_cursor = CursorW'(rc_req_i.addr >> 1);
      free_left   = (CursorW'(rc_req_i.size) + CursorW'(1)) >> 1;
    end else begin
      free_mem    = MemIdxW'(rc_req_i.stage);
      free_cursor = CursorW'(rc_req_i.addr);
      free_left   = CursorW'(rc_req_i.size);
    end
    free_legal = (rc_req_i.size != '0)
              && (rc_req_i.mem != MEM_ROOT)
              && (rc_req_i.mem != MEM_BANK || 32'(rc_req_i.stage) < NumStages);
    free_pass = (state_q == FrDrain) ? (older_q != '0) : !retry_q || (state_q == FrIdle);
  end

  // The queue has already acted on deferred, and the reservation was counted when it was taken
  logic unused_deferred;
  assign unused_deferred = ^{rc_req_i.deferred, rc_req_i.resv};

  assign seq_free_end_o  = free_cursor + free_left;
  assign seq_free_left_o = free_left;

  always_comb begin
    seq_free_valid_o = '0;
    seq_free_valid_o[free_mem] = rc_valid_i && free_legal && free_pass;
    rc_ready_o = rc_valid_i && (!free_legal || (free_pass && seq_free_ready_i[free_mem]));
  end

  // ANSWER
  assign alloc_rsp_o       = rsp_q;
  assign alloc_rsp_valid_o = rsp_valid_q;

  // The request register holds the answered request until the cycle after the answer
  assign grant_o           = rsp_valid_q && rsp_q.ok && (req_q.mem == MEM_BANK);
  assign grant_stage_o     = rsp_q.stage;
  assign grant_resv_o      = req_q.resv;

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FrIdle;
      retry_q       <= 1'b0;
      rsp_valid_q   <= 1'b0;
      queue_count_q <= '0;
      older_q       <= '0;
    end else begin
      state_q       <= state_d;
      retry_q       <= retry_d;
      rsp_valid_q   <= answer;
      queue_count_q <= queue_count_next;
      if (take) begin
        older_q <= queue_count_next;
      end else if (rc_pop && older_q != '0) begin
        older_q <= older_q - 1'b1;
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (take) begin
      req_q <= alloc_req_i;
    end
    mem_q      <= mem_d;
    order_q    <= order_d;
    need_q     <= need_d;
    admitted_q <= admitted_d;
    if (answer) begin
      rsp_q <= '0;
      if (answer_ok && mem_q == ResultMem) begin
        rsp_q.ok           <= 1'b1;
        rsp_q.admitted     <= admitted_q;
        rsp_q.from_reserve <= seq_answer_cut_i[mem_q];
        rsp_q.addr         <= AllocAddrW'({seq_answer_addr_i[mem_q], 1'b0});
      end else if (answer_ok) begin
        rsp_q.ok           <= 1'b1;
        rsp_q.admitted     <= admitted_q;
        rsp_q.from_reserve <= seq_answer_cut_i[mem_q];
        rsp_q.stage        <= StageW'(mem_q);
        rsp_q.addr         <= AllocAddrW'(seq_answer_addr_i[mem_q]);
      end
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(
      dispatch_held_a,
      seq_alloc_valid_o != '0 && (seq_alloc_valid_o & seq_alloc_ready_i) == '0 |=> state_q == FrDispatch && seq_alloc_valid_o == (NumMems'(1) << mem_q),
      clk_i, rst_ni)
  `PYS_ASSERT(
      answer_expected_a,
      seq_answer_valid_i != '0 |-> state_q == FrWait && seq_answer_valid_i == (NumMems'(1) << mem_q),
      clk_i, rst_ni)
  `PYS_ASSERT(retry_never_misses_a,
              state_q == FrWait && retry_q && seq_answer_valid_i[mem_q] |-> seq_answer_ok_i[mem_q],
              clk_i, rst_ni)
  `PYS_ASSERT(admitted_with_ok_a, alloc_rsp_valid_o && alloc_rsp_o.admitted |-> alloc_rsp_o.ok,
              clk_i, rst_ni)
  `PYS_ASSERT(
      answer_not_masked_a,
      grant_o |-> !req_q.stage_mask[grant_stage_o] && grant_stage_o >= req_q.stage_lo && grant_stage_o <= req_q.stage_hi,
      clk_i, rst_ni)
  `PYS_ASSERT(queue_count_range_a, 32'(queue_count_q) <= 33, clk_i, rst_ni)
  `PYS_ASSERT(older_within_queue_a, older_q <= queue_count_q, clk_i, rst_ni)
  `PYS_COVER(drain_c, state_q == FrDrain, clk_i, rst_ni)
  `PYS_COVER(miss_retry_c,
             state_q == FrWait && !retry_q && seq_answer_valid_i[mem_q] && !seq_answer_ok_i[mem_q],
             clk_i, rst_ni)
  `PYS_COVER(retry_ok_c, alloc_rsp_valid_o && alloc_rsp_o.ok && retry_q, clk_i, rst_ni)

endmodule
