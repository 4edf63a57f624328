// Node bank of one walk stage: 16 column RAMs shared by a lookup and an update port.
`include "pys_lpm_assert.svh"

module pys_lpm_node_bank
  import pys_lpm_pkg::*;
#(
  parameter int unsigned UpTagW = UpdSrcW
) (
  input logic clk_i,
  input logic rst_ni,

  // LOOKUP PORT
  input logic                lk_valid_i,
  input logic [RowAddrW-1:0] lk_row_i,

  // UPDATE PORT
  input  logic              up_valid_i,
  output logic              up_ready_o,
  input  logic              up_link_i,
  input  logic [UpTagW-1:0] up_tag_i,

  // BUS ROW
  input logic                   bus_write_i,
  input logic [   RowAddrW-1:0] bus_row_i,
  input logic [UnitsPerRow-1:0] bus_mask_i,
  input logic [       RowW-1:0] bus_wdata_i,

  // LINK PORT
  input logic                   link_write_i,
  input logic [   RowAddrW-1:0] link_row_i,
  input logic [UnitsPerRow-1:0] link_mask_i,
  input logic [      UnitW-1:0] link_word_i,

  // UPDATE RESPONSE
  output logic              up_rsp_valid_o,
  output logic [UpTagW-1:0] up_rsp_tag_o,
  output logic              up_rsp_write_o,
  output logic              up_stall_o,      // held request refused for a lookup

  // READ DATA
  output logic [RowW-1:0] rdata_o
);

  // UPDATE REGISTER
  // The held request is kept once per column, so each copy of the row and
  // enables drives only the two macros of its own column.
  logic                                 held_q;
  logic                                 held_write_q;
  logic [     UpTagW-1:0]               held_tag_q;
  logic [UnitsPerRow-1:0]               col_pend_q;  // column takes part in the held request
  logic [UnitsPerRow-1:0]               col_write_q;
  logic [UnitsPerRow-1:0][RowAddrW-1:0] col_row_q;
  logic [UnitsPerRow-1:0][   UnitW-1:0] col_wdata_q;

  logic                                 up_take;
  logic                                 up_write;
  logic [   RowAddrW-1:0]               up_row;
  logic [UnitsPerRow-1:0]               up_mask;
  logic                                 perform;
  logic                                 rsp_valid_q;
  logic                                 rsp_write_q;
  logic [     UpTagW-1:0]               rsp_tag_q;

  // PORT SELECT
  // lk_valid_i comes from a pipeline register, so ready settles early.
  assign perform    = held_q && !lk_valid_i;
  assign up_ready_o = !held_q || !lk_valid_i;
  assign up_stall_o = held_q && lk_valid_i;
  assign up_take    = up_valid_i && up_ready_o;

  // REQUEST SELECT
  // The bus row carries requests for other memories too, so it is read only
  // in a cycle in which the request is taken.
  assign up_write   = up_link_i ? link_write_i : bus_write_i;
  assign up_row     = up_link_i ? link_row_i : bus_row_i;
  assign up_mask    = up_link_i ? link_mask_i : bus_mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_write_q <= 1'b0;
      held_tag_q   <= '0;
      col_pend_q   <= '0;
      col_write_q  <= '0;
    end else if (up_take) begin
      held_q       <= 1'b1;
      held_write_q <= up_write;
      held_tag_q   <= up_tag_i;
      col_pend_q   <= up_write ? up_mask : '1;
      col_write_q  <= up_write ? up_mask : '0;
    end else if (perform) begin
      held_q      <= 1'b0;
      col_pend_q  <= '0;
      col_write_q <= '0;
    end
  end

  // A column loads only the requests it takes part in. This keeps the
  // copies apart in synthesis, which would otherwise merge identical flops.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < UnitsPerRow; c++) begin
      if (up_take && (!up_write || up_mask[c])) begin
        col_row_q[c] <= up_row;
      end
      if (up_take && up_write && up_mask[c]) begin
        col_wdata_q[c] <= up_link_i ? link_word_i : bus_wdata_i[c*UnitW+:UnitW];
      end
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

  // COLUMN RAMS
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col
    logic                col_req;
    logic                col_we;
    logic [RowAddrW-1:0] col_addr;

    assign col_req  = lk_valid_i || col_pend_q[c];
    assign col_we   = !lk_valid_i && col_write_q[c];
    assign col_addr = lk_valid_i ? lk_row_i : col_row_q[c];

    pys_lpm_ram_sp #(
      .Depth(BankRows),
      .Width(UnitW)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (col_req),
      .we_i   (col_we),
      .addr_i (col_addr),
      .wdata_i(col_wdata_q[c]),
      .rdata_o(rdata_o[c*UnitW+:UnitW])
    );
  end

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lk_valid_known_a, lk_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_valid_known_a, up_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(up_link_known_a, up_valid_i && up_link_i, clk_i, rst_ni)
  `PYS_ASSERT(write_mask_a, (up_take && up_write) |-> (up_mask != '0), clk_i, rst_ni)
  `PYS_ASSERT(ready_rule_a, up_ready_o == (!held_q || !lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(stall_rule_a, up_stall_o == (held_q && lk_valid_i), clk_i, rst_ni)
  `PYS_ASSERT(pend_only_held_a, !held_q |-> (col_pend_q == '0), clk_i, rst_ni)
  `PYS_ASSERT(held_has_column_a, held_q |-> (col_pend_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(response_after_perform_a, perform |=> up_rsp_valid_o, clk_i, rst_ni)
  `PYS_ASSERT(response_only_a, !perform |=> !up_rsp_valid_o, clk_i, rst_ni)

  // The column RAM ports are checked through the instances, so the
  // connections are covered as well as the select logic.
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col_check
    `PYS_ASSERT(perform_columns_a,
                perform
                |-> g_col[c].u_ram.req_i == (!held_write_q || col_write_q[c])
                    && g_col[c].u_ram.we_i == (held_write_q && col_write_q[c])
                    && g_col[c].u_ram.addr_i == col_row_q[c],
                clk_i, rst_ni)
    `PYS_ASSERT(lookup_reads_a,
                lk_valid_i
                |-> g_col[c].u_ram.req_i
                    && !g_col[c].u_ram.we_i
                    && g_col[c].u_ram.addr_i == lk_row_i,
                clk_i, rst_ni)
    `PYS_ASSERT(idle_column_a, !lk_valid_i && !perform |-> !g_col[c].u_ram.req_i, clk_i, rst_ni)
  end

endmodule
