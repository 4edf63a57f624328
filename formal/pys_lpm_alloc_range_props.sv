// Formal wrapper of the range queue of one memory, with a count of the units it holds.
module pys_lpm_alloc_range_props
  import pys_lpm_pkg::*;
#(
  localparam int unsigned CursorW = ResultPairW + 2,
  localparam int unsigned UnitsW = CursorW + 3
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               push_i,
  input logic [CursorW-1:0] push_end_i,
  input logic [CursorW-1:0] push_left_i,
  input logic               take_i,
  input logic               take_head_i,  // take the whole head block, otherwise 2^take_order_i
  input logic [ OrderW-1:0] take_order_i
);

  logic                   busy;
  logic                   room;
  logic                   room2;
  logic [    CursorW-1:0] head_end;
  logic [    CursorW-1:0] head_left;
  logic [ResultPairW-1:0] head_addr;
  logic [     OrderW-1:0] head_order;
  logic [    CursorW-1:0] take_size;

  // The sequencer takes a whole head block or absorbs a buddy, a power of two either way
  assign take_size = CursorW'(1) << (take_head_i ? head_order : take_order_i);

  pys_lpm_alloc_range #(
    .RangeSlots(4)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .push_end_i  (push_end_i),
    .push_left_i (push_left_i),
    .take_i      (take_i),
    .take_size_i (take_size),
    .access_i    (1'b0),
    .busy_o      (busy),
    .room_o      (room),
    .room2_o     (room2),
    .head_end_o  (head_end),
    .head_left_o (head_left),
    .head_addr_o (head_addr),
    .head_order_o(head_order)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // SEQUENCER RULES
  // A range is not empty and lies in the first 64 units, which keeps the adders
  // small enough to search. Units leave the high end of the oldest range, never
  // more than it holds.
  localparam logic [CursorW-1:0] ProofUnits = CursorW'(64);

  always_comb begin
    assume (!push_i || (room && push_left_i != '0 && push_left_i <= push_end_i
                        && push_end_i <= ProofUnits));
    assume (!take_i || (busy && take_size <= head_left));
  end

  // SCOREBOARD
  // Units pushed less units taken equals the units the queue holds.
  logic [UnitsW-1:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (push_i ? UnitsW'(push_left_i) : '0) - (take_i ? UnitsW'(take_size) : '0);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      empty_a: assert (busy == (held_q != '0));
      head_held_a: assert (!busy || UnitsW'(head_left) <= held_q);
      head_block_fits_a: assert (!busy || (CursorW'(1) << head_order) <= head_left);
      head_block_aligned_a: assert (!busy || (head_end & ((CursorW'(1) << head_order) - 1'b1)) == '0);
      head_block_ends_a: assert (!busy || CursorW'(head_addr) + (CursorW'(1) << head_order)
                                 == head_end);
      head_within_range_a: assert (!busy || head_left <= head_end);
      room_a: assert (!room2 || room);
    end
  end

endmodule
