// Node bank of one walk stage: 16 column RAMs shared by a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_node_bank
  import pys_lpm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP PORT
  input logic                lk_valid_i,
  input logic [RowAddrW-1:0] lk_row_i,

  // UPDATE PORT
  input  logic                   up_valid_i,
  output logic                   up_ready_o,
  input  logic                   up_write_i,
  input  logic [   RowAddrW-1:0] up_row_i,
  input  logic [UnitsPerRow-1:0] up_mask_i,
  input  logic [       RowW-1:0] up_wdata_i,

  // READ DATA
  output logic [RowW-1:0] rdata_o
);

  logic                   up_take;
  logic [UnitsPerRow-1:0] col_req;
  logic                   col_we;
  logic [   RowAddrW-1:0] col_addr;

  // PORT SELECT
  // The lookup side drives lk_valid_i from a pipeline register, so the update
  // port sees its grant early in the cycle.
  assign up_ready_o = !lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;
  assign col_we     = up_take && up_write_i;
  assign col_addr   = lk_valid_i ? lk_row_i : up_row_i;

  always_comb begin
    for (int c = 0; c < UnitsPerRow; c++) begin
      col_req[c] = lk_valid_i || (up_take && (!up_write_i || up_mask_i[c]));
    end
  end

  // COLUMN RAMS
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col
    pys_lpm_ram_sp #(
      .Depth(BankRows),
      .Width(UnitW)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (col_req[c]),
      .we_i   (col_we),
      .addr_i (col_addr),
      .wdata_i(up_wdata_i[c*UnitW+:UnitW]),
      .rdata_o(rdata_o[c*UnitW+:UnitW])
    );
  end

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lk_valid_known_a, lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_valid_known_a, up_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(one_port_a, !(lk_valid_i && up_take), clk_i, rst_ni)
  `PYS_ASSERT(write_mask_a, (up_take && up_write_i) |-> (up_mask_i != '0), clk_i, rst_ni)
  `PYS_ASSERT(write_one_cycle_a, (up_take && up_write_i) |-> (col_req == up_mask_i), clk_i, rst_ni)
  `PYS_ASSERT(ready_when_idle_a, up_ready_o == !lk_valid_i, clk_i, rst_ni)

  // The column RAM ports are checked through the instances, so the
  // connections are covered as well as the select logic.
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col_check
    `PYS_ASSERT(write_columns_a,
                (up_valid_i && up_ready_o && up_write_i)
                |-> g_col[c].u_ram.req_i == up_mask_i[c]
                    && g_col[c].u_ram.we_i
                    && g_col[c].u_ram.addr_i == up_row_i
                    && g_col[c].u_ram.wdata_i == up_wdata_i[c*UnitW+:UnitW],
                clk_i, rst_ni)
    `PYS_ASSERT(lookup_reads_a,
                lk_valid_i
                |-> g_col[c].u_ram.req_i
                    && !g_col[c].u_ram.we_i
                    && g_col[c].u_ram.addr_i == lk_row_i,
                clk_i, rst_ni)
  end

endmodule
