// Free-head bit store of the allocator, cleared by a sweep after reset.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_head_bits
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = NumStages + 1,
  localparam int unsigned MemIdxW = $clog2(NumMems),
  localparam int unsigned BlockAddrW = ResultPairW
) (
  input logic clk_i,
  input logic rst_ni,

  // A write follows the read of the same bit in the next cycle
  input  logic                  read_i,
  input  logic                  write_i,
  input  logic                  value_i,
  input  logic [   MemIdxW-1:0] mem_i,
  input  logic [BlockAddrW-1:0] addr_i,
  output logic                  bit_o,    // cycle after read_i

  output logic sweep_done_o
);

  // Bits go 256 to a row, 128 rows per bank and then the result pairs
  localparam int unsigned RowBits = 256;
  localparam int unsigned HalfW = RowBits / 2;
  localparam int unsigned HeadBankRows = BankUnits / RowBits;
  localparam int unsigned ResultBase = NumStages * HeadBankRows;
  localparam int unsigned Depth = ResultBase + ResultPairs / RowBits;
  localparam int unsigned HeadRowW = $clog2(Depth);
  localparam int unsigned BitW = $clog2(RowBits);
  localparam int unsigned TopBlockRowW = BankMaxOrder - BitW;  // rows per top-order block
  localparam logic [MemIdxW-1:0] ResultMem = MemIdxW'(NumStages);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HeadRowW-1:0] row_of(
      input logic [MemIdxW-1:0] mem, input logic [BlockAddrW-1:0] addr
  );  // low bits pick the bit
    if (mem == ResultMem) begin
      return HeadRowW'(ResultBase) + HeadRowW'(addr[BlockAddrW-1:BitW]);
    end
    return {mem, addr[UnitAddrW-1:BitW]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [HeadRowW-1:0] sweep_row_q;
  logic                sweep_done_q;
  logic                ram_req;
  logic                ram_we;
  logic [HeadRowW-1:0] ram_addr;
  logic [ RowBits-1:0] ram_wdata;
  logic [ RowBits-1:0] ram_rdata;
  logic [    BitW-1:0] bit_index;

  assign bit_index = addr_i[BitW-1:0];

  // RAM HALVES
  // Two 128-bit halves form one 256-bit row, so the sweep ends within 4,096 cycles.
  pys_lpm_ram_sp #(
    .Depth(Depth),
    .Width(HalfW)
  ) u_hb_low (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata[HalfW-1:0]),
    .rdata_o(ram_rdata[HalfW-1:0])
  );

  pys_lpm_ram_sp #(
    .Depth(Depth),
    .Width(HalfW)
  ) u_hb_high (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata[RowBits-1:HalfW]),
    .rdata_o(ram_rdata[RowBits-1:HalfW])
  );

  // ACCESS
  // The sweep also sets the head bit of every top-order block the lists start with
  always_comb begin
    ram_req              = read_i || write_i;
    ram_we               = write_i;
    ram_addr             = row_of(mem_i, addr_i);
    ram_wdata            = ram_rdata;
    ram_wdata[bit_index] = value_i;
    if (!sweep_done_q) begin
      ram_req      = 1'b1;
      ram_we       = 1'b1;
      ram_addr     = sweep_row_q;
      ram_wdata    = '0;
      ram_wdata[0] = (sweep_row_q[TopBlockRowW-1:0] == '0);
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

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit head_bit(input int unsigned memory,
                                  input int unsigned addr);  // narrowed below
    logic [HeadRowW-1:0] row;
    logic [    BitW-1:0] index;
    row   = row_of(MemIdxW'(memory), BlockAddrW'(addr));
    index = BitW'(addr);
    if (index[BitW-1]) begin
      return u_hb_high.mem_q[row][index[BitW-2:0]];
    end
    return u_hb_low.mem_q[row][index[BitW-2:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL
`endif

  // ASSERTIONS
  `PYS_ASSERT(access_after_sweep_a, read_i || write_i |-> sweep_done_q, clk_i, rst_ni)
  `PYS_ASSERT(write_after_read_a, write_i |-> $past(read_i) && $stable(mem_i) && $stable(addr_i),
              clk_i, rst_ni)
  `PYS_ASSERT(not_both_a, !(read_i && write_i), clk_i, rst_ni)
  `PYS_ASSERT(row_in_range_a, read_i |-> 32'(row_of(mem_i, addr_i)) < Depth, clk_i, rst_ni)

endmodule
