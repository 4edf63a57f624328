// Small single-port RAM that stands in for the full-size array in proofs.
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

  // Keep four rows and alias the rest on the low address bits. The proofs
  // check the port signals, and the full array would only slow them down.
  localparam int unsigned ModelRows = 4;

  logic [Width-1:0] mem_q [ModelRows];
  logic [Width-1:0] rdata_q;
  logic [1:0]       row;
  logic             unused_rst;

  assign row = addr_i[1:0];
  assign unused_rst = rst_ni;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[row] <= wdata_i;
      end else begin
        rdata_q <= mem_q[row];
      end
    end
  end

  assign rdata_o = rdata_q;

endmodule
