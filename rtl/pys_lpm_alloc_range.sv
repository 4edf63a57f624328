// Ranges waiting to be cut into blocks and put on the free lists.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_range
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = NumStages + 1,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned BlockAddrW = ResultPairW,
  localparam int unsigned CursorW = BlockAddrW + 2,
  parameter int unsigned RangeSlots = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // NEW RANGE
  input logic               push_i,
  input logic [MemIdxW-1:0] push_mem_i,
  input logic [CursorW-1:0] push_cursor_i,
  input logic [CursorW-1:0] push_left_i,

  // OLDEST RANGE
  input  logic                  advance_i,        // its first block has been taken
  input  logic [    OrderW-1:0] advance_order_i,
  output logic                  busy_o,
  output logic                  room_o,
  output logic [   MemIdxW-1:0] head_mem_o,
  output logic [BlockAddrW-1:0] head_addr_o,
  output logic [    OrderW-1:0] head_order_o      // largest aligned block that fits
);

  localparam int unsigned RangeSlotW = $clog2(RangeSlots);
  localparam logic [OrderW-1:0] TopOrder = OrderW'(BankMaxOrder);

  logic [  RangeSlotW:0]              count_q;
  logic [RangeSlotW-1:0]              head_q;
  logic [RangeSlotW-1:0]              tail_q;
  logic [RangeSlots-1:0][MemIdxW-1:0] mem_q;
  logic [RangeSlots-1:0][CursorW-1:0] cursor_q;
  logic [RangeSlots-1:0][CursorW-1:0] left_q;
  logic [   CursorW-1:0]              next_cursor;
  logic [   CursorW-1:0]              next_left;
  logic [    OrderW-1:0]              align_order;
  logic [    OrderW-1:0]              fit_order;

  assign busy_o      = (count_q != '0);
  assign room_o      = (32'(count_q) < RangeSlots);
  assign head_mem_o  = mem_q[head_q];
  assign head_addr_o = BlockAddrW'(cursor_q[head_q]);
  assign next_cursor = cursor_q[head_q] + (CursorW'(1) << advance_order_i);
  assign next_left   = left_q[head_q] - (CursorW'(1) << advance_order_i);

  // HEAD BLOCK
  always_comb begin
    align_order = TopOrder;
    for (int k = BankMaxOrder - 1; k >= 0; k--) begin
      if (cursor_q[head_q][k]) begin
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
      if (advance_i && next_left == '0) begin
        head_q <= head_q + 1'b1;
      end
      if (push_i && !(advance_i && next_left == '0)) begin
        count_q <= count_q + 1'b1;
      end else if (!push_i && advance_i && next_left == '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // SLOTS
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[tail_q]    <= push_mem_i;
      cursor_q[tail_q] <= push_cursor_i;
      left_q[tail_q]   <= push_left_i;
    end
    if (advance_i) begin
      cursor_q[head_q] <= next_cursor;
      left_q[head_q]   <= next_left;
    end
  end

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // Units, or pairs for the result memory, still waiting in the slots
  function automatic int unsigned held(input int unsigned memory);
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < RangeSlots; i++) begin
      if (i < 32'(count_q) && 32'(mem_q[RangeSlotW'(32'(head_q)+i)]) == memory) begin
        total += 32'(left_q[RangeSlotW'(32'(head_q)+i)]);
      end
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(push_room_a, push_i |-> room_o, clk_i, rst_ni)
  `PYS_ASSERT(push_not_empty_a, push_i |-> push_left_i != '0, clk_i, rst_ni)
  `PYS_ASSERT(advance_busy_a,
              advance_i |-> busy_o && left_q[head_q] >= (CursorW'(1) << advance_order_i), clk_i,
              rst_ni)
  `PYS_ASSERT(count_range_a, 32'(count_q) <= RangeSlots, clk_i, rst_ni)
  `PYS_COVER(full_c, !room_o, clk_i, rst_ni)

endmodule
