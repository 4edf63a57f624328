// Formal wrapper of a node bank, built over the small RAM model.
module pys_lpm_node_bank_props
  import pys_lpm_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   lk_valid_i,
  input logic [RowAddrW-1:0]    lk_row_i,
  input logic                   up_valid_i,
  input logic                   up_write_i,
  input logic [RowAddrW-1:0]    up_row_i,
  input logic [UnitsPerRow-1:0] up_mask_i,
  input logic [RowW-1:0]        up_wdata_i
);

  logic            up_ready;
  logic [RowW-1:0] rdata;

  pys_lpm_node_bank u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .lk_valid_i(lk_valid_i),
    .lk_row_i  (lk_row_i),
    .up_valid_i(up_valid_i),
    .up_ready_o(up_ready),
    .up_write_i(up_write_i),
    .up_row_i  (up_row_i),
    .up_mask_i (up_mask_i),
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

  logic up_write_take;

  assign up_write_take = up_valid_i && up_ready && up_write_i;

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ready_when_idle_a: assert (up_ready == !lk_valid_i);
    end
  end

  // Every column RAM port is checked directly.
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        write_columns_a: assert (!up_write_take
                                 || (u_dut.g_col[c].u_ram.req_i == up_mask_i[c]
                                     && u_dut.g_col[c].u_ram.we_i
                                     && u_dut.g_col[c].u_ram.addr_i == up_row_i
                                     && u_dut.g_col[c].u_ram.wdata_i
                                        == up_wdata_i[c*UnitW+:UnitW]));
        lookup_reads_a: assert (!lk_valid_i
                                || (u_dut.g_col[c].u_ram.req_i && !u_dut.g_col[c].u_ram.we_i
                                    && u_dut.g_col[c].u_ram.addr_i == lk_row_i));
      end
    end
  end

endmodule
