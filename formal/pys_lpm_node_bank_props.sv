// Formal wrapper of a node bank, built over the small RAM model.
module pys_lpm_node_bank_props
  import pys_lpm_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   lk_valid_i,
  input logic [RowAddrW-1:0]    lk_row_i,
  input logic                   up_valid_i,
  input logic                   up_link_i,
  input logic [UpdSrcW-1:0]     up_tag_i,
  input logic                   bus_write_i,
  input logic [RowAddrW-1:0]    bus_row_i,
  input logic [UnitsPerRow-1:0] bus_mask_i,
  input logic [RowW-1:0]        bus_wdata_i,
  input logic                   link_write_i,
  input logic [RowAddrW-1:0]    link_row_i,
  input logic [UnitsPerRow-1:0] link_mask_i,
  input logic [UnitW-1:0]       link_word_i
);

  // The request as the grant selects it, with the link word in every column
  logic                   up_write;
  logic [RowAddrW-1:0]    up_row;
  logic [UnitsPerRow-1:0] up_mask;
  logic [RowW-1:0]        up_wdata;

  assign up_write = up_link_i ? link_write_i : bus_write_i;
  assign up_row   = up_link_i ? link_row_i : bus_row_i;
  assign up_mask  = up_link_i ? link_mask_i : bus_mask_i;
  assign up_wdata = up_link_i ? {UnitsPerRow{link_word_i}} : bus_wdata_i;

  logic               up_ready;
  logic               rsp_valid;
  logic [UpdSrcW-1:0] rsp_tag;
  logic               rsp_write;
  logic               up_stall;
  logic [RowW-1:0]    rdata;

  pys_lpm_node_bank u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (lk_valid_i),
    .lk_row_i      (lk_row_i),
    .up_valid_i    (up_valid_i),
    .up_ready_o    (up_ready),
    .up_link_i     (up_link_i),
    .up_tag_i      (up_tag_i),
    .bus_write_i   (bus_write_i),
    .bus_row_i     (bus_row_i),
    .bus_mask_i    (bus_mask_i),
    .bus_wdata_i   (bus_wdata_i),
    .link_write_i  (link_write_i),
    .link_row_i    (link_row_i),
    .link_mask_i   (link_mask_i),
    .link_word_i   (link_word_i),
    .up_rsp_valid_o(rsp_valid),
    .up_rsp_tag_o  (rsp_tag),
    .up_rsp_write_o(rsp_write),
    .up_stall_o    (up_stall),
    .rdata_o       (rdata)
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

  // A write with no column enabled is never offered.
  always_comb begin
    if (up_valid_i && up_write) begin
      assume (up_mask != '0);
    end
  end

  // SHADOW OF THE HELD REQUEST
  // The port contract as a one-entry model: a request taken is held until the
  // first cycle without a lookup, performed there and answered one cycle later.
  logic                   take;
  logic                   perform;
  logic                   held_q = 1'b0;
  logic                   held_write_q;
  logic [RowAddrW-1:0]    held_row_q;
  logic [UnitsPerRow-1:0] held_mask_q;
  logic [RowW-1:0]        held_wdata_q;
  logic [UpdSrcW-1:0]     held_tag_q;
  logic                   answer_q = 1'b0;
  logic                   answer_write_q;
  logic [UpdSrcW-1:0]     answer_tag_q;

  assign take    = up_valid_i && up_ready;
  assign perform = held_q && !lk_valid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q   <= 1'b0;
      answer_q <= 1'b0;
    end else begin
      answer_q <= perform;
      if (perform) begin
        held_q         <= 1'b0;
        answer_write_q <= held_write_q;
        answer_tag_q   <= held_tag_q;
      end
      if (take) begin
        held_q       <= 1'b1;
        held_write_q <= up_write;
        held_row_q   <= up_row;
        held_mask_q  <= up_mask;
        held_wdata_q <= up_wdata;
        held_tag_q   <= up_tag_i;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ready_rule_a: assert (up_ready == (!held_q || !lk_valid_i));
      stall_rule_a: assert (up_stall == (held_q && lk_valid_i));
      answer_a: assert (rsp_valid == answer_q);
      answer_fields_a: assert (!answer_q || (rsp_tag == answer_tag_q && rsp_write == answer_write_q));
      held_state_a: assert (u_dut.held_q == held_q);
      held_fields_a: assert (!held_q || (u_dut.held_write_q == held_write_q
                                         && u_dut.held_tag_q == held_tag_q));
    end
  end

  // Every column RAM port is checked directly.
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_col
    logic in_request;

    assign in_request = !held_write_q || held_mask_q[c];

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        perform_columns_a: assert (!perform
                                   || (u_dut.g_col[c].u_ram.req_i == in_request
                                       && u_dut.g_col[c].u_ram.we_i
                                          == (held_write_q && held_mask_q[c])
                                       && (!in_request
                                           || u_dut.g_col[c].u_ram.addr_i == held_row_q)
                                       && (!(held_write_q && held_mask_q[c])
                                           || u_dut.g_col[c].u_ram.wdata_i
                                              == held_wdata_q[c*UnitW+:UnitW])));
        lookup_reads_a: assert (!lk_valid_i
                                || (u_dut.g_col[c].u_ram.req_i && !u_dut.g_col[c].u_ram.we_i
                                    && u_dut.g_col[c].u_ram.addr_i == lk_row_i));
        idle_column_a: assert (lk_valid_i || held_q || !u_dut.g_col[c].u_ram.req_i);
        // Helpers that tie the column copies to the shadow for induction
        column_copy_a: assert (!held_q
                               || (u_dut.col_pend_q[c] == in_request
                                   && u_dut.col_write_q[c] == (held_write_q && held_mask_q[c])
                                   && (!in_request || u_dut.col_row_q[c] == held_row_q)
                                   && (!(held_write_q && held_mask_q[c])
                                       || u_dut.col_wdata_q[c]
                                          == held_wdata_q[c*UnitW+:UnitW])));
        column_idle_a: assert (held_q || (!u_dut.col_pend_q[c] && !u_dut.col_write_q[c]));
      end
    end
  end

endmodule
