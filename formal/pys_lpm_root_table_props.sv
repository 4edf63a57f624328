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
  input logic [RootW-1:0]    up_wdata_i,
  input logic [UpdSrcW-1:0]  up_tag_i
);

  logic               up_ready;
  logic               rsp_valid;
  logic [UpdSrcW-1:0] rsp_tag;
  logic               rsp_write;
  logic               up_stall;
  logic [RootW-1:0]   rdata;

  pys_lpm_root_table u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (lk_valid_i),
    .lk_index_i    (lk_index_i),
    .up_valid_i    (up_valid_i),
    .up_ready_o    (up_ready),
    .up_tag_i      (up_tag_i),
    .bus_write_i   (up_write_i),
    .bus_index_i   (up_index_i),
    .bus_wdata_i   (up_wdata_i),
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

  // SHADOW OF THE HELD REQUEST
  logic                take;
  logic                perform;
  logic                held_q = 1'b0;
  logic                held_write_q;
  logic [RootIdxW-1:0] held_index_q;
  logic [RootW-1:0]    held_wdata_q;
  logic [UpdSrcW-1:0]  held_tag_q;
  logic                answer_q = 1'b0;
  logic                answer_write_q;
  logic [UpdSrcW-1:0]  answer_tag_q;
  logic                written_q = 1'b0;
  logic [RootIdxW-1:0] written_index_q;

  assign take    = up_valid_i && up_ready;
  assign perform = held_q && !lk_valid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q    <= 1'b0;
      answer_q  <= 1'b0;
      written_q <= 1'b0;
    end else begin
      answer_q  <= perform;
      written_q <= perform && held_write_q;
      if (perform) begin
        held_q          <= 1'b0;
        answer_write_q  <= held_write_q;
        answer_tag_q    <= held_tag_q;
        written_index_q <= held_index_q;
      end
      if (take) begin
        held_q       <= 1'b1;
        held_write_q <= up_write_i;
        held_index_q <= up_index_i;
        held_wdata_q <= up_wdata_i;
        held_tag_q   <= up_tag_i;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ready_rule_a: assert (up_ready == (!held_q || !lk_valid_i));
      stall_rule_a: assert (up_stall == (held_q && lk_valid_i));
      perform_entry_a: assert (!perform
                               || (u_dut.u_ram.req_i && u_dut.u_ram.we_i == held_write_q
                                   && u_dut.u_ram.addr_i == held_index_q
                                   && (!held_write_q || u_dut.u_ram.wdata_i == held_wdata_q)));
      lookup_reads_a: assert (!lk_valid_i
                              || (u_dut.u_ram.req_i && !u_dut.u_ram.we_i
                                  && u_dut.u_ram.addr_i == lk_index_i));
      idle_entry_a: assert (lk_valid_i || held_q || !u_dut.u_ram.req_i);
      write_sets_valid_a: assert (!written_q || u_dut.valid_q[written_index_q]);
      answer_a: assert (rsp_valid == answer_q);
      answer_fields_a: assert (!answer_q || (rsp_tag == answer_tag_q && rsp_write == answer_write_q));
      // Helpers that tie the held register to the shadow for induction
      held_copy_a: assert (u_dut.held_q == held_q
                           && (!held_q || (u_dut.held_write_q == held_write_q
                                           && u_dut.held_read_q == !held_write_q
                                           && u_dut.held_index_q == held_index_q
                                           && u_dut.held_tag_q == held_tag_q
                                           && (!held_write_q
                                               || u_dut.held_wdata_q == held_wdata_q))));
      held_idle_a: assert (held_q || (!u_dut.held_write_q && !u_dut.held_read_q));
    end
  end

endmodule
