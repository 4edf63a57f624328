// Free-list sequencer of one node bank or of the result memory.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_seq
  import pys_lpm_pkg::*;
#(
  parameter int unsigned MemIndex = 0,
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned BlockAddrW = ResultPairW,
  localparam int unsigned CursorW = BlockAddrW + 2
) (
  input logic clk_i,
  input logic rst_ni,

  // ALLOCATION
  input  logic                  alloc_valid_i,
  output logic                  alloc_ready_o,
  input  logic [    OrderW-1:0] alloc_order_i,
  input  logic [AllocSizeW-1:0] alloc_need_i,    // units or pairs
  input  logic                  reserve_ok_i,
  output logic                  answer_valid_o,
  output logic                  answer_ok_o,     // clear for a miss
  output logic                  answer_cut_o,
  output logic [BlockAddrW-1:0] answer_addr_o,

  // FREES
  input  logic               free_valid_i,
  output logic               free_ready_o,
  input  logic [CursorW-1:0] free_end_i,
  input  logic [CursorW-1:0] free_left_i,

  // CONTROL
  input logic hold_refill_i,
  input logic drain_i,

  // FREE SPACE
  output logic [NumOrders-1:0] list_valid_o,
  output logic [NumOrders-1:0] ready_orders_o,
  output logic [   CountW-1:0] free_count_o,
  output logic [   CountW-1:0] big_count_o,     // free units in blocks of the reserve order or more
  output logic [   CountW-1:0] usable_count_o,  // free units in blocks of order 6 or more
  output logic [   CountW-1:0] report_count_o,  // free units for the status registers
  output logic                 quiet_o,
  output logic                 drained_o,
  output logic                 sweep_done_o,
  output logic                 error_o,         // a block that is free already was freed again

  // UPDATE PORT
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output upd_req_t req_o,
  input  logic     rsp_valid_i,
  input  upd_rsp_t rsp_i
);

  localparam bit IsResult = (MemIndex == NumStages);
  localparam logic [OrderW-1:0] TopOrder = OrderW'(BankMaxOrder);
  localparam int unsigned InitWrites = IsResult ? ResultPairs >> ResultMaxOrder : 1;
  localparam int unsigned InitW = $clog2(InitWrites + 1);
  localparam int unsigned RangeSlots = 4;
  localparam int unsigned ReadySlots = 3;
  localparam int unsigned SlotW = $clog2(ReadySlots);
  // Reserve for deletes, one block for 63 bitmap nodes or for 254 result entries
  localparam int unsigned ReserveOrder = IsResult ? 7 : 10;

  if (ResultMaxOrder != BankMaxOrder) begin : gen_order_check
    $error("pys_lpm_alloc_seq assumes one top order for banks and results");
  end

  typedef enum logic [3:0] {
    StInit,
    StIdle,
    StWait,
    StAllocPick,
    StAllocPop,
    StRefill,
    StFreeBlock,
    StMerge,
    StMergeTest,
    StMergeCheck,
    StUnlinkDone,
    StPush,
    StPushDone
  } state_e;

  function automatic logic [OrderW-1:0] lowest_one(input logic [NumOrders-1:0] bits);
    logic [OrderW-1:0] index;
    index = '0;
    for (int k = NumOrders - 1; k >= 0; k--) begin
      if (bits[k]) begin
        index = OrderW'(k);
      end
    end
    return index;
  endfunction

  // FREE LISTS AND COUNTS
  logic [ NumOrders-1:0]                 head_valid;
  logic [ NumOrders-1:0][BlockAddrW-1:0] head_addr;
  logic [    CountW-1:0]                 count_q;
  logic [    CountW-1:0]                 big_q;
  logic                                  count_pending;
  logic [    CountW-1:0]                 report_count;
  logic                                  report_pending;
  logic [    CountW-1:0]                 report_gain;
  logic [    CountW-1:0]                 report_loss;

  logic                                  head_write;
  logic                                  head_write_valid;
  logic [BlockAddrW-1:0]                 head_write_addr;
  logic                                  count_add;
  logic                                  count_sub;
  logic [    OrderW-1:0]                 count_order;

  // SEQUENCER STATE
  state_e state_q, state_d;
  state_e resume_q, resume_d;  // state after the link edit in progress
  logic op_alloc_q, op_alloc_d;
  logic [InitW-1:0] init_q, init_d;

  // LINK EDITS
  logic                         link_read;
  logic                         link_write;
  logic                         link_test;
  logic                         link_unlink;
  logic                         link_unlink_next;
  logic                         link_push;
  logic        [BlockAddrW-1:0] link_addr;
  alloc_link_t                  link_word;
  logic                         link_done;
  alloc_link_t                  read_link;
  logic                         buddy_bit;
  logic        [    OrderW-1:0] unlink_order;
  logic                         push_dropped;
  logic                         block_dropped;
  logic                         settled;  // idle with nothing queued and the list counts current
  logic                         hb_swept;

  // BLOCK IN PROGRESS
  logic [BlockAddrW-1:0] block_addr_q, block_addr_d;
  logic [OrderW-1:0] block_order_q, block_order_d;
  logic block_range_q, block_range_d;  // the rest of its range is still at the queue head
  logic [BlockAddrW-1:0] buddy_addr;

  // BLOCK SET ASIDE FOR AN ALLOCATION
  logic park_valid_q, park_valid_d;
  logic park_push_q, park_push_d;  // resume at the push
  logic [BlockAddrW-1:0] park_addr_q, park_addr_d;
  logic [OrderW-1:0] park_order_q, park_order_d;
  logic preempt;

  // ALLOCATION
  logic [OrderW-1:0] need_order_q, need_order_d;
  logic [AllocSizeW-1:0] need_q, need_d;
  logic [BlockAddrW-1:0] alloc_base_q, alloc_base_d;
  logic refill_q, refill_d;
  logic [SlotW-1:0] refill_slot_q, refill_slot_d;
  logic reserve_ok_q, reserve_ok_d;
  logic [CountW-1:0] keep_big_q, keep_big_d;  // big count that a pop must leave room for
  logic cut_q, cut_d;  // the popped block cuts into the reserve
  logic                  pick_cut;

  // READY BLOCKS
  logic                  ready_hit;
  logic [     SlotW-1:0] ready_hit_slot;
  logic [BlockAddrW-1:0] ready_hit_addr;
  logic [    OrderW-1:0] ready_hit_order;
  logic                  ready_take;
  logic [     SlotW-1:0] ready_take_slot;
  logic                  ready_fill;
  logic                  want_any;
  logic                  want_valid;
  logic [     SlotW-1:0] want_slot;
  logic [    OrderW-1:0] want_order;
  logic                  want_still;
  logic                  ready_held;
  logic [     SlotW-1:0] give_slot;
  logic [BlockAddrW-1:0] give_addr;
  logic [    OrderW-1:0] give_order;

  // RANGES WAITING TO GO ON THE LISTS
  logic                  range_push;
  logic [   CursorW-1:0] range_push_end;
  logic [   CursorW-1:0] range_push_left;
  logic                  range_take;
  logic [   CursorW-1:0] range_take_size;
  logic                  range_busy;
  logic                  range_room;
  logic                  range_room2;
  logic [   CursorW-1:0] range_head_end;
  logic [   CursorW-1:0] range_head_left;
  logic [BlockAddrW-1:0] range_head_addr;
  logic [    OrderW-1:0] range_head_order;

  pys_lpm_alloc_ready #(
    .ReadySlots  (ReadySlots),
    .ReserveOrder(ReserveOrder)
  ) u_ready (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cut_i        (answer_valid_o && answer_cut_o),
    .pending_i    (count_pending),
    .order_i      (need_order_q),
    .hit_o        (ready_hit),
    .hit_slot_o   (ready_hit_slot),
    .hit_addr_o   (ready_hit_addr),
    .hit_order_o  (ready_hit_order),
    .take_i       (ready_take),
    .take_slot_i  (ready_take_slot),
    .fill_i       (ready_fill),
    .fill_slot_i  (refill_slot_q),
    .fill_addr_i  (alloc_base_q),
    .head_valid_i (head_valid),
    .free_count_i (count_q),
    .big_count_i  (big_q),
    .order_ready_o(ready_orders_o),
    .want_any_o   (want_any),
    .want_valid_o (want_valid),
    .want_slot_o  (want_slot),
    .want_order_o (want_order),
    .want_still_o (want_still),
    .held_o       (ready_held),
    .give_slot_o  (give_slot),
    .give_addr_o  (give_addr),
    .give_order_o (give_order)
  );

  pys_lpm_alloc_range #(
    .RangeSlots(RangeSlots)
  ) u_range (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (range_push),
    .push_end_i  (range_push_end),
    .push_left_i (range_push_left),
    .take_i      (range_take),
    .take_size_i (range_take_size),
    .access_i    (req_valid_o && req_ready_i && !op_alloc_q),
    .busy_o      (range_busy),
    .room_o      (range_room),
    .room2_o     (range_room2),
    .head_end_o  (range_head_end),
    .head_left_o (range_head_left),
    .head_addr_o (range_head_addr),
    .head_order_o(range_head_order)
  );

  // FREE COUNTS
  pys_lpm_alloc_counts #(
    .IsResult    (IsResult),
    .ReserveOrder(ReserveOrder)
  ) u_counts (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .add_i           (count_add),
    .sub_i           (count_sub),
    .order_i         (count_order),
    .free_o          (count_q),
    .big_o           (big_q),
    .usable_o        (usable_count_o),
    .pending_o       (count_pending),
    .gain_i          (report_gain),
    .loss_i          (report_loss),
    .report_o        (report_count),
    .report_pending_o(report_pending)
  );

  // LIST HEADS AND LINK EDITS
  pys_lpm_alloc_links #(
    .MemIndex(MemIndex)
  ) u_links (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .read_i            (link_read),
    .write_i           (link_write),
    .test_i            (link_test),
    .unlink_i          (link_unlink),
    .unlink_next_i     (link_unlink_next),
    .push_i            (link_push),
    .addr_i            (link_addr),
    .link_i            (link_word),
    .order_i           (block_order_q),
    .done_o            (link_done),
    .read_link_o       (read_link),
    .head_bit_o        (buddy_bit),
    .unlink_order_o    (unlink_order),
    .push_dropped_o    (push_dropped),
    .head_write_i      (head_write),
    .head_write_order_i(block_order_q),
    .head_write_valid_i(head_write_valid),
    .head_write_addr_i (head_write_addr),
    .head_valid_o      (head_valid),
    .head_addr_o       (head_addr),
    .sweep_done_o      (hb_swept),
    .req_valid_o       (req_valid_o),
    .req_ready_i       (req_ready_i),
    .req_o             (req_o),
    .rsp_valid_i       (rsp_valid_i),
    .rsp_i             (rsp_i)
  );

  // FREES
  // Tails and returned ready blocks are pushed by the sequencer itself, so a
  // free is taken only in the states that push nothing.
  assign free_ready_o = range_room2 && !(state_q inside {StAllocPick, StAllocPop});

  // SEQUENCER
  logic        [NumOrders-1:0] pick_mask;
  logic        [   OrderW-1:0] pick_order;
  logic        [  CursorW-1:0] order_size;
  alloc_link_t                 new_link;

  assign order_size = CursorW'(1) << block_order_q;
  assign buddy_addr = block_addr_q ^ (BlockAddrW'(1) << block_order_q);

  // A pop from the reserve order or above must leave one reserve block
  assign pick_cut = ((pick_mask & ~({NumOrders{1'b1}} << ReserveOrder)) == '0)
                 && (big_q < keep_big_q);

  always_comb begin
    state_d          = state_q;
    resume_d         = resume_q;
    op_alloc_d       = op_alloc_q;
    init_d           = init_q;
    block_addr_d     = block_addr_q;
    block_order_d    = block_order_q;
    block_range_d    = block_range_q;
    park_valid_d     = park_valid_q;
    park_push_d      = park_push_q;
    park_addr_d      = park_addr_q;
    park_order_d     = park_order_q;
    preempt          = 1'b0;
    refill_d         = refill_q;
    refill_slot_d    = refill_slot_q;
    need_order_d     = need_order_q;
    need_d           = need_q;
    reserve_ok_d     = reserve_ok_q;
    cut_d            = cut_q;
    alloc_base_d     = alloc_base_q;
    ready_take       = 1'b0;
    ready_take_slot  = ready_hit_slot;
    ready_fill       = 1'b0;
    range_push       = free_valid_i && free_ready_o;
    range_push_end   = free_end_i;
    range_push_left  = free_left_i;
    range_take       = 1'b0;
    range_take_size  = order_size;
    link_read        = 1'b0;
    link_write       = 1'b0;
    link_test        = 1'b0;
    link_unlink      = 1'b0;
    link_unlink_next = 1'b0;
    link_push        = 1'b0;
    link_addr        = buddy_addr;
    link_word        = read_link;

    alloc_ready_o    = 1'b0;
    answer_valid_o   = 1'b0;
    answer_ok_o      = 1'b0;
    answer_cut_o     = 1'b0;
    answer_addr_o    = alloc_base_q;
    head_write       = 1'b0;
    head_write_valid = 1'b1;
    head_write_addr  = block_addr_q;
    count_add        = 1'b0;
    count_sub        = 1'b0;
    count_order      = block_order_q;

    pick_mask        = head_valid & ({NumOrders{1'b1}} << need_order_q);
    pick_order       = lowest_one(pick_mask);
    new_link         = '0;

    unique case (state_q)
      // RESET
      StInit: begin
        if (32'(init_q) < InitWrites) begin
          // The result memory starts as one list of top-order blocks
          new_link.order      = TopOrder;
          new_link.prev_valid = (init_q != '0);
          new_link.prev       = BlockAddrW'(32'(init_q) - 1) << ResultMaxOrder;
          new_link.next_valid = (32'(init_q) != InitWrites - 1);
          new_link.next       = BlockAddrW'(32'(init_q) + 1) << ResultMaxOrder;
          link_write          = 1'b1;
          link_addr           = BlockAddrW'(init_q) << ResultMaxOrder;
          link_word           = new_link;
          init_d              = init_q + 1'b1;
          resume_d            = StInit;
          state_d             = StWait;
        end else if (hb_swept) begin
          state_d = StIdle;
        end
      end

      // DISPATCH
      StIdle: begin
        alloc_ready_o = range_room;
        if (alloc_valid_i && range_room) begin
          need_order_d = alloc_order_i;
          need_d       = alloc_need_i;
          reserve_ok_d = reserve_ok_i;
          op_alloc_d   = 1'b1;
          refill_d     = 1'b0;
          state_d      = StAllocPick;
        end else if (park_valid_q) begin
          block_addr_d  = park_addr_q;
          block_order_d = park_order_q;
          op_alloc_d    = 1'b0;
          park_valid_d  = 1'b0;
          state_d       = park_push_q ? StPush : StMerge;
        end else if (range_busy) begin
          op_alloc_d = 1'b0;
          state_d    = StFreeBlock;
        end else if (drain_i && ready_held && !range_push) begin
          // Ready blocks go back through the range queue, behind every range
          ready_take      = 1'b1;
          ready_take_slot = give_slot;
          range_push      = 1'b1;
          range_push_end  = CursorW'(give_addr) + (CursorW'(1) << give_order);
          range_push_left = CursorW'(1) << give_order;
        end else if (want_valid && !hold_refill_i && !drain_i) begin
          state_d = StRefill;
        end
      end

      StWait: begin
        if (link_done) begin
          state_d = resume_q;
        end
      end

      // REFILL
      // The registered choice is one cycle old, so it is checked again here
      StRefill: begin
        if (want_still && range_room && !hold_refill_i && !drain_i) begin
          need_order_d  = want_order;
          need_d        = AllocSizeW'(1) << want_order;
          reserve_ok_d  = 1'b0;
          refill_d      = 1'b1;
          refill_slot_d = want_slot;
          op_alloc_d    = 1'b1;
          state_d       = StAllocPick;
        end else begin
          state_d = StIdle;
        end
      end

      // ALLOCATION
      StAllocPick: begin
        if (ready_hit && !refill_q) begin
          answer_valid_o  = 1'b1;
          answer_ok_o     = 1'b1;
          answer_addr_o   = ready_hit_addr;
          ready_take      = 1'b1;
          range_push      = (CursorW'(need_q) != (CursorW'(1) << ready_hit_order));
          range_push_end  = CursorW'(ready_hit_addr) + (CursorW'(1) << ready_hit_order);
          range_push_left = (CursorW'(1) << ready_hit_order) - CursorW'(need_q);
          state_d         = StIdle;
        end else if (pick_mask != '0 && (reserve_ok_q || !pick_cut)) begin
          alloc_base_d  = head_addr[pick_order];
          block_order_d = pick_order;
          cut_d         = pick_cut;
          link_read     = 1'b1;
          link_addr     = head_addr[pick_order];
          resume_d      = StAllocPop;
          state_d       = StWait;
        end else begin
          // Stale choice, or a block that only the reserve could give: the front end drains and
          // places again
          answer_valid_o = !refill_q;
          state_d        = StIdle;
        end
      end

      // The head moves and the tail is queued in the cycle of the answer
      StAllocPop: begin
        answer_valid_o   = !refill_q;
        answer_ok_o      = 1'b1;
        answer_cut_o     = cut_q;
        ready_fill       = refill_q;
        range_push       = (CursorW'(need_q) != order_size);
        range_push_end   = CursorW'(alloc_base_q) + order_size;
        range_push_left  = order_size - CursorW'(need_q);
        head_write       = 1'b1;
        head_write_valid = read_link.next_valid;
        head_write_addr  = read_link.next;
        count_sub        = 1'b1;
        link_unlink_next = 1'b1;
        link_addr        = alloc_base_q;
        resume_d         = StUnlinkDone;
        state_d          = StWait;
      end

      // FREE
      // Blocks are cut from the high end of the oldest range
      StFreeBlock: begin
        block_addr_d    = range_head_addr;
        block_order_d   = range_head_order;
        block_range_d   = (range_head_left != (CursorW'(1) << range_head_order));
        range_take      = 1'b1;
        range_take_size = CursorW'(1) << range_head_order;
        state_d         = StMerge;
      end

      // A free steps aside between merge steps, so an allocation waits for one step at most
      StMerge: begin
        alloc_ready_o = range_room;
        if (alloc_valid_i && range_room) begin
          preempt     = 1'b1;
          park_push_d = 1'b0;
        end else if (block_order_q == TopOrder) begin
          state_d = StPush;
        end else if (block_range_q && block_addr_q[{1'b0, block_order_q}]
                     && CursorW'(range_head_left) >= order_size) begin
          // The buddy is the next part of the same range, so it joins without an access
          range_take    = 1'b1;
          block_range_d = (range_head_left != order_size);
          block_addr_d  = block_addr_q & ~(BlockAddrW'(1) << block_order_q);
          block_order_d = block_order_q + 1'b1;
        end else begin
          link_test = 1'b1;
          resume_d  = StMergeTest;
          state_d   = StWait;
        end
      end

      StMergeTest: begin
        if (buddy_bit) begin
          link_read = 1'b1;
          resume_d  = StMergeCheck;
          state_d   = StWait;
        end else begin
          state_d = StPush;
        end
      end

      // A set head bit alone is not enough, the buddy must be free at this order.
      // A higher order means the block lies in a free block already, so it is dropped.
      StMergeCheck: begin
        if (read_link.order == block_order_q) begin
          link_unlink = 1'b1;
          resume_d    = StUnlinkDone;
          state_d     = StWait;
        end else if (read_link.order > block_order_q) begin
          state_d = StIdle;
        end else begin
          state_d = StPush;
        end
      end

      StUnlinkDone: begin
        if (op_alloc_q) begin
          refill_d = 1'b0;
          state_d  = StIdle;
        end else begin
          count_sub     = 1'b1;
          count_order   = unlink_order;
          block_addr_d  = block_addr_q & ~(BlockAddrW'(1) << block_order_q);
          block_order_d = block_order_q + 1'b1;
          state_d       = StMerge;
        end
      end

      // PUSH A FREE BLOCK
      StPush: begin
        alloc_ready_o = range_room;
        if (alloc_valid_i && range_room) begin
          preempt     = 1'b1;
          park_push_d = 1'b1;
        end else begin
          link_push = 1'b1;
          link_addr = block_addr_q;
          resume_d  = StPushDone;
          state_d   = StWait;
        end
      end

      StPushDone: begin
        head_write = !push_dropped;
        count_add  = !push_dropped;
        state_d    = StIdle;
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    if (preempt) begin
      park_valid_d = 1'b1;
      park_addr_d  = block_addr_q;
      park_order_d = block_order_q;
      need_order_d = alloc_order_i;
      need_d       = alloc_need_i;
      reserve_ok_d = reserve_ok_i;
      op_alloc_d   = 1'b1;
      refill_d     = 1'b0;
      state_d      = StAllocPick;
    end
  end

  // One reserve block plus the request rounded up to the reserve order
  assign keep_big_d = CountW'({
    (need_d >> ReserveOrder) + AllocSizeW'(|need_d[ReserveOrder-1:0]) + 1'b1, ReserveOrder'(0)
  });

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StInit;
      resume_q      <= StInit;
      init_q        <= '0;
      op_alloc_q    <= 1'b0;
      park_valid_q  <= 1'b0;
      refill_q      <= 1'b0;
      block_range_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      resume_q      <= resume_d;
      init_q        <= init_d;
      op_alloc_q    <= op_alloc_d;
      park_valid_q  <= park_valid_d;
      refill_q      <= refill_d;
      block_range_q <= block_range_d;
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    block_addr_q  <= block_addr_d;
    block_order_q <= block_order_d;
    park_push_q   <= park_push_d;
    park_addr_q   <= park_addr_d;
    park_order_q  <= park_order_d;
    refill_slot_q <= refill_slot_d;
    need_order_q  <= need_order_d;
    need_q        <= need_d;
    reserve_ok_q  <= reserve_ok_d;
    keep_big_q    <= keep_big_d;
    cut_q         <= cut_d;
    alloc_base_q  <= alloc_base_d;
  end

  // REPORTED COUNT
  // The range queue and the block in progress or parked count as free, so a pop takes out only the
  // request and a merge changes nothing. Every other range push adds its units, and a dropped block
  // takes its own back out, in the same cycle as a free push when they meet.
  assign block_dropped = ((state_q == StMergeCheck) && (read_link.order > block_order_q))
                      || ((state_q == StPushDone) && push_dropped);
  assign report_gain = (range_push && (state_q != StAllocPop)) ? CountW'(range_push_left) : '0;

  always_comb begin
    report_loss = '0;
    if (state_q == StAllocPop) begin
      report_loss = CountW'(need_q);
    end else if (block_dropped) begin
      report_loss = CountW'(1) << block_order_q;
    end
  end

  // The end of the oldest range and the pending report are read by checks only
  logic unused_checked;
  assign unused_checked = ^{range_head_end, report_pending};

  // STATUS
  assign list_valid_o   = head_valid;
  assign free_count_o   = count_q;
  assign big_count_o    = big_q;
  assign report_count_o = report_count;
  assign sweep_done_o   = hb_swept && (state_q != StInit);
  assign error_o        = block_dropped;
  assign settled        = (state_q == StIdle) && !range_busy && !park_valid_q && !count_pending;
  assign quiet_o        = settled && !want_any;
  assign drained_o      = settled && !ready_held;

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // Units, or pairs, in waiting ranges, ready blocks and the block in progress or parked
  function automatic int unsigned held();
    int unsigned total;
    total = u_ready.held() + u_range.held();
    if (!op_alloc_q && !(state_q inside {StIdle, StInit, StRefill, StFreeBlock})) begin
      total += 32'd1 << block_order_q;
    end
    if (park_valid_q) begin
      total += 32'd1 << park_order_q;
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(popped_is_head_a,
              state_q == StAllocPop |-> !read_link.prev_valid && read_link.order == block_order_q,
              clk_i, rst_ni)
  `PYS_ASSERT(wait_edit_a, state_q != StWait |-> !link_done, clk_i, rst_ni)
  `PYS_ASSERT(block_aligned_a,
              state_q == StPush |-> (32'(block_addr_q) & ((32'd1 << block_order_q) - 1)) == 0,
              clk_i, rst_ni)
  `PYS_ASSERT(absorb_adjacent_a,
              state_q == StMerge && block_range_q |-> range_head_end == CursorW'(block_addr_q),
              clk_i, rst_ni)
  `PYS_ASSERT(range_push_room_a, range_push |-> range_room, clk_i, rst_ni)
  `PYS_ASSERT(state_known_a, !$isunknown(state_q), clk_i, rst_ni)
  `PYS_ASSERT(park_once_a, preempt |-> !park_valid_q, clk_i, rst_ni)
  `PYS_ASSERT(refill_room_a, ready_fill |-> range_room, clk_i, rst_ni)
  `PYS_ASSERT(alloc_held_a, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(report_at_rest_a, settled && !report_pending |-> report_count == count_q, clk_i,
              rst_ni)
  `PYS_ASSERT(reserve_only_if_allowed_a, answer_cut_o |-> answer_ok_o && reserve_ok_q && !refill_q,
              clk_i, rst_ni)
  `PYS_COVER(ready_hit_c, state_q == StAllocPick && ready_hit && !refill_q, clk_i, rst_ni)
  `PYS_COVER(miss_c, answer_valid_o && !answer_ok_o, clk_i, rst_ni)
  `PYS_COVER(reserve_answer_c, answer_valid_o && answer_cut_o, clk_i, rst_ni)
  `PYS_COVER(reserve_miss_c,
             state_q == StAllocPick && !ready_hit && pick_mask != '0 && pick_cut && !reserve_ok_q,
             clk_i, rst_ni)
  `PYS_COVER(absorb_c, state_q == StMerge && range_take, clk_i, rst_ni)
  `PYS_COVER(preempt_merge_c, preempt && state_q == StMerge, clk_i, rst_ni)
  `PYS_COVER(preempt_push_c, preempt && state_q == StPush, clk_i, rst_ni)
  `PYS_COVER(merge_refused_c, state_q == StMergeCheck && read_link.order != block_order_q, clk_i,
             rst_ni)

endmodule
