// Buddy allocator engine for the node banks and the result memory.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_buddy
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = NumStages + 1,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // ALLOCATION
  input  logic       alloc_valid_i,
  output logic       alloc_ready_o,
  input  alloc_req_t alloc_req_i,
  output logic       alloc_rsp_valid_o,
  output alloc_rsp_t alloc_rsp_o,

  // FREES
  input  logic      free_valid_i,
  output logic      free_ready_o,
  input  free_req_t free_req_i,

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  input  upd_rsp_t bus_rsp_i,

  // STATUS
  output logic                           sweep_done_o,
  output logic                           quiet_o,       // no operation and no range waiting
  output logic [NumMems-1:0][CountW-1:0] free_count_o
);

  // Blocks are counted in units for a bank and in pairs for the result memory
  localparam int unsigned BlockAddrW = ResultPairW;
  localparam int unsigned CursorW = BlockAddrW + 2;
  localparam logic [MemIdxW-1:0] ResultMem = MemIdxW'(NumStages);
  localparam logic [OrderW-1:0] TopOrder = OrderW'(BankMaxOrder);
  localparam int unsigned ResultTopBlocks = ResultPairs >> ResultMaxOrder;
  localparam int unsigned InitWrites = NumStages + ResultTopBlocks;
  localparam int unsigned InitW = $clog2(InitWrites + 1);
  localparam int unsigned PairW = 2 * NextHopW;
  localparam int unsigned PairsPerRow = ResultLanes / 2;
  localparam int unsigned RangeSlots = 4;
  localparam int unsigned ReadySlots = 3;
  // Reserve for deletes, one block for 63 bitmap nodes or for 254 result entries
  localparam int unsigned BankReserveOrder = 10;
  localparam int unsigned ResultReserveOrder = 7;
  localparam int unsigned SlotW = $clog2(ReadySlots);

  if (ResultMaxOrder != BankMaxOrder) begin : gen_order_check
    $error("pys_lpm_alloc_buddy assumes one top order for banks and results");
  end

  // Free-list links of a block head, in block addresses
  typedef struct packed {
    logic [OrderW-1:0]     order;
    logic                  prev_valid;
    logic [BlockAddrW-1:0] prev;
    logic                  next_valid;
    logic [BlockAddrW-1:0] next;
  } link_t;

  typedef enum logic [4:0] {
    StInit,
    StIdle,
    StBusReq,
    StBusRsp,
    StHbRead,
    StHbModify,
    StPlace,
    StAllocPick,
    StAllocPop,
    StFreeBlock,
    StFreeAdvance,
    StMerge,
    StMergeTest,
    StMergeCheck,
    StUnlink,
    StUnlinkPrev,
    StUnlinkNext,
    StUnlinkNextWrite,
    StUnlinkHb,
    StUnlinkDone,
    StPush,
    StPushLink,
    StPushWrite,
    StPushHb,
    StPushDone,
    StRefill,
    StGiveBack
  } state_e;

  typedef enum logic [1:0] {
    HbTest,
    HbSet,
    HbClear
  } hb_op_e;

  // LINK FORMATS
  function automatic logic [UnitW-1:0] bank_pack(input link_t link);
    bank_free_head_t head;
    head            = '0;
    head.order      = link.order;
    head.prev_valid = link.prev_valid;
    head.prev       = link.prev[UnitAddrW-1:0];
    head.next_valid = link.next_valid;
    head.next       = link.next[UnitAddrW-1:0];
    return head;
  endfunction

  function automatic link_t bank_unpack(input logic [UnitW-1:0] word);
    // verilator lint_off UNUSEDSIGNAL
    bank_free_head_t head;  // spare bits are ignored
    // verilator lint_on UNUSEDSIGNAL
    link_t           link;
    head            = word;
    link.order      = head.order;
    link.prev_valid = head.prev_valid;
    link.prev       = BlockAddrW'(head.prev);
    link.next_valid = head.next_valid;
    link.next       = BlockAddrW'(head.next);
    return link;
  endfunction

  function automatic logic [PairW-1:0] result_pack(input link_t link);
    result_free_head_t head;
    head.order = link.order;
    head.prev  = link.prev_valid ? link.prev : ResultNullPair;
    head.next  = link.next_valid ? link.next : ResultNullPair;
    return head;
  endfunction

  function automatic link_t result_unpack(input logic [PairW-1:0] word);
    result_free_head_t head;
    link_t             link;
    head            = word;
    link.order      = head.order;
    link.prev_valid = (head.prev != ResultNullPair);
    link.prev       = head.prev;
    link.next_valid = (head.next != ResultNullPair);
    link.next       = head.next;
    return link;
  endfunction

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
  logic [NumMems-1:0][NumOrders-1:0] head_valid_q;
  logic [NumMems-1:0][NumOrders-1:0][BlockAddrW-1:0] head_addr_q;
  logic [NumMems-1:0][CountW-1:0] count_q;
  logic [NumMems-1:0][CountW-1:0] big_q;  // free units in blocks of the reserve order or more

  logic head_write;
  logic [OrderW-1:0] head_write_order;
  logic head_write_valid;
  logic [BlockAddrW-1:0] head_write_addr;
  logic count_add;
  logic count_sub;
  logic [OrderW-1:0] count_order;
  logic count_pending_q;  // counts follow the lists one cycle late
  logic count_up_q;
  logic [MemIdxW-1:0] count_mem_q;
  logic [CountW-1:0] count_step_q;
  logic count_big_q;

  // SEQUENCER STATE
  state_e state_q, state_d;
  state_e return_q, return_d;
  logic [MemIdxW-1:0] mem_q, mem_d;
  logic op_alloc_q, op_alloc_d;
  logic [InitW-1:0] init_q, init_d;

  // BUS ACCESS
  logic access_write_q, access_write_d;
  logic [BlockAddrW-1:0] access_addr_q, access_addr_d;
  link_t access_link_q, access_link_d;
  link_t read_link_q, read_link_d;
  logic  bus_rsp_take;
  link_t bus_rsp_link;

  // FREE-HEAD BITS
  hb_op_e hb_op_q, hb_op_d;
  logic [BlockAddrW-1:0] hb_addr_q, hb_addr_d;
  logic hb_bit_q, hb_bit_d;
  logic hb_read;
  logic hb_write;
  logic hb_value;
  logic sweep_done;

  // BLOCKS IN FLIGHT
  logic [BlockAddrW-1:0] block_addr_q, block_addr_d;
  logic [OrderW-1:0] block_order_q, block_order_d;
  logic [BlockAddrW-1:0] unlink_addr_q, unlink_addr_d;
  link_t unlink_link_q, unlink_link_d;

  // FREE SET ASIDE FOR AN ALLOCATION
  logic park_valid_q, park_valid_d;
  logic park_push_q, park_push_d;  // resume at the push
  logic [MemIdxW-1:0] park_mem_q, park_mem_d;
  logic [BlockAddrW-1:0] park_addr_q, park_addr_d;
  logic [OrderW-1:0] park_order_q, park_order_d;
  logic preempt;

  // ALLOCATION
  logic [OrderW-1:0] need_order_q, need_order_d;
  logic [AllocSizeW-1:0] need_q, need_d;
  logic [BlockAddrW-1:0] alloc_base_q, alloc_base_d;
  logic                        place_start;
  logic                        place_done;
  logic                        place_ok;
  logic       [   MemIdxW-1:0] place_mem;
  logic       [    OrderW-1:0] place_order;
  logic       [AllocSizeW-1:0] place_need;
  logic                        place_legal;
  logic                        place_retry;
  alloc_req_t                  place_req;
  alloc_req_t                  alloc_req_q;  // kept for a retry after a giveback
  logic refill_q, refill_d;
  logic [SlotW-1:0] refill_slot_q, refill_slot_d;
  logic giveback_q, giveback_d;
  logic retry_q, retry_d;

  // READY BLOCKS
  logic [   NumMems-1:0][NumOrders-1:0] order_ready;
  logic                                 ready_hit;
  logic [     SlotW-1:0]                ready_hit_slot;
  logic [BlockAddrW-1:0]                ready_hit_addr;
  logic [    OrderW-1:0]                ready_hit_order;
  logic                                 ready_take;
  logic [   MemIdxW-1:0]                ready_take_mem;
  logic [     SlotW-1:0]                ready_take_slot;
  logic                                 ready_fill;
  logic                                 want_any;
  logic                                 want_valid;
  logic [   MemIdxW-1:0]                want_mem;
  logic [     SlotW-1:0]                want_slot;
  logic [    OrderW-1:0]                want_order;
  logic                                 want_still;
  logic [   NumMems-1:0]                giveback_mask;
  logic                                 giveback_valid;
  logic [   MemIdxW-1:0]                giveback_mem;
  logic [     SlotW-1:0]                giveback_slot;
  logic [BlockAddrW-1:0]                giveback_addr;
  logic [    OrderW-1:0]                giveback_order;

  // RANGES WAITING TO GO ON THE LISTS
  // Allocation tails and the free in progress, worked on from the oldest
  logic                                 range_push;
  logic [   MemIdxW-1:0]                range_push_mem;
  logic [   CursorW-1:0]                range_push_cursor;
  logic [   CursorW-1:0]                range_push_left;
  logic                                 range_advance;
  logic                                 range_room;
  logic                                 range_busy;
  logic [   MemIdxW-1:0]                range_head_mem;
  logic [BlockAddrW-1:0]                range_head_addr;
  logic [    OrderW-1:0]                range_head_order;

  // BANK CHOICE
  // Ready blocks make a memory a candidate, but never count as free units
  assign place_req = place_retry ? alloc_req_q : alloc_req_i;

  pys_lpm_alloc_place #(
    .BankReserveOrder  (BankReserveOrder),
    .ResultReserveOrder(ResultReserveOrder)
  ) u_place (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (place_start),
    .req_i        (place_req),
    .order_list_i (head_valid_q),
    .order_ready_i(order_ready),
    .free_count_i (count_q),
    .big_count_i  (big_q),
    .done_o       (place_done),
    .ok_o         (place_ok),
    .legal_o      (place_legal),
    .mem_o        (place_mem),
    .order_o      (place_order),
    .need_o       (place_need)
  );

  // READY BLOCKS
  always_comb begin
    giveback_mask = '0;
    if (alloc_req_q.mem == MEM_RESULT) begin
      giveback_mask[ResultMem] = 1'b1;
    end else if (alloc_req_q.mem == MEM_BANK) begin
      for (int unsigned b = 0; b < NumStages; b++) begin
        giveback_mask[b] = (StageW'(b) >= alloc_req_q.stage_lo) && (StageW'(b) <= alloc_req_q.stage_hi);
      end
    end
  end

  pys_lpm_alloc_ready #(
    .ReadySlots        (ReadySlots),
    .BankReserveOrder  (BankReserveOrder),
    .ResultReserveOrder(ResultReserveOrder)
  ) u_ready (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mem_i           (mem_q),
    .order_i         (need_order_q),
    .hit_o           (ready_hit),
    .hit_slot_o      (ready_hit_slot),
    .hit_addr_o      (ready_hit_addr),
    .hit_order_o     (ready_hit_order),
    .take_i          (ready_take),
    .take_mem_i      (ready_take_mem),
    .take_slot_i     (ready_take_slot),
    .fill_i          (ready_fill),
    .fill_mem_i      (mem_q),
    .fill_slot_i     (refill_slot_q),
    .fill_addr_i     (alloc_base_q),
    .head_valid_i    (head_valid_q),
    .free_count_i    (count_q),
    .big_count_i     (big_q),
    .order_ready_o   (order_ready),
    .want_any_o      (want_any),
    .want_valid_o    (want_valid),
    .want_mem_o      (want_mem),
    .want_slot_o     (want_slot),
    .want_order_o    (want_order),
    .want_still_o    (want_still),
    .giveback_mask_i (giveback_mask),
    .giveback_valid_o(giveback_valid),
    .giveback_mem_o  (giveback_mem),
    .giveback_slot_o (giveback_slot),
    .giveback_addr_o (giveback_addr),
    .giveback_order_o(giveback_order)
  );

  // FREE-HEAD BITS
  assign hb_read  = (state_q == StHbRead);
  assign hb_write = (state_q == StHbModify) && (hb_op_q != HbTest);

  pys_lpm_alloc_head_bits u_head_bits (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_i      (hb_read),
    .write_i     (hb_write),
    .value_i     (hb_op_q == HbSet),
    .mem_i       (mem_q),
    .addr_i      (hb_addr_q),
    .bit_o       (hb_value),
    .sweep_done_o(sweep_done)
  );

  // BUS REQUEST
  always_comb begin
    bus_req_o       = '0;
    bus_req_o.src   = UpdSrcAlloc;
    bus_req_o.write = access_write_q;
    if (mem_q == ResultMem) begin
      bus_req_o.mem                          = MEM_RESULT;
      bus_req_o.row                          = UpdRowW'(access_addr_q[BlockAddrW-1:2]);
      bus_req_o.mask                         = UnitsPerRow'(2'b11) << {access_addr_q[1:0], 1'b0};
      bus_req_o.wdata[PairsPerRow*PairW-1:0] = {PairsPerRow{result_pack(access_link_q)}};
    end else begin
      bus_req_o.mem   = MEM_BANK;
      bus_req_o.stage = StageW'(mem_q);
      bus_req_o.row   = UpdRowW'(access_addr_q[UnitAddrW-1:4]);
      bus_req_o.mask  = UnitsPerRow'(1) << access_addr_q[3:0];
      bus_req_o.wdata = {UnitsPerRow{bank_pack(access_link_q)}};
    end
  end

  assign bus_req_valid_o = (state_q == StBusReq);
  assign bus_rsp_take = (state_q == StBusRsp) && bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcAlloc);

  always_comb begin
    if (mem_q == ResultMem) begin
      bus_rsp_link = result_unpack(bus_rsp_i.rdata[access_addr_q[1:0]*PairW+:PairW]);
    end else begin
      bus_rsp_link = bank_unpack(bus_rsp_i.rdata[access_addr_q[3:0]*UnitW+:UnitW]);
    end
  end

  // FREE RANGE DECODE
  logic [MemIdxW-1:0] free_mem;
  logic [CursorW-1:0] free_cursor;
  logic [CursorW-1:0] free_left;
  logic               free_legal;

  always_comb begin
    if (free_req_i.mem == MEM_RESULT) begin
      free_mem    = ResultMem;
      free_cursor = CursorW'(free_req_i.addr >> 1);
      free_left   = (CursorW'(free_req_i.size) + CursorW'(1)) >> 1;
    end else begin
      free_mem    = MemIdxW'(free_req_i.stage);
      free_cursor = CursorW'(free_req_i.addr);
      free_left   = CursorW'(free_req_i.size);
    end
    free_legal = (free_req_i.size != '0)
              && (free_req_i.mem != MEM_ROOT)
              && (free_req_i.mem != MEM_BANK || 32'(free_req_i.stage) < NumStages);
  end

  // RANGE QUEUE
  pys_lpm_alloc_range #(
    .RangeSlots(RangeSlots)
  ) u_range (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (range_push),
    .push_mem_i     (range_push_mem),
    .push_cursor_i  (range_push_cursor),
    .push_left_i    (range_push_left),
    .advance_i      (range_advance),
    .advance_order_i(block_order_q),
    .busy_o         (range_busy),
    .room_o         (range_room),
    .head_mem_o     (range_head_mem),
    .head_addr_o    (range_head_addr),
    .head_order_o   (range_head_order)
  );

  // SEQUENCER
  logic  [NumOrders-1:0] pick_mask;
  logic  [   OrderW-1:0] pick_order;
  link_t                 new_link;

  always_comb begin
    state_d           = state_q;
    return_d          = return_q;
    mem_d             = mem_q;
    op_alloc_d        = op_alloc_q;
    init_d            = init_q;
    access_write_d    = access_write_q;
    access_addr_d     = access_addr_q;
    access_link_d     = access_link_q;
    read_link_d       = read_link_q;
    hb_op_d           = hb_op_q;
    hb_addr_d         = hb_addr_q;
    hb_bit_d          = hb_bit_q;
    block_addr_d      = block_addr_q;
    block_order_d     = block_order_q;
    unlink_addr_d     = unlink_addr_q;
    unlink_link_d     = unlink_link_q;
    park_valid_d      = park_valid_q;
    park_push_d       = park_push_q;
    park_mem_d        = park_mem_q;
    park_addr_d       = park_addr_q;
    park_order_d      = park_order_q;
    preempt           = 1'b0;
    refill_d          = refill_q;
    refill_slot_d     = refill_slot_q;
    giveback_d        = giveback_q;
    retry_d           = retry_q;
    place_retry       = 1'b0;
    ready_take        = 1'b0;
    ready_take_mem    = mem_q;
    ready_take_slot   = ready_hit_slot;
    ready_fill        = 1'b0;
    need_order_d      = need_order_q;
    need_d            = need_q;
    alloc_base_d      = alloc_base_q;
    range_push        = 1'b0;
    range_push_mem    = free_mem;
    range_push_cursor = free_cursor;
    range_push_left   = free_left;
    range_advance     = 1'b0;

    alloc_ready_o     = 1'b0;
    alloc_rsp_valid_o = 1'b0;
    alloc_rsp_o       = '0;
    free_ready_o      = 1'b0;
    place_start       = 1'b0;
    head_write        = 1'b0;
    head_write_order  = unlink_link_q.order;
    head_write_valid  = unlink_link_q.next_valid;
    head_write_addr   = unlink_link_q.next;
    count_add         = 1'b0;
    count_sub         = 1'b0;
    count_order       = block_order_q;

    pick_mask         = head_valid_q[mem_q] & ({NumOrders{1'b1}} << need_order_q);
    pick_order        = lowest_one(pick_mask);
    new_link          = '0;

    unique case (state_q)
      // RESET
      StInit: begin
        if (32'(init_q) < InitWrites) begin
          new_link.order = TopOrder;
          access_write_d = 1'b1;
          if (32'(init_q) < NumStages) begin
            mem_d         = MemIdxW'(init_q);
            access_addr_d = '0;
          end else begin
            // The result memory starts as one list of top-order blocks
            mem_d               = ResultMem;
            access_addr_d       = BlockAddrW'(32'(init_q) - NumStages) << ResultMaxOrder;
            new_link.prev_valid = (32'(init_q) != NumStages);
            new_link.prev       = access_addr_d - (BlockAddrW'(1) << ResultMaxOrder);
            new_link.next_valid = (32'(init_q) != InitWrites - 1);
            new_link.next       = access_addr_d + (BlockAddrW'(1) << ResultMaxOrder);
          end
          access_link_d = new_link;
          init_d        = init_q + 1'b1;
          return_d      = StInit;
          state_d       = StBusReq;
        end else if (sweep_done) begin
          state_d = StIdle;
        end
      end

      // DISPATCH
      // An allocation needs a free slot for its tail
      StIdle: begin
        alloc_ready_o = range_room;
        free_ready_o = !(alloc_valid_i && range_room) && !range_busy && !park_valid_q && !want_valid;
        if (alloc_valid_i && range_room) begin
          op_alloc_d  = 1'b1;
          refill_d    = 1'b0;
          retry_d     = 1'b0;
          place_start = 1'b1;
          state_d     = StPlace;
        end else if (park_valid_q) begin
          mem_d         = park_mem_q;
          block_addr_d  = park_addr_q;
          block_order_d = park_order_q;
          op_alloc_d    = 1'b0;
          park_valid_d  = 1'b0;
          state_d       = park_push_q ? StPush : StMerge;
        end else if (range_busy) begin
          mem_d      = range_head_mem;
          op_alloc_d = 1'b0;
          state_d    = StFreeBlock;
        end else if (want_valid) begin
          state_d = StRefill;
        end else if (free_valid_i) begin
          range_push = free_legal;
        end
      end

      // BUS ACCESS
      StBusReq: begin
        if (bus_req_ready_i) begin
          state_d = StBusRsp;
        end
      end

      StBusRsp: begin
        if (bus_rsp_take) begin
          read_link_d = bus_rsp_link;
          state_d     = return_q;
        end
      end

      // FREE-HEAD BIT
      StHbRead: begin
        state_d = StHbModify;
      end

      StHbModify: begin
        hb_bit_d = hb_value;
        state_d  = return_q;
      end

      // ALLOCATION
      StPlace: begin
        if (place_done) begin
          if (place_ok) begin
            mem_d        = place_mem;
            need_order_d = place_order;
            need_d       = place_need;
            state_d      = StAllocPick;
          end else if (place_legal && !retry_q && giveback_valid) begin
            giveback_d = 1'b1;
            state_d    = StGiveBack;
          end else begin
            alloc_rsp_valid_o = 1'b1;
            state_d           = StIdle;
          end
        end
      end

      // A refused request first frees the ready blocks of its candidates and is placed once more
      StGiveBack: begin
        if (giveback_valid) begin
          ready_take      = 1'b1;
          ready_take_mem  = giveback_mem;
          ready_take_slot = giveback_slot;
          mem_d           = giveback_mem;
          block_addr_d    = giveback_addr;
          block_order_d   = giveback_order;
          op_alloc_d      = 1'b0;
          state_d         = StMerge;
        end else begin
          giveback_d  = 1'b0;
          retry_d     = 1'b1;
          op_alloc_d  = 1'b1;
          place_retry = 1'b1;
          place_start = 1'b1;
          state_d     = StPlace;
        end
      end

      // REFILL
      // The registered choice is one cycle old, so it is checked again here
      StRefill: begin
        if (want_still && range_room) begin
          mem_d         = want_mem;
          need_order_d  = want_order;
          need_d        = AllocSizeW'(1) << want_order;
          refill_d      = 1'b1;
          refill_slot_d = want_slot;
          op_alloc_d    = 1'b1;
          state_d       = StAllocPick;
        end else begin
          state_d = StIdle;
        end
      end

      StAllocPick: begin
        if (ready_hit && !refill_q) begin
          alloc_rsp_valid_o = 1'b1;
          alloc_rsp_o.ok    = 1'b1;
          if (mem_q == ResultMem) begin
            alloc_rsp_o.addr = AllocAddrW'({ready_hit_addr, 1'b0});
          end else begin
            alloc_rsp_o.stage = StageW'(mem_q);
            alloc_rsp_o.addr  = AllocAddrW'(ready_hit_addr);
          end
          ready_take        = 1'b1;
          range_push        = (CursorW'(need_q) != (CursorW'(1) << ready_hit_order));
          range_push_mem    = mem_q;
          range_push_cursor = CursorW'(ready_hit_addr) + CursorW'(need_q);
          range_push_left   = (CursorW'(1) << ready_hit_order) - CursorW'(need_q);
          state_d           = StIdle;
        end else begin
          alloc_base_d   = head_addr_q[mem_q][pick_order];
          block_order_d  = pick_order;
          access_write_d = 1'b0;
          access_addr_d  = head_addr_q[mem_q][pick_order];
          return_d       = StAllocPop;
          state_d        = StBusReq;
        end
      end

      // Answer as soon as the head is read, the rest only touches free space
      StAllocPop: begin
        alloc_rsp_valid_o = !refill_q;
        ready_fill        = refill_q;
        alloc_rsp_o.ok    = 1'b1;
        if (mem_q == ResultMem) begin
          alloc_rsp_o.addr = AllocAddrW'({alloc_base_q, 1'b0});
        end else begin
          alloc_rsp_o.stage = StageW'(mem_q);
          alloc_rsp_o.addr  = AllocAddrW'(alloc_base_q);
        end
        range_push        = (CursorW'(need_q) != (CursorW'(1) << block_order_q));
        range_push_mem    = mem_q;
        range_push_cursor = CursorW'(alloc_base_q) + CursorW'(need_q);
        range_push_left   = (CursorW'(1) << block_order_q) - CursorW'(need_q);
        unlink_addr_d     = alloc_base_q;
        unlink_link_d     = read_link_q;
        state_d           = StUnlink;
      end

      // FREE
      StFreeBlock: begin
        block_addr_d  = range_head_addr;
        block_order_d = range_head_order;
        state_d       = StFreeAdvance;
      end

      StFreeAdvance: begin
        range_advance = 1'b1;
        state_d       = StMerge;
      end

      // A free steps aside between merges, so an allocation waits for one step at most
      StMerge: begin
        alloc_ready_o = range_room && !giveback_q;
        if (alloc_valid_i && range_room && !giveback_q) begin
          preempt     = 1'b1;
          park_push_d = 1'b0;
        end else if (block_order_q == TopOrder) begin
          state_d = StPush;
        end else begin
          hb_op_d   = HbTest;
          hb_addr_d = block_addr_q ^ (BlockAddrW'(1) << block_order_q);
          return_d  = StMergeTest;
          state_d   = StHbRead;
        end
      end

      StMergeTest: begin
        if (hb_bit_q) begin
          access_write_d = 1'b0;
          access_addr_d  = hb_addr_q;
          return_d       = StMergeCheck;
          state_d        = StBusReq;
        end else begin
          state_d = StPush;
        end
      end

      // A set head bit alone is not enough, the buddy must be free at this order
      StMergeCheck: begin
        if (read_link_q.order == block_order_q) begin
          unlink_addr_d = access_addr_q;
          unlink_link_d = read_link_q;
          state_d       = StUnlink;
        end else begin
          state_d = StPush;
        end
      end

      // UNLINK A FREE BLOCK
      StUnlink: begin
        if (unlink_link_q.prev_valid) begin
          access_write_d = 1'b0;
          access_addr_d  = unlink_link_q.prev;
          return_d       = StUnlinkPrev;
          state_d        = StBusReq;
        end else begin
          head_write = 1'b1;
          state_d    = StUnlinkNext;
        end
      end

      StUnlinkPrev: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.next_valid = unlink_link_q.next_valid;
        access_link_d.next       = unlink_link_q.next;
        return_d                 = StUnlinkNext;
        state_d                  = StBusReq;
      end

      StUnlinkNext: begin
        if (unlink_link_q.next_valid) begin
          access_write_d = 1'b0;
          access_addr_d  = unlink_link_q.next;
          return_d       = StUnlinkNextWrite;
          state_d        = StBusReq;
        end else begin
          state_d = StUnlinkHb;
        end
      end

      StUnlinkNextWrite: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.prev_valid = unlink_link_q.prev_valid;
        access_link_d.prev       = unlink_link_q.prev;
        return_d                 = StUnlinkHb;
        state_d                  = StBusReq;
      end

      StUnlinkHb: begin
        hb_op_d   = HbClear;
        hb_addr_d = unlink_addr_q;
        return_d  = StUnlinkDone;
        state_d   = StHbRead;
      end

      StUnlinkDone: begin
        count_sub   = 1'b1;
        count_order = unlink_link_q.order;
        if (op_alloc_q) begin
          refill_d = 1'b0;
          state_d  = StIdle;
        end else begin
          block_addr_d  = block_addr_q & ~(BlockAddrW'(1) << block_order_q);
          block_order_d = block_order_q + 1'b1;
          state_d       = StMerge;
        end
      end

      // PUSH A FREE BLOCK
      StPush: begin
        alloc_ready_o = range_room && !giveback_q;
        if (alloc_valid_i && range_room && !giveback_q) begin
          preempt     = 1'b1;
          park_push_d = 1'b1;
        end else if (head_valid_q[mem_q][block_order_q]) begin
          access_write_d = 1'b0;
          access_addr_d  = head_addr_q[mem_q][block_order_q];
          return_d       = StPushLink;
          state_d        = StBusReq;
        end else begin
          state_d = StPushWrite;
        end
      end

      StPushLink: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.prev_valid = 1'b1;
        access_link_d.prev       = block_addr_q;
        return_d                 = StPushWrite;
        state_d                  = StBusReq;
      end

      StPushWrite: begin
        new_link.order      = block_order_q;
        new_link.next_valid = head_valid_q[mem_q][block_order_q];
        new_link.next       = head_addr_q[mem_q][block_order_q];
        access_write_d      = 1'b1;
        access_addr_d       = block_addr_q;
        access_link_d       = new_link;
        return_d            = StPushHb;
        state_d             = StBusReq;
      end

      StPushHb: begin
        hb_op_d   = HbSet;
        hb_addr_d = block_addr_q;
        return_d  = StPushDone;
        state_d   = StHbRead;
      end

      StPushDone: begin
        head_write       = 1'b1;
        head_write_order = block_order_q;
        head_write_valid = 1'b1;
        head_write_addr  = block_addr_q;
        count_add        = 1'b1;
        state_d          = giveback_q ? StGiveBack : StIdle;
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    if (preempt) begin
      refill_d     = 1'b0;
      retry_d      = 1'b0;
      park_valid_d = 1'b1;
      park_mem_d   = mem_q;
      park_addr_d  = block_addr_q;
      park_order_d = block_order_q;
      op_alloc_d   = 1'b1;
      place_start  = 1'b1;
      state_d      = StPlace;
    end
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StInit;
      return_q     <= StInit;
      init_q       <= '0;
      op_alloc_q   <= 1'b0;
      park_valid_q <= 1'b0;
      refill_q     <= 1'b0;
      giveback_q   <= 1'b0;
      retry_q      <= 1'b0;
      for (int unsigned m = 0; m < NumMems; m++) begin
        head_valid_q[m] <= '0;
        head_valid_q[m][BankMaxOrder] <= 1'b1;
        head_addr_q[m] <= '0;
        count_q[m] <= (m == NumMems - 1) ? CountW'(ResultPairs) : CountW'(BankUnits);
        big_q[m] <= (m == NumMems - 1) ? CountW'(ResultPairs) : CountW'(BankUnits);
      end
      count_pending_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      return_q     <= return_d;
      init_q       <= init_d;
      op_alloc_q   <= op_alloc_d;
      park_valid_q <= park_valid_d;
      refill_q     <= refill_d;
      giveback_q   <= giveback_d;
      retry_q      <= retry_d;

      if (head_write) begin
        head_valid_q[mem_q][head_write_order] <= head_write_valid;
        head_addr_q[mem_q][head_write_order]  <= head_write_addr;
      end

      // Applied a cycle late to keep the order decode apart from the add
      count_pending_q <= count_add || count_sub;
      if (count_pending_q) begin
        if (count_up_q) begin
          count_q[count_mem_q] <= count_q[count_mem_q] + count_step_q;
        end else begin
          count_q[count_mem_q] <= count_q[count_mem_q] - count_step_q;
        end
        if (count_big_q && count_up_q) begin
          big_q[count_mem_q] <= big_q[count_mem_q] + count_step_q;
        end else if (count_big_q) begin
          big_q[count_mem_q] <= big_q[count_mem_q] - count_step_q;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    count_up_q <= count_add;
    count_mem_q <= mem_q;
    count_step_q <= CountW'(1) << count_order;
    count_big_q <= (count_order >= ((mem_q == ResultMem) ? OrderW'(ResultReserveOrder) : OrderW'(BankReserveOrder)));
    mem_q <= mem_d;
    access_write_q <= access_write_d;
    access_addr_q <= access_addr_d;
    access_link_q <= access_link_d;
    read_link_q <= read_link_d;
    hb_op_q <= hb_op_d;
    hb_addr_q <= hb_addr_d;
    hb_bit_q <= hb_bit_d;
    block_addr_q <= block_addr_d;
    block_order_q <= block_order_d;
    unlink_addr_q <= unlink_addr_d;
    unlink_link_q <= unlink_link_d;
    park_push_q <= park_push_d;
    refill_slot_q <= refill_slot_d;
    if (alloc_valid_i && alloc_ready_o) begin
      alloc_req_q <= alloc_req_i;
    end
    park_mem_q   <= park_mem_d;
    park_addr_q  <= park_addr_d;
    park_order_q <= park_order_d;
    need_order_q <= need_order_d;
    need_q       <= need_d;
    alloc_base_q <= alloc_base_d;
  end

  assign sweep_done_o = sweep_done && (state_q != StInit);

  // The queue has already acted on deferred, and writes need no data back
  logic unused_inputs;
  assign unused_inputs = ^{free_req_i.deferred, bus_rsp_i.write};
  assign quiet_o = (state_q == StIdle) && !range_busy && !park_valid_q && !count_pending_q && !want_any;
  assign free_count_o = count_q;

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // Units, or pairs for the result memory, in waiting ranges, ready blocks and the block in progress
  function automatic int unsigned held(input int unsigned memory);
    int unsigned total;
    total = u_ready.held(memory);
    total += u_range.held(memory);
    if (!op_alloc_q && !(state_q inside {StIdle, StInit, StRefill, StGiveBack}) && 32'(mem_q) == memory) begin
      total += 32'd1 << block_order_q;
    end
    if (park_valid_q && 32'(park_mem_q) == memory) begin
      total += 32'd1 << park_order_q;
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(bus_req_stable_a, bus_req_valid_o && !bus_req_ready_i |=> bus_req_valid_o && $stable
                                (bus_req_o), clk_i, rst_ni)
  `PYS_ASSERT(bus_rsp_expected_a,
              bus_rsp_valid_i && bus_rsp_i.src == UpdSrcAlloc |-> state_q == StBusRsp, clk_i,
              rst_ni)
  `PYS_ASSERT(bus_rsp_awaited_a, bus_req_valid_o && bus_req_ready_i |=> state_q == StBusRsp, clk_i,
              rst_ni)
  `PYS_ASSERT(pick_exists_a,
              state_q == StAllocPick && !(ready_hit && !refill_q) |-> pick_mask != '0, clk_i,
              rst_ni)
  `PYS_ASSERT(
      popped_is_head_a,
      state_q == StAllocPop |-> !read_link_q.prev_valid && read_link_q.order == block_order_q,
      clk_i, rst_ni)
  `PYS_ASSERT(
      push_head_order_a,
      state_q == StPushLink |-> read_link_q.order == block_order_q && !read_link_q.prev_valid,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_prev_a,
      state_q == StUnlinkPrev |-> read_link_q.order == unlink_link_q.order && read_link_q.next_valid && read_link_q.next == unlink_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_next_a,
      state_q == StUnlinkNextWrite |-> read_link_q.order == unlink_link_q.order && read_link_q.prev_valid && read_link_q.prev == unlink_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_head_a,
      state_q == StUnlink && !unlink_link_q.prev_valid |-> head_valid_q[mem_q][unlink_link_q.order] && head_addr_q[mem_q][unlink_link_q.order] == unlink_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(set_was_clear_a, state_q == StHbModify && hb_op_q == HbSet |-> !hb_value, clk_i,
              rst_ni)
  `PYS_ASSERT(clear_was_set_a, state_q == StHbModify && hb_op_q == HbClear |-> hb_value, clk_i,
              rst_ni)
  `PYS_ASSERT(block_aligned_a,
              state_q == StPush |-> (32'(block_addr_q) & ((32'd1 << block_order_q) - 1)) == 0,
              clk_i, rst_ni)
  `PYS_ASSERT(count_no_wrap_a,
              count_pending_q && !count_up_q |-> count_q[count_mem_q] >= count_step_q, clk_i,
              rst_ni)
  `PYS_ASSERT(big_within_count_a, big_q[count_mem_q] <= count_q[count_mem_q], clk_i, rst_ni)
  `PYS_ASSERT(count_spacing_a, count_add || count_sub |-> !count_pending_q, clk_i, rst_ni)
  `PYS_ASSERT(result_free_even_a,
              free_valid_i && free_ready_o && free_req_i.mem == MEM_RESULT |-> !free_req_i.addr[0],
              clk_i, rst_ni)
  `PYS_ASSERT(
      free_in_range_a,
      free_valid_i && free_ready_o && free_legal |-> 32'(free_cursor) + 32'(free_left) <= ((free_mem == ResultMem) ? ResultPairs : BankUnits),
      clk_i, rst_ni)
  `PYS_ASSERT(
      free_bank_known_a,
      free_valid_i && free_ready_o && free_req_i.mem == MEM_BANK |-> 32'(free_req_i.stage) < NumStages,
      clk_i, rst_ni)
  `PYS_ASSERT(range_push_room_a, range_push |-> range_room, clk_i, rst_ni)
  `PYS_ASSERT(alloc_rsp_known_a, alloc_rsp_valid_o |-> !$isunknown(alloc_rsp_o), clk_i, rst_ni)
  `PYS_ASSERT(state_known_a, !$isunknown(state_q), clk_i, rst_ni)
  `PYS_ASSERT(park_once_a, preempt |-> !park_valid_q, clk_i, rst_ni)
  `PYS_ASSERT(park_alloc_only_a, park_valid_q && !giveback_q |-> op_alloc_q || state_q == StIdle,
              clk_i, rst_ni)
  `PYS_ASSERT(giveback_closed_a, giveback_q |-> !alloc_ready_o, clk_i, rst_ni)
  `PYS_ASSERT(refill_room_a, ready_fill |-> range_room, clk_i, rst_ni)
  `PYS_COVER(ready_hit_c, state_q == StAllocPick && ready_hit && !refill_q, clk_i, rst_ni)
  `PYS_COVER(giveback_c, state_q == StGiveBack && giveback_valid, clk_i, rst_ni)
  `PYS_COVER(retry_ok_c, alloc_rsp_valid_o && alloc_rsp_o.ok && retry_q, clk_i, rst_ni)
  `PYS_COVER(preempt_merge_c, preempt && state_q == StMerge, clk_i, rst_ni)
  `PYS_COVER(preempt_push_c, preempt && state_q == StPush, clk_i, rst_ni)
  `PYS_COVER(range_full_c, state_q == StIdle && !range_room, clk_i, rst_ni)
  `PYS_COVER(alloc_refused_c, alloc_rsp_valid_o && !alloc_rsp_o.ok, clk_i, rst_ni)
  `PYS_COVER(merge_refused_c, state_q == StMergeCheck && read_link_q.order != block_order_q, clk_i,
             rst_ni)

endmodule
