// Ranges of one memory waiting to be cut into blocks and put on its free lists.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_range
  import pys_lpm_pkg::*;
#(
  localparam int unsigned BlockAddrW = ResultPairW,
  localparam int unsigned CursorW = BlockAddrW + 2,
  parameter int unsigned RangeSlots = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // NEW RANGE
  input logic               push_i,
  input logic [CursorW-1:0] push_end_i,  // first unit past the range
  input logic [CursorW-1:0] push_left_i,

  // OLDEST RANGE
  input  logic                  take_i,       // units leave its high end
  input  logic [   CursorW-1:0] take_size_i,
  input  logic                  access_i,     // a port access spent on the ranges
  output logic                  busy_o,
  output logic                  room_o,       // one free slot
  output logic                  room2_o,      // two free slots
  output logic [   CursorW-1:0] head_end_o,
  output logic [   CursorW-1:0] head_left_o,
  output logic [BlockAddrW-1:0] head_addr_o,
  output logic [    OrderW-1:0] head_order_o  // largest aligned block ending at head_end_o
);

  localparam int unsigned RangeSlotW = $clog2(RangeSlots);
  // A range of up to 30 blocks with up to 60 merges
  localparam int unsigned AccessLimit = 420;
  localparam logic [OrderW-1:0] TopOrder = OrderW'(BankMaxOrder);

  logic [  RangeSlotW:0]              count_q;
  logic [RangeSlotW-1:0]              head_q;
  logic [RangeSlotW-1:0]              tail_q;
  logic [RangeSlots-1:0][CursorW-1:0] end_q;
  logic [RangeSlots-1:0][CursorW-1:0] left_q;
  logic [   CursorW-1:0]              next_end;
  logic [   CursorW-1:0]              next_left;
  logic                               head_done;
  logic [    OrderW-1:0]              align_order;
  logic [    OrderW-1:0]              fit_order;

  assign busy_o      = (count_q != '0);
  assign room_o      = (32'(count_q) < RangeSlots);
  assign room2_o     = (32'(count_q) + 1 < RangeSlots);
  assign head_end_o  = end_q[head_q];
  assign head_left_o = left_q[head_q];
  assign next_end    = end_q[head_q] - take_size_i;
  assign next_left   = left_q[head_q] - take_size_i;
  assign head_done   = take_i && (next_left == '0);

  // HEAD BLOCK
  always_comb begin
    align_order = TopOrder;
    for (int k = BankMaxOrder - 1; k >= 0; k--) begin
      if (end_q[head_q][k]) begin
        align_order = OrderW'(k);
      end
    end
    fit_order = '0;
    for (int k = 1; k <= BankMaxOrder; k++) begin
      if ((left_q[head_q] >> k) != '0) begin
        fit_order = OrderW'(k);
      end
    end
    head_order_o = (align_order < fit_order) ? align_order : fit_order;
    head_addr_o  = BlockAddrW'(end_q[head_q] - (CursorW'(1) << head_order_o));
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_done) begin
        head_q <= head_q + 1'b1;
      end
      if (push_i && !head_done) begin
        count_q <= count_q + 1'b1;
      end else if (!push_i && head_done) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // SLOTS
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      end_q[tail_q]  <= push_end_i;
      left_q[tail_q] <= push_left_i;
    end
    if (take_i) begin
      end_q[head_q]  <= next_end;
      left_q[head_q] <= next_left;
    end
  end

  // PROGRESS
  // Accesses spent while the oldest range is at the head of the queue
  logic [$clog2(AccessLimit+1)-1:0] accesses_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accesses_q <= '0;
    end else if (!busy_o || head_done) begin
      accesses_q <= '0;
    end else if (access_i && 32'(accesses_q) < AccessLimit) begin
      accesses_q <= accesses_q + 1'b1;
    end
  end

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // Units, or pairs for the result memory, still waiting in the slots
  function automatic int unsigned held();
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < RangeSlots; i++) begin
      if (i < 32'(count_q)) begin
        total += 32'(left_q[RangeSlotW'(32'(head_q)+i)]);
      end
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(push_room_a, push_i |-> room_o, clk_i, rst_ni)
  `PYS_ASSERT(push_not_empty_a, push_i |-> push_left_i != '0 && push_end_i >= push_left_i, clk_i,
              rst_ni)
  `PYS_ASSERT(take_busy_a, take_i |-> busy_o && left_q[head_q] >= take_size_i, clk_i, rst_ni)
  `PYS_ASSERT(count_range_a, 32'(count_q) <= RangeSlots, clk_i, rst_ni)
  `PYS_ASSERT(progress_a, 32'(accesses_q) < AccessLimit, clk_i, rst_ni)
  `PYS_COVER(full_c, !room_o, clk_i, rst_ni)

endmodule
