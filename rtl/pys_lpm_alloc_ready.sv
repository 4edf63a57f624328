// Ready blocks of the common orders, held on chip for every memory.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_ready
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = NumStages + 1,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned BlockAddrW = ResultPairW,
  parameter int unsigned ReadySlots = 3,
  localparam int unsigned SlotW = $clog2(ReadySlots),
  parameter int unsigned BankReserveOrder = 10,
  parameter int unsigned ResultReserveOrder = 7
) (
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP
  input  logic [   MemIdxW-1:0] mem_i,
  input  logic [    OrderW-1:0] order_i,
  output logic                  hit_o,
  output logic [     SlotW-1:0] hit_slot_o,
  output logic [BlockAddrW-1:0] hit_addr_o,
  output logic [    OrderW-1:0] hit_order_o,

  // CHANGES
  input logic                  take_i,
  input logic [   MemIdxW-1:0] take_mem_i,
  input logic [     SlotW-1:0] take_slot_i,
  input logic                  fill_i,
  input logic [   MemIdxW-1:0] fill_mem_i,
  input logic [     SlotW-1:0] fill_slot_i,
  input logic [BlockAddrW-1:0] fill_addr_i,

  // FREE SPACE
  input  logic [NumMems-1:0][NumOrders-1:0] head_valid_i,
  input  logic [NumMems-1:0][   CountW-1:0] free_count_i,
  input  logic [NumMems-1:0][   CountW-1:0] big_count_i,
  output logic [NumMems-1:0][NumOrders-1:0] order_ready_o,

  // REFILL
  output logic               want_any_o,
  output logic               want_valid_o,  // one cycle behind want_any_o
  output logic [MemIdxW-1:0] want_mem_o,
  output logic [  SlotW-1:0] want_slot_o,
  output logic [ OrderW-1:0] want_order_o,
  output logic               want_still_o,  // want_mem_o and want_slot_o still want

  // GIVEBACK
  input  logic [   NumMems-1:0] giveback_mask_i,
  output logic                  giveback_valid_o,
  output logic [   MemIdxW-1:0] giveback_mem_o,
  output logic [     SlotW-1:0] giveback_slot_o,
  output logic [BlockAddrW-1:0] giveback_addr_o,
  output logic [    OrderW-1:0] giveback_order_o
);

  // One block each for leaves, lists and bitmap nodes (2, 8 and 32 result entries)
  localparam logic [ReadySlots-1:0][OrderW-1:0] SlotOrder = {OrderW'(4), OrderW'(2), OrderW'(0)};

  if (ReadySlots != 3) begin : gen_slot_check
    $error("pys_lpm_alloc_ready holds exactly three orders");
  end

  // A memory with fewer free units or pairs is not refilled
  localparam logic [CountW-1:0] RefillFloor = CountW'(64);

  logic [NumMems-1:0][ReadySlots-1:0]                 valid_q;
  logic [NumMems-1:0][ReadySlots-1:0][BlockAddrW-1:0] addr_q;

  // LOOKUP
  // Smallest held order at or above the request
  always_comb begin
    hit_o      = 1'b0;
    hit_slot_o = '0;
    for (int s = ReadySlots - 1; s >= 0; s--) begin
      if (valid_q[mem_i][s] && SlotOrder[s] >= order_i) begin
        hit_o      = 1'b1;
        hit_slot_o = SlotW'(s);
      end
    end
    hit_addr_o  = addr_q[mem_i][hit_slot_o];
    hit_order_o = SlotOrder[hit_slot_o];
  end

  always_comb begin
    for (int unsigned m = 0; m < NumMems; m++) begin
      order_ready_o[m] = '0;
      for (int unsigned s = 0; s < ReadySlots; s++) begin
        order_ready_o[m][SlotOrder[s]] = valid_q[m][s];
      end
    end
  end

  // REFILL
  logic [NumMems-1:0][ReadySlots-1:0] want;
  logic                               want_found;
  logic [MemIdxW-1:0]                 want_mem;
  logic [  SlotW-1:0]                 want_slot;

  // A refill must not take the last block of the reserve order apart
  logic [NumMems-1:0][    OrderW-1:0] reserve_order;
  logic [NumMems-1:0][    CountW-1:0] keep_big;

  always_comb begin
    for (int unsigned m = 0; m < NumMems; m++) begin
      reserve_order[m] = (m == NumMems - 1) ? OrderW'(ResultReserveOrder) : OrderW'(BankReserveOrder);
      keep_big[m] = CountW'(2) << reserve_order[m];
      for (int unsigned s = 0; s < ReadySlots; s++) begin
        want[m][s] = !valid_q[m][s]
                  && (free_count_i[m] >= RefillFloor)
                  && ((head_valid_i[m] & ({NumOrders{1'b1}} << SlotOrder[s])) != '0)
                  && (((head_valid_i[m] & ({NumOrders{1'b1}} << SlotOrder[s])
                                        & ~({NumOrders{1'b1}} << reserve_order[m])) != '0)
                      || (big_count_i[m] >= keep_big[m]));
      end
    end
    want_found = 1'b0;
    want_mem   = '0;
    want_slot  = '0;
    for (int m = NumMems - 1; m >= 0; m--) begin
      for (int s = ReadySlots - 1; s >= 0; s--) begin
        if (want[m][s]) begin
          want_found = 1'b1;
          want_mem   = MemIdxW'(m);
          want_slot  = SlotW'(s);
        end
      end
    end
  end

  assign want_any_o   = want_found;
  assign want_order_o = SlotOrder[want_slot_o];
  assign want_still_o = want[want_mem_o][want_slot_o];

  // GIVEBACK
  always_comb begin
    giveback_valid_o = 1'b0;
    giveback_mem_o   = '0;
    giveback_slot_o  = '0;
    for (int m = NumMems - 1; m >= 0; m--) begin
      for (int s = ReadySlots - 1; s >= 0; s--) begin
        if (giveback_mask_i[m] && valid_q[m][s]) begin
          giveback_valid_o = 1'b1;
          giveback_mem_o   = MemIdxW'(m);
          giveback_slot_o  = SlotW'(s);
        end
      end
    end
    giveback_addr_o  = addr_q[giveback_mem_o][giveback_slot_o];
    giveback_order_o = SlotOrder[giveback_slot_o];
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      want_valid_o <= 1'b0;
      want_mem_o   <= '0;
      want_slot_o  <= '0;
    end else begin
      if (take_i) begin
        valid_q[take_mem_i][take_slot_i] <= 1'b0;
      end
      if (fill_i) begin
        valid_q[fill_mem_i][fill_slot_i] <= 1'b1;
      end
      want_valid_o <= want_found;
      want_mem_o   <= want_mem;
      want_slot_o  <= want_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      addr_q[fill_mem_i][fill_slot_i] <= fill_addr_i;
    end
  end

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  function automatic void slot(input int unsigned memory, input int unsigned index,
                               output bit valid, output int unsigned addr,
                               output int unsigned order);
    valid = 1'b0;
    addr  = 0;
    order = 0;
    if (memory < NumMems && index < ReadySlots) begin
      valid = valid_q[memory][index];
      addr  = 32'(addr_q[memory][index]);
      order = 32'(SlotOrder[index]);
    end
  endfunction

  // Units, or pairs for the result memory, held in ready blocks
  function automatic int unsigned held(input int unsigned memory);
    int unsigned total;
    total = 0;
    for (int unsigned s = 0; s < ReadySlots; s++) begin
      if (memory < NumMems && valid_q[memory][s]) begin
        total += 32'd1 << SlotOrder[s];
      end
    end
    return total;
  endfunction
`endif

  // ASSERTIONS
  `PYS_ASSERT(fill_empty_a, fill_i |-> !valid_q[fill_mem_i][fill_slot_i], clk_i, rst_ni)
  `PYS_ASSERT(take_full_a, take_i |-> valid_q[take_mem_i][take_slot_i], clk_i, rst_ni)
  `PYS_ASSERT(not_both_a, !(take_i && fill_i), clk_i, rst_ni)
  `PYS_ASSERT(fill_aligned_a,
              fill_i |-> (32'(fill_addr_i) & ((32'd1 << SlotOrder[fill_slot_i]) - 1)) == 0, clk_i,
              rst_ni)
  `PYS_ASSERT(slot_known_a, !$isunknown(valid_q), clk_i, rst_ni)

endmodule
