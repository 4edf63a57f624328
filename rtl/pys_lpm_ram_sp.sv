// Single-port RAM wrapper with a registered read port.
`include "pys_lpm_assert.svh"

module pys_lpm_ram_sp #(
  parameter  int unsigned Depth = 2048,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use.
  // Only the assertions and the macro row register read it, so a synthesis build of
  // a single-row shape leaves it unused.
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on SYNCASYNCNET */
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef PYS_LPM_ASAP7_MACROS
  // MACRO TILING
  // Every shape is tiled from fakeram7_2048x39, with columns across the width
  // and rows down the depth. Pad bits above Width are written as zero.
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrW = 11;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned TileW = Columns * MacroWidth;

  logic [MacroAddrW-1:0] macro_addr;
  logic [     TileW-1:0] tile_wdata;
  logic [      RowW-1:0] row;
  logic [     TileW-1:0] row_rdata                              [Rows];

  /* verilator lint_off UNUSEDSIGNAL */
  logic [     TileW-1:0] tile_rdata;  // pad bits are never read
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_addr = MacroAddrW'(addr_i);
  assign tile_wdata = TileW'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_enable;

    assign row_enable = req_i & (row == RowW'(r));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (row_enable),
        .we_in  (we_i),
        .addr_in(macro_addr),
        .wd_in  (tile_wdata[c*MacroWidth+:MacroWidth]),
        .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // READ ROW SELECT
  // The macro output is valid only in the cycle after a read, so rdata_o is
  // too. The select register follows reads alone.
  if (Rows > 1) begin : g_rows
    logic [RowW-1:0] row_q;  // row of the last read

    assign row = addr_i[AddrW-1:MacroAddrW];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign tile_rdata = row_rdata[row_q];
  end else begin : g_one_row
    assign row        = '0;
    assign tile_rdata = row_rdata[0];
  end

  assign rdata_o = tile_rdata[Width-1:0];
`else
  // BEHAVIOURAL ARRAY
  logic [Width-1:0] mem_q   [Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  import "DPI-C" function void pys_lpm_scope_register(
    input string       path,
    input string       kind,
    input int unsigned depth,
    input int unsigned width
  );
  export "DPI-C" function pys_lpm_ram_peek;
  export "DPI-C" function pys_lpm_ram_poke;

  function automatic void pys_lpm_ram_peek(input int unsigned addr, output bit [127:0] data);
    data            = '0;
    data[Width-1:0] = mem_q[addr];
  endfunction

  function automatic void pys_lpm_ram_poke(input int unsigned addr, input bit [127:0] data);
    mem_q[addr] = data[Width-1:0];
  endfunction

  initial pys_lpm_scope_register($sformatf("%m"), "ram", Depth, Width);
`endif

  `PYS_ASSERT(addr_in_range_a, req_i |-> (32'(addr_i) < Depth), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(req_known_a, req_i, clk_i, rst_ni)

endmodule
