// Per-table root entries with reset valid flops behind a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_root_table
  import pys_lpm_pkg::*;
#(
  parameter int unsigned UpTagW = UpdSrcW
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // LOOKUP PORT
  input logic                lk_valid_i,
  input logic [RootIdxW-1:0] lk_index_i,

  // UPDATE PORT
  input  logic              up_valid_i,
  output logic              up_ready_o,
  input  logic [UpTagW-1:0] up_tag_i,

  // BUS ROW
  input logic                bus_write_i,
  input logic [RootIdxW-1:0] bus_index_i,
  input logic [   RootW-1:0] bus_wdata_i,

  // UPDATE RESPONSE
  output logic              up_rsp_valid_o,
  output logic [UpTagW-1:0] up_rsp_tag_o,
  output logic              up_rsp_write_o,
  output logic              up_stall_o,      // held request refused for a lookup

  // READ DATA
  output logic [RootW-1:0] rdata_o
);

  logic                   held_q;
  logic                   held_write_q;
  logic                   held_read_q;
  logic [     UpTagW-1:0] held_tag_q;
  logic [   RootIdxW-1:0] held_index_q;
  logic [      RootW-1:0] held_wdata_q;

  logic                   up_take;
  logic                   perform;
  logic                   rsp_valid_q;
  logic                   rsp_write_q;
  logic [     UpTagW-1:0] rsp_tag_q;
  logic                   ram_req;
  logic                   ram_we;
  logic                   ram_read;
  logic [   RootIdxW-1:0] ram_index;
  logic [      RootW-1:0] ram_rdata;
  logic [RootEntries-1:0] valid_q;
  logic                   read_valid_q;  // valid flop of the entry last read

  // PORT SELECT
  assign perform    = held_q && !lk_valid_i;
  assign up_ready_o = !held_q || !lk_valid_i;
  assign up_stall_o = held_q && lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;

  // UPDATE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_write_q <= 1'b0;
      held_read_q  <= 1'b0;
      held_tag_q   <= '0;
    end else if (up_take) begin
      held_q       <= 1'b1;
      held_write_q <= bus_write_i;
      held_read_q  <= !bus_write_i;
      held_tag_q   <= up_tag_i;
    end else if (perform) begin
      held_q       <= 1'b0;
      held_write_q <= 1'b0;
      held_read_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (up_take) begin
      held_index_q <= bus_index_i;
      held_wdata_q <= bus_wdata_i;
    end
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_write_q <= 1'b0;
      rsp_tag_q   <= '0;
    end else begin
      rsp_valid_q <= perform;
      if (perform) begin
        rsp_write_q <= held_write_q;
        rsp_tag_q   <= held_tag_q;
      end
    end
  end

  assign up_rsp_valid_o = rsp_valid_q;
  assign up_rsp_write_o = rsp_write_q;
  assign up_rsp_tag_o   = rsp_tag_q;

  // ENTRY RAM
  assign ram_req        = lk_valid_i || held_q;
  assign ram_we         = !lk_valid_i && held_write_q;
  assign ram_index      = lk_valid_i ? lk_index_i : held_index_q;

  pys_lpm_ram_sp #(
    .Depth(RootEntries),
    .Width(RootW)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_index),
    .wdata_i(held_wdata_q),
    .rdata_o(ram_rdata)
  );

  // VALID FLOPS
  assign ram_read = lk_valid_i || held_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (perform && held_write_q) begin
      valid_q[held_index_q] <= 1'b1;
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
  `PYS_ASSERT(ready_rule_a, up_ready_o == (!held_q || !lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(stall_rule_a, up_stall_o == (held_q && lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(held_kind_a, held_q == (held_write_q || held_read_q), clk_i, rst_ni)
  `PYS_ASSERT(one_kind_a, !(held_write_q && held_read_q), clk_i, rst_ni)
  `PYS_ASSERT(write_sets_valid_a, (perform && held_write_q) |=> valid_q[$past(held_index_q)],
              clk_i, rst_ni)
  `PYS_ASSERT(response_after_perform_a, perform |=> up_rsp_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(response_only_a, !perform |=> !up_rsp_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(
      perform_entry_a,
      perform |-> u_ram.req_i && (u_ram.we_i == held_write_q) && u_ram.addr_i == held_index_q && u_ram.wdata_i == held_wdata_q,
      clk_i, rst_ni)
  `PYS_ASSERT(lookup_reads_a,
              lk_valid_i |-> u_ram.req_i && !u_ram.we_i && u_ram.addr_i == lk_index_i, clk_i,
              rst_ni)
  `PYS_ASSERT(idle_entry_a, !lk_valid_i && !perform |-> !u_ram.req_i, clk_i, rst_ni)

endmodule
