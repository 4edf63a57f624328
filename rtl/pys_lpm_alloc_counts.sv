// Free unit counts of one memory, following its free lists one cycle late.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_counts
  import pys_lpm_pkg::*;
#(
  parameter bit IsResult = 1'b0,
  parameter int unsigned ReserveOrder = 10,
  parameter int unsigned UsableOrder = 6,
  localparam int unsigned CountW = ResultPairW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic              add_i,   // a block of order_i went on a list
  input logic              sub_i,   // a block of order_i left a list
  input logic [OrderW-1:0] order_i,

  output logic [CountW-1:0] free_o,
  output logic [CountW-1:0] big_o,     // free units in blocks of the reserve order or more
  output logic [CountW-1:0] usable_o,  // free units in blocks of the usable order or more
  output logic              pending_o,

  // REPORTED COUNT
  input logic [CountW-1:0] gain_i,  // units that join it
  input logic [CountW-1:0] loss_i,  // units that leave it

  output logic [CountW-1:0] report_o,         // free units outside ready blocks
  output logic              report_pending_o
);

  localparam logic [CountW-1:0] MemUnits = IsResult ? CountW'(ResultPairs) : CountW'(BankUnits);

  logic [CountW-1:0] free_q;
  logic [CountW-1:0] big_q;
  logic [CountW-1:0] usable_q;
  logic              pending_q;
  logic              up_q;
  logic [CountW-1:0] step_q;
  logic              big_step_q;
  logic              usable_step_q;

  // Applied a cycle late to keep the order decode apart from the add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= MemUnits;
      big_q     <= MemUnits;
      usable_q  <= MemUnits;
      pending_q <= 1'b0;
    end else begin
      pending_q <= add_i || sub_i;
      if (pending_q) begin
        free_q <= up_q ? free_q + step_q : free_q - step_q;
        if (big_step_q) begin
          big_q <= up_q ? big_q + step_q : big_q - step_q;
        end
        if (usable_step_q) begin
          usable_q <= up_q ? usable_q + step_q : usable_q - step_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    up_q          <= add_i;
    step_q        <= CountW'(1) << order_i;
    big_step_q    <= (order_i >= OrderW'(ReserveOrder));
    usable_step_q <= (order_i >= OrderW'(UsableOrder));
  end

  assign free_o    = free_q;
  assign big_o     = big_q;
  assign usable_o  = usable_q;
  assign pending_o = pending_q;

  // REPORTED COUNT
  // Changes are registered as they come and applied a cycle later, like the list counts
  logic [CountW-1:0] report_q;
  logic [CountW-1:0] gain_q;
  logic [CountW-1:0] loss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= MemUnits;
      gain_q   <= '0;
      loss_q   <= '0;
    end else begin
      report_q <= report_q + gain_q - loss_q;
      gain_q   <= gain_i;
      loss_q   <= loss_i;
    end
  end

  assign report_o         = report_q;
  assign report_pending_o = (gain_q != '0) || (loss_q != '0);

  // ASSERTIONS
  `PYS_ASSERT(one_change_a, !(add_i && sub_i), clk_i, rst_ni)
  `PYS_ASSERT(spacing_a, add_i || sub_i |-> !pending_q, clk_i, rst_ni)
  `PYS_ASSERT(no_wrap_a, pending_q && !up_q |-> free_q >= step_q, clk_i, rst_ni)
  `PYS_ASSERT(big_within_free_a, big_q <= free_q, clk_i, rst_ni)
  `PYS_ASSERT(big_within_usable_a, UsableOrder > ReserveOrder || big_q <= usable_q, clk_i, rst_ni)
  `PYS_ASSERT(usable_within_free_a, usable_q <= free_q, clk_i, rst_ni)
  `PYS_ASSERT(within_memory_a, free_q <= MemUnits, clk_i, rst_ni)
  `PYS_ASSERT(report_no_wrap_a, report_q + gain_q >= loss_q, clk_i, rst_ni)
  `PYS_ASSERT(report_within_memory_a, report_q <= MemUnits, clk_i, rst_ni)

endmodule
