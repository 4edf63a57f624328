// APB4 register block, for now a stub that answers every access with an error.
`include "pys_lpm_assert.svh"

module pys_lpm_regs (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  output logic irq_o
);

  logic active_q;  // set from the first clock edge after reset
  logic access;
  logic unused_apb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ACCESS PHASE
  assign access     = active_q & psel_i & penable_i;
  assign pready_o   = access;
  assign pslverr_o  = access;
  assign prdata_o   = '0;
  assign irq_o      = 1'b0;

  assign unused_apb = ^{pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i};

  // ASSERTIONS
  // An access phase follows a setup phase, or an access phase that was not ready.
  `PYS_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i, clk_i, rst_ni)
  `PYS_ASSERT(apb_setup_first_a, psel_i && penable_i |-> $past(psel_i && !penable_i) || $past
                                 (psel_i && penable_i && !pready_o), clk_i, rst_ni)
  `PYS_ASSERT(apb_request_held_a, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(apb_select_known_a, psel_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(apb_enable_known_a, psel_i ? penable_i : 1'b0, clk_i, rst_ni)

endmodule
