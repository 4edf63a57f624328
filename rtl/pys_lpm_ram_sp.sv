// Single-port RAM wrapper with a registered read port.
`include "pys_lpm_assert.svh"

module pys_lpm_ram_sp #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // BEHAVIOURAL ARRAY
  logic [Width-1:0] mem_q [Depth];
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

  // TESTBENCH BACKDOOR
`ifdef PYS_LPM_BACKDOOR
  import "DPI-C" function void pys_lpm_scope_register(
    input string path,
    input string kind,
    input int unsigned depth,
    input int unsigned width
  );
  export "DPI-C" function pys_lpm_ram_peek;
  export "DPI-C" function pys_lpm_ram_poke;

  function automatic void pys_lpm_ram_peek(input int unsigned addr, output bit [127:0] data);
    data = '0;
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
