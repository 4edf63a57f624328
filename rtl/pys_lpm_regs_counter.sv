// Free-running event counter of the register block.
`include "pys_lpm_assert.svh"

module pys_lpm_regs_counter #(
  parameter int unsigned Width = 48
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  logic             inc_i,
  output logic [Width-1:0] value_o
);

  logic [Width-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (inc_i) begin
      value_q <= value_q + 1'b1;
    end
  end

  assign value_o = value_q;

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(inc_known_a, inc_i, clk_i, rst_ni)
  `PYS_ASSERT(step_a, inc_i |=> value_q == $past(value_q) + 1'b1, clk_i, rst_ni)
  `PYS_ASSERT(hold_a, !inc_i |=> $stable(value_q), clk_i, rst_ni)

endmodule
