// Ready blocks of the common orders, held on chip for one memory.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_ready
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned BlockAddrW = ResultPairW,
  parameter int unsigned ReadySlots = 3,
  localparam int unsigned SlotW = $clog2(ReadySlots),
  parameter int unsigned ReserveOrder = 10
) (
  input logic clk_i,
  input logic rst_ni,

  // RESERVE
  input logic cut_i,     // an answer cut into the reserve
  input logic pending_i,

  // LOOKUP
  input  logic [    OrderW-1:0] order_i,
  output logic                  hit_o,
  output logic [     SlotW-1:0] hit_slot_o,
  output logic [BlockAddrW-1:0] hit_addr_o,
  output logic [    OrderW-1:0] hit_order_o,

  // CHANGES
  input logic                  take_i,
  input logic [     SlotW-1:0] take_slot_i,
  input logic                  fill_i,
  input logic [     SlotW-1:0] fill_slot_i,
  input logic [BlockAddrW-1:0] fill_addr_i,

  // FREE SPACE
  input  logic [NumOrders-1:0] head_valid_i,
  input  logic [   CountW-1:0] free_count_i,
  input  logic [   CountW-1:0] big_count_i,
  output logic [NumOrders-1:0] order_ready_o,

  // REFILL
  output logic              want_any_o,
  output logic              want_valid_o,  // one cycle behind want_any_o
  output logic [ SlotW-1:0] want_slot_o,
  output logic [OrderW-1:0] want_order_o,
  output logic              want_still_o,  // want_slot_o still wants

  // GIVEBACK
  output logic                  held_o,
  output logic [     SlotW-1:0] give_slot_o,
  output logic [BlockAddrW-1:0] give_addr_o,
  output logic [    OrderW-1:0] give_order_o
);

  // One block each for leaves, lists and bitmap nodes (2, 8 and 32 result entries)
  localparam logic [ReadySlots-1:0][OrderW-1:0] SlotOrder = {OrderW'(4), OrderW'(2), OrderW'(0)};

  if (ReadySlots != 3) begin : gen_slot_check
    $error("pys_lpm_alloc_ready holds exactly three orders");
  end

  // A memory with fewer free units or pairs is not refilled
  localparam logic [CountW-1:0] RefillFloor = CountW'(64);
  // A refill must not take the last block of the reserve order apart
  localparam logic [CountW-1:0] RefillBig = CountW'(2) << ReserveOrder;

  localparam logic [CountW-1:0] ReserveBlock = CountW'(1) << ReserveOrder;

  logic [ReadySlots-1:0]                 valid_q;
  logic [ReadySlots-1:0][BlockAddrW-1:0] addr_q;
  logic                                  reserve_out_q;

  // RESERVE OUT
  // The tail of a block cut from the reserve must stay free until the engine frees the copy in it,
  // so nothing is refilled until a free brings a block of the reserve order back. The count lags a
  // pop by two cycles, and the pop leaves less than one reserve block, so the flag cannot clear early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_out_q <= 1'b0;
    end else if (cut_i) begin
      reserve_out_q <= 1'b1;
    end else if (!pending_i && big_count_i >= ReserveBlock) begin
      reserve_out_q <= 1'b0;
    end
  end

  // LOOKUP
  // Smallest held order at or above the request
  always_comb begin
    hit_o      = 1'b0;
    hit_slot_o = '0;
    for (int s = ReadySlots - 1; s >= 0; s--) begin
      if (valid_q[s] && SlotOrder[s] >= order_i) begin
        hit_o      = 1'b1;
        hit_slot_o = SlotW'(s);
      end
    end
    hit_addr_o  = addr_q[hit_slot_o];
    hit_order_o = SlotOrder[hit_slot_o];
  end

  always_comb begin
    order_ready_o = '0;
    for (int unsigned s = 0; s < ReadySlots; s++) begin
      order_ready_o[SlotOrder[s]] = valid_q[s];
    end
  end

  // REFILL
  logic [ReadySlots-1:0] want;
  logic                  want_found;
  logic [     SlotW-1:0] want_slot;

  always_comb begin
    for (int unsigned s = 0; s < ReadySlots; s++) begin
      want[s] = !valid_q[s]
             && !reserve_out_q
             && (free_count_i >= RefillFloor)
             && ((head_valid_i & ({NumOrders{1'b1}} << SlotOrder[s])) != '0)
             && (((head_valid_i & ({NumOrders{1'b1}} << SlotOrder[s])
                                & ~({NumOrders{1'b1}} << ReserveOrder)) != '0)
                 || (big_count_i >= RefillBig));
    end
    want_found = 1'b0;
    want_slot  = '0;
    for (int s = ReadySlots - 1; s >= 0; s--) begin
      if (want[s]) begin
        want_found = 1'b1;
        want_slot  = SlotW'(s);
      end
    end
  end

  assign want_any_o   = want_found;
  assign want_order_o = SlotOrder[want_slot_o];
  assign want_still_o = want[want_slot_o];

  // GIVEBACK
  always_comb begin
    held_o      = 1'b0;
    give_slot_o = '0;
    for (int s = ReadySlots - 1; s >= 0; s--) begin
      if (valid_q[s]) begin
        held_o      = 1'b1;
        give_slot_o = SlotW'(s);
      end
    end
    give_addr_o  = addr_q[give_slot_o];
    give_order_o = SlotOrder[give_slot_o];
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      want_valid_o <= 1'b0;
      want_slot_o  <= '0;
    end else begin
      if (take_i) begin
        valid_q[take_slot_i] <= 1'b0;
      end
      if (fill_i) begin
        valid_q[fill_slot_i] <= 1'b1;
      end
      want_valid_o <= want_found;
      want_slot_o  <= want_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      addr_q[fill_slot_i] <= fill_addr_i;
    end
  end

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  function automatic void slot(input int unsigned index, output bit valid, output int unsigned addr,
                               output int unsigned order);
    valid = 1'b0;
    addr  = 0;
    order = 0;
    if (index < ReadySlots) begin
      valid = valid_q[index];
      addr  = 32'(addr_q[index]);
      order = 32'(SlotOrder[index]);
    end
  endfunction

  // Units, or pairs for the result memory, held in ready blocks
  function automatic int unsigned held();
    int unsigned total;
    total = 0;
    for (int unsigned s = 0; s < ReadySlots; s++) begin
      if (valid_q[s]) begin
        total += 32'd1 << SlotOrder[s];
      end
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(fill_empty_a, fill_i |-> !valid_q[fill_slot_i], clk_i, rst_ni)
  `PYS_ASSERT(take_full_a, take_i |-> valid_q[take_slot_i], clk_i, rst_ni)
  `PYS_ASSERT(not_both_a, !(take_i && fill_i), clk_i, rst_ni)
  `PYS_ASSERT(fill_aligned_a,
              fill_i |-> (32'(fill_addr_i) & ((32'd1 << SlotOrder[fill_slot_i]) - 1)) == 0, clk_i,
              rst_ni)
  `PYS_ASSERT(slot_known_a, !$isunknown(valid_q), clk_i, rst_ni)

endmodule
