// Formal wrapper of the command intake with a tracked-command scoreboard.
module pys_lpm_cmd_in_props
  import pys_lpm_pkg::*;
#(
  parameter int unsigned QueueDepth = 4,
  localparam int unsigned QueueLevelW = $clog2(QueueDepth) + 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             enable_i,
  input logic             s_axis_cmd_tvalid_i,
  input logic [AxisW-1:0] s_axis_cmd_tdata_i,
  input logic             s_axis_cmd_tlast_i,
  input logic             cmd_ready_i,
  input logic             track_i  // picks the tracked command
);

  logic                   tready;
  logic                   cmd_valid;
  cmd_t                   cmd;
  logic [QueueLevelW-1:0] level;

  pys_lpm_cmd_in #(
    .QueueDepth(QueueDepth)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enable_i           (enable_i),
    .s_axis_cmd_tvalid_i(s_axis_cmd_tvalid_i),
    .s_axis_cmd_tready_o(tready),
    .s_axis_cmd_tdata_i (s_axis_cmd_tdata_i),
    .s_axis_cmd_tlast_i (s_axis_cmd_tlast_i),
    .cmd_valid_o        (cmd_valid),
    .cmd_ready_i        (cmd_ready_i),
    .cmd_o              (cmd),
    .level_o            (level)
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

  // FRAME HEADER
  // The record of a frame carries the header fields of its first beat.
  logic        beat;
  logic        last_beat;
  logic        pop;
  logic        first_q;
  cmd_header_t header_q;
  cmd_header_t header;

  assign beat = s_axis_cmd_tvalid_i && tready;
  assign last_beat = beat && s_axis_cmd_tlast_i;
  assign pop = cmd_valid && cmd_ready_i;
  assign header = first_q ? cmd_header_t'(s_axis_cmd_tdata_i) : header_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (beat) begin
      first_q <= s_axis_cmd_tlast_i;
      if (first_q) begin
        header_q <= header;
      end
    end
  end

  // REFERENCE LEVEL
  logic [QueueLevelW-1:0] model_level_q = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_level_q <= '0;
    end else begin
      model_level_q <= model_level_q + QueueLevelW'(last_beat) - QueueLevelW'(pop);
    end
  end

  // TRACKED COMMAND
  logic                   tracking_q = 1'b0;
  logic                   tracked_done_q = 1'b0;
  cmd_header_t            tracked_q;
  logic [QueueLevelW-1:0] ahead_q;  // records to leave before the tracked one
  logic                   track;
  logic                   tracked_pop;

  assign track = last_beat && track_i && !tracking_q && !tracked_done_q;
  assign tracked_pop = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_done_q <= 1'b0;
    end else begin
      if (track) begin
        tracking_q <= 1'b1;
        tracked_q <= header;
        ahead_q <= model_level_q - QueueLevelW'(pop);
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
        tracked_done_q <= 1'b1;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      tready_needs_enable_a: assert (enable_i || !tready);
      one_record_per_last_a: assert (level == model_level_q);
      tracked_in_order_a: assert (!tracked_pop
                                  || (cmd.op == tracked_q.op && cmd.family == tracked_q.family
                                      && cmd.vrf == tracked_q.vrf && cmd.len == tracked_q.len
                                      && cmd.nh == tracked_q.nh && cmd.tag == tracked_q.tag));
      tracked_inside_a: assert (!tracking_q || ahead_q < model_level_q);
    end
  end

endmodule
