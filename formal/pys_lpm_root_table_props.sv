// Formal wrapper of the root table, built over the small RAM model.
module pys_lpm_root_table_props
  import pys_lpm_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                lk_valid_i,
  input logic [RootIdxW-1:0] lk_index_i,
  input logic                up_valid_i,
  input logic                up_write_i,
  input logic [RootIdxW-1:0] up_index_i,
  input logic [RootW-1:0]    up_wdata_i
);

  logic             up_ready;
  logic [RootW-1:0] rdata;

  pys_lpm_root_table u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .lk_valid_i(lk_valid_i),
    .lk_index_i(lk_index_i),
    .up_valid_i(up_valid_i),
    .up_ready_o(up_ready),
    .up_write_i(up_write_i),
    .up_index_i(up_index_i),
    .up_wdata_i(up_wdata_i),
    .rdata_o   (rdata)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // LAST TAKEN WRITE
  logic                up_write_take;
  logic                written_q = 1'b0;
  logic [RootIdxW-1:0] written_index_q;

  assign up_write_take = up_valid_i && up_ready && up_write_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= up_write_take;
      written_index_q <= up_index_i;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ready_when_idle_a: assert (up_ready == !lk_valid_i);
      write_entry_a: assert (!up_write_take
                             || (u_dut.u_ram.req_i && u_dut.u_ram.we_i
                                 && u_dut.u_ram.addr_i == up_index_i
                                 && u_dut.u_ram.wdata_i == up_wdata_i));
      write_sets_valid_a: assert (!written_q || u_dut.valid_q[written_index_q]);
      lookup_reads_a: assert (!lk_valid_i
                              || (u_dut.u_ram.req_i && !u_dut.u_ram.we_i
                                  && u_dut.u_ram.addr_i == lk_index_i));
    end
  end

endmodule
