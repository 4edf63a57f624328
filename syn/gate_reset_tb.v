// Gate-level check that the synthesized block leaves reset with every control output known.
`timescale 1ps / 1ps

module pys_lpm_gate_reset_tb;

  localparam integer HalfPeriod = 1250;
  localparam integer ResetCycles = 4;
  localparam integer RunCycles = 64;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;
  wire         res_valid;
  wire [ 15:0] res_tag;
  wire [ 19:0] res_next_hop;
  wire [  7:0] res_length;
  wire [  1:0] res_status;
  wire         cmd_tready;
  wire         cpl_tvalid;
  wire [ 63:0] cpl_tdata;
  wire         cpl_tlast;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire [ 31:0] version;
  integer      cycle;
  integer      errors = 0;

  // Every data input is held at zero and every valid low, so only the
  // flops' unknown start values can make an output unknown.
  pys_lpm_top u_top (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .lkp_valid_i        (1'b0),
    .lkp_family_i       (1'b0),
    .lkp_vrf_i          (12'd0),
    .lkp_addr_i         (128'd0),
    .lkp_tag_i          (16'd0),
    .res_valid_o        (res_valid),
    .res_tag_o          (res_tag),
    .res_next_hop_o     (res_next_hop),
    .res_length_o       (res_length),
    .res_status_o       (res_status),
    .s_axis_cmd_tvalid_i(1'b0),
    .s_axis_cmd_tready_o(cmd_tready),
    .s_axis_cmd_tdata_i (64'd0),
    .s_axis_cmd_tlast_i (1'b0),
    .m_axis_cpl_tvalid_o(cpl_tvalid),
    .m_axis_cpl_tready_i(1'b1),
    .m_axis_cpl_tdata_o (cpl_tdata),
    .m_axis_cpl_tlast_o (cpl_tlast),
    .psel_i             (1'b0),
    .penable_i          (1'b0),
    .pwrite_i           (1'b0),
    .paddr_i            (12'd0),
    .pwdata_i           (32'd0),
    .pstrb_i            (4'd0),
    .pprot_i            (3'd0),
    .prdata_o           (prdata),
    .pready_o           (pready),
    .pslverr_o          (pslverr),
    .irq_o              (irq),
    .table_version_o    (version)
  );

  always #HalfPeriod clk = ~clk;

  // CHECK
  // In reset every valid, ready, error and interrupt output must be low and
  // the table version zero. After reset they need only be known.
  task check_known(input integer in_reset);
    begin
      if (^{res_valid, cmd_tready, cpl_tvalid, cpl_tlast, pready, pslverr, irq, version} === 1'bx ||
          (in_reset && {res_valid, cmd_tready, cpl_tvalid, pready, pslverr, irq, version} !== 38'd0))
      begin
        errors = errors + 1;
        $display("FAIL cycle %0d%s: res_valid %b cmd_tready %b cpl_tvalid %b cpl_tlast %b pready %b pslverr %b irq %b version %h",
                 cycle, in_reset ? " in reset" : "", res_valid, cmd_tready, cpl_tvalid, cpl_tlast,
                 pready, pslverr, irq, version);
      end
    end
  endtask

  initial begin
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(1);
    end
    rst_n = 1'b1;
    for (cycle = 0; cycle < RunCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(0);
    end
    if (errors == 0) begin
      $display("PASS: control outputs known in %0d reset cycles and %0d cycles after reset",
               ResetCycles, RunCycles);
    end else begin
      $display("FAIL: %0d cycles with an unknown or wrong control output", errors);
    end
    $finish;
  end

endmodule
