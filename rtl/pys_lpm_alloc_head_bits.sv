// Free-head bit store of one memory, cleared by a sweep after reset.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_head_bits
  import pys_lpm_pkg::*;
#(
  parameter bit IsResult = 1'b0,
  localparam int unsigned BlockAddrW = ResultPairW
) (
  input logic clk_i,
  input logic rst_ni,

  // A write follows the read of the same bit in the next cycle
  input  logic                  read_i,
  input  logic                  write_i,
  input  logic                  value_i,
  input  logic [BlockAddrW-1:0] addr_i,
  output logic                  bit_o,    // cycle after read_i

  output logic sweep_done_o
);

  // A bank row holds the 16 units of one bank row. The result memory folds
  // its pairs as row p[10:0] and bit p[17:11], so both sweep 2,048 rows.
  localparam int unsigned Depth = 2048;
  localparam int unsigned HeadRowW = $clog2(Depth);
  localparam int unsigned Width = IsResult ? ResultPairs / Depth : UnitsPerRow;
  localparam int unsigned BitW = $clog2(Width);
  localparam int unsigned TopBlocks = IsResult ? ResultPairs >> ResultMaxOrder : 1;
  localparam int unsigned TopStride = (1 << ResultMaxOrder) / Depth;  // bits between top blocks

  logic [HeadRowW-1:0] row;
  logic [    BitW-1:0] bit_index;

  if (IsResult) begin : g_result_map
    assign row       = addr_i[HeadRowW-1:0];
    assign bit_index = BitW'(addr_i[BlockAddrW-1:HeadRowW]);
  end else begin : g_bank_map
    logic unused_high;  // a bank address has 15 bits
    assign row         = addr_i[UnitAddrW-1:BitW];
    assign bit_index   = addr_i[BitW-1:0];
    assign unused_high = ^addr_i[BlockAddrW-1:UnitAddrW];
  end

  logic [HeadRowW-1:0] sweep_row_q;
  logic                sweep_done_q;
  logic                ram_req;
  logic                ram_we;
  logic [HeadRowW-1:0] ram_addr;
  logic [   Width-1:0] ram_wdata;
  logic [   Width-1:0] ram_rdata;
  logic [   Width-1:0] start_bits;

  always_comb begin
    start_bits = '0;
    for (int unsigned t = 0; t < TopBlocks; t++) begin
      start_bits[t*TopStride] = 1'b1;
    end
  end

  pys_lpm_ram_sp #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // ACCESS
  // The sweep also sets the head bit of every top-order block the lists start with
  always_comb begin
    ram_req              = read_i || write_i;
    ram_we               = write_i;
    ram_addr             = row;
    ram_wdata            = ram_rdata;
    ram_wdata[bit_index] = value_i;
    if (!sweep_done_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_row_q;
      ram_wdata = (sweep_row_q == '0) ? start_bits : '0;
    end
  end

  assign bit_o        = ram_rdata[bit_index];
  assign sweep_done_o = sweep_done_q;

  // SWEEP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_row_q  <= '0;
      sweep_done_q <= 1'b0;
    end else if (!sweep_done_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (32'(sweep_row_q) == Depth - 1) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(access_after_sweep_a, read_i || write_i |-> sweep_done_q, clk_i, rst_ni)
  `PYS_ASSERT(write_after_read_a, write_i |-> $past(read_i) && $stable(addr_i), clk_i, rst_ni)
  `PYS_ASSERT(not_both_a, !(read_i && write_i), clk_i, rst_ni)
  `PYS_ASSERT(bit_in_range_a, read_i |-> 32'(bit_index) < Width, clk_i, rst_ni)

endmodule
