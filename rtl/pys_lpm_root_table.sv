// Per-table root entries with reset valid flops behind a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_root_table
  import pys_lpm_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // LOOKUP PORT
  input logic                lk_valid_i,
  input logic [RootIdxW-1:0] lk_index_i,

  // UPDATE PORT
  input  logic                up_valid_i,
  output logic                up_ready_o,
  input  logic                up_write_i,
  input  logic [RootIdxW-1:0] up_index_i,
  input  logic [   RootW-1:0] up_wdata_i,

  // READ DATA
  output logic [RootW-1:0] rdata_o
);

  logic                   up_take;
  logic                   ram_req;
  logic                   ram_we;
  logic                   ram_read;
  logic [   RootIdxW-1:0] ram_index;
  logic [      RootW-1:0] ram_rdata;
  logic [RootEntries-1:0] valid_q;
  logic                   read_valid_q;  // valid flop of the entry last read

  // PORT SELECT
  assign up_ready_o = !lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;
  assign ram_req    = lk_valid_i || up_take;
  assign ram_we     = up_take && up_write_i;
  assign ram_read   = ram_req && !ram_we;
  assign ram_index  = lk_valid_i ? lk_index_i : up_index_i;

  // ENTRY RAM
  pys_lpm_ram_sp #(
    .Depth(RootEntries),
    .Width(RootW)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_index),
    .wdata_i(up_wdata_i),
    .rdata_o(ram_rdata)
  );

  // VALID FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (ram_we) begin
      valid_q[up_index_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (ram_read) begin
      read_valid_q <= valid_q[ram_index];
    end
  end

  assign rdata_o = read_valid_q ? ram_rdata : '0;

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  import "DPI-C" function void pys_lpm_scope_register(
    input string       path,
    input string       kind,
    input int unsigned depth,
    input int unsigned width
  );
  export "DPI-C" function pys_lpm_root_valid_peek;

  function automatic void pys_lpm_root_valid_peek(input int unsigned index, output bit valid);
    valid = valid_q[index[RootIdxW-1:0]];
  endfunction

  initial pys_lpm_scope_register($sformatf("%m"), "root_table", RootEntries, RootW);
`endif

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lk_valid_known_a, lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_valid_known_a, up_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(one_port_a, !(lk_valid_i && up_take), clk_i, rst_ni)
  `PYS_ASSERT(write_sets_valid_a, ram_we |=> valid_q[$past(up_index_i)], clk_i, rst_ni)
  `PYS_ASSERT(ready_when_idle_a, up_ready_o == !lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(
      write_entry_a,
      (up_valid_i && up_ready_o && up_write_i) |-> u_ram.req_i && u_ram.we_i && u_ram.addr_i == up_index_i && u_ram.wdata_i == up_wdata_i,
      clk_i, rst_ni)
  `PYS_ASSERT(lookup_reads_a,
              lk_valid_i |-> u_ram.req_i && !u_ram.we_i && u_ram.addr_i == lk_index_i, clk_i,
              rst_ni)

endmodule
