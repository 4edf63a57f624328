// Gate-level top-level test of the synthesized block against reference-model vectors.
`timescale 1ps / 1ps

module pys_lpm_gate_test_tb;

  localparam integer HalfPeriod = 1250;
  localparam integer Settle = 625;
  localparam integer ResetCycles = 4;
  localparam integer Latency = 46;
  localparam integer ReadyTimeout = 6000;  // sweep of at most 4,096 cycles, then queued commands
  localparam integer SyncTimeout = 4000;
  localparam integer QueueDepth = 256;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;
  reg          lkp_valid = 1'b0;
  reg          lkp_family = 1'b0;
  reg  [ 11:0] lkp_vrf = 12'd0;
  reg  [127:0] lkp_addr = 128'd0;
  reg  [ 15:0] lkp_tag = 16'd0;
  reg          cmd_tvalid = 1'b0;
  reg  [ 63:0] cmd_tdata = 64'd0;
  reg          cmd_tlast = 1'b0;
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

  pys_lpm_top u_top (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .lkp_valid_i        (lkp_valid),
    .lkp_family_i       (lkp_family),
    .lkp_vrf_i          (lkp_vrf),
    .lkp_addr_i         (lkp_addr),
    .lkp_tag_i          (lkp_tag),
    .res_valid_o        (res_valid),
    .res_tag_o          (res_tag),
    .res_next_hop_o     (res_next_hop),
    .res_length_o       (res_length),
    .res_status_o       (res_status),
    .s_axis_cmd_tvalid_i(cmd_tvalid),
    .s_axis_cmd_tready_o(cmd_tready),
    .s_axis_cmd_tdata_i (cmd_tdata),
    .s_axis_cmd_tlast_i (cmd_tlast),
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

  // EXPECTED VALUES
  reg     [63:0] cpl_expect       [0:QueueDepth-1];
  reg     [45:0] res_expect       [0:QueueDepth-1];  // tag, next hop, length, status
  integer        res_issue        [0:QueueDepth-1];
  integer        cpl_head = 0;
  integer        cpl_tail = 0;
  integer        res_head = 0;
  integer        res_tail = 0;
  integer        cycle = 0;
  integer        errors = 0;
  integer        completions = 0;
  integer        results = 0;
  reg            out_of_reset = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // MONITORS
  // Outputs are sampled a quarter cycle after the falling edge, where the
  // stimulus changes, so zero-delay cells have settled on both edges.
  always @(negedge clk) begin
    #Settle;
    if (out_of_reset) begin
      if (^{res_valid, cmd_tready, cpl_tvalid, cpl_tlast, pready, pslverr, irq, version} === 1'bx) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: unknown control output (res_valid %b cmd_tready %b cpl_tvalid %b cpl_tlast %b pready %b pslverr %b irq %b version %h)",
                 cycle, res_valid, cmd_tready, cpl_tvalid, cpl_tlast, pready, pslverr, irq, version);
      end

      if (cpl_tvalid === 1'b1) begin
        completions = completions + 1;
        if (cpl_head == cpl_tail) begin
          errors = errors + 1;
          $display("FAIL cycle %0d: unexpected completion %h", cycle, cpl_tdata);
        end else begin
          if (cpl_tdata !== cpl_expect[cpl_head % QueueDepth] || cpl_tlast !== 1'b1) begin
            errors = errors + 1;
            $display("FAIL cycle %0d: completion %h last %b, expected %h", cycle, cpl_tdata, cpl_tlast,
                     cpl_expect[cpl_head%QueueDepth]);
          end
          cpl_head = cpl_head + 1;
        end
      end

      if (res_valid === 1'b1) begin
        results = results + 1;
        if (res_head == res_tail) begin
          errors = errors + 1;
          $display("FAIL cycle %0d: unexpected result tag %h", cycle, res_tag);
        end else begin
          if ({res_tag, res_next_hop, res_length, res_status} !== res_expect[res_head%QueueDepth] ||
              cycle != res_issue[res_head%QueueDepth] + Latency) begin
            errors = errors + 1;
            $display("FAIL cycle %0d: result tag %h next hop %h length %0d status %0d, expected %h in cycle %0d",
                     cycle, res_tag, res_next_hop, res_length, res_status,
                     res_expect[res_head%QueueDepth], res_issue[res_head%QueueDepth] + Latency);
          end
          res_head = res_head + 1;
        end
      end
    end
  end

  // STIMULUS
  integer         file;
  integer         count;
  integer         wait_cycles;
  reg     [8*8:1] word;
  reg     [ 63:0] value;
  reg     [ 31:0] number;
  reg     [127:0] address;
  reg     [ 15:0] tag;
  reg     [ 19:0] next_hop;
  reg     [  7:0] length;
  reg     [  1:0] status;
  reg     [ 11:0] vrf;
  reg             family;
  reg             last;
  reg     [8*256:1] path;
  reg             running;

  task fail(input [8*64:1] text);
    begin
      errors = errors + 1;
      $display("FAIL cycle %0d: %0s", cycle, text);
      running = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: no +vectors=<file> given");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %0s", path);
      $finish;
    end

    // RESET
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    out_of_reset = 1'b1;

    // VECTORS
    running = 1'b1;
    while (running) begin
      count = $fscanf(file, "%s", word);
      if (count != 1) begin
        fail("vector file ends without an end line");
      end else if (word == "cpl") begin
        count = $fscanf(file, "%h", value);
        cpl_expect[cpl_tail%QueueDepth] = value;
        cpl_tail = cpl_tail + 1;
      end else if (word == "beat") begin
        count = $fscanf(file, "%d %h", last, value);
        @(negedge clk);
        lkp_valid  = 1'b0;
        cmd_tvalid = 1'b1;
        cmd_tdata  = value;
        cmd_tlast  = last;
        wait_cycles = 0;
        #Settle;
        while (cmd_tready !== 1'b1 && wait_cycles < ReadyTimeout) begin
          @(negedge clk);
          #Settle;
          wait_cycles = wait_cycles + 1;
        end
        if (wait_cycles >= ReadyTimeout) fail("command beat not taken");
      end else if (word == "sync") begin
        count = $fscanf(file, "%h", number);
        @(negedge clk);
        cmd_tvalid  = 1'b0;
        wait_cycles = 0;
        while ((cpl_head != cpl_tail || version !== number) && wait_cycles < SyncTimeout) begin
          @(negedge clk);
          wait_cycles = wait_cycles + 1;
        end
        if (wait_cycles >= SyncTimeout) fail("completions or table version missing");
      end else if (word == "lookup") begin
        count = $fscanf(file, "%d %h %h %h %h %h %d", family, vrf, address, tag, next_hop, length, status);
        @(negedge clk);
        cmd_tvalid = 1'b0;
        lkp_valid  = 1'b1;
        lkp_family = family;
        lkp_vrf    = vrf;
        lkp_addr   = address;
        lkp_tag    = tag;
        res_expect[res_tail%QueueDepth] = {tag, next_hop, length, status};
        res_issue[res_tail%QueueDepth]  = cycle;
        res_tail = res_tail + 1;
      end else if (word == "drain") begin
        @(negedge clk);
        lkp_valid   = 1'b0;
        wait_cycles = 0;
        while (res_head != res_tail && wait_cycles < 2 * Latency) begin
          @(negedge clk);
          wait_cycles = wait_cycles + 1;
        end
        if (res_head != res_tail) fail("results missing");
      end else if (word == "end") begin
        running = 1'b0;
      end else begin
        fail("vector line not understood");
      end
    end

    // VERDICT
    repeat (Latency) @(negedge clk);
    if (cpl_head != cpl_tail || res_head != res_tail) begin
      errors = errors + 1;
      $display("FAIL: %0d completions and %0d results still expected", cpl_tail - cpl_head, res_tail - res_head);
    end
    if (errors == 0) begin
      $display("PASS: %0d completions and %0d results matched the reference model in %0d cycles",
               completions, results, cycle);
    end else begin
      $display("FAIL: %0d errors in %0d cycles", errors, cycle);
    end
    $finish;
  end

endmodule
