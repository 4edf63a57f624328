// Simulation model of the ASAP7 fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [10:0] addr_in,
  input  wire [38:0] wd_in,
  output reg  [38:0] rd_out
);

  reg [38:0] mem [0:2047];
  integer    word;

  // WRITE
  // An unknown enable or address may have written any word, so all are lost.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      for (word = 0; word < 2048; word = word + 1) begin
        mem[word] <= {39{1'bx}};
      end
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end
  end

  // READ
  // Read data is defined only in the cycle after a read. Every other cycle
  // drives X, so a consumer that expects the output to hold fails in simulation.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
