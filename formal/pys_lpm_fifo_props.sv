// Formal wrapper of the command FIFO with a tracked-element scoreboard.
module pys_lpm_fifo_props #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 8,
  localparam int unsigned LevelW = $clog2(Depth) + 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             push_valid_i,
  input logic [Width-1:0] push_data_i,
  input logic             pop_ready_i,
  input logic             track_i  // picks the tracked push
);

  logic              push_ready;
  logic              pop_valid;
  logic [Width-1:0]  pop_data;
  logic [LevelW-1:0] level;
  logic              push;
  logic              pop;

  pys_lpm_fifo #(
    .Width(Width),
    .Depth(Depth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .level_o     (level)
  );

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  // RESET
  // The first cycle is in reset, and reset is not asserted again.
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

  // REFERENCE LEVEL
  logic [LevelW-1:0] model_level_q = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_level_q <= '0;
    end else begin
      model_level_q <= model_level_q + LevelW'(push) - LevelW'(pop);
    end
  end

  // TRACKED ELEMENT
  logic              tracking_q = 1'b0;
  logic              tracked_done_q = 1'b0;
  logic [Width-1:0]  tracked_data_q;
  logic [LevelW-1:0] ahead_q;  // elements to leave before the tracked one
  logic              track;
  logic              tracked_pop;

  assign track = push && track_i && !tracking_q && !tracked_done_q;
  assign tracked_pop = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_done_q <= 1'b0;
    end else begin
      if (track) begin
        tracking_q <= 1'b1;
        tracked_data_q <= push_data_i;
        ahead_q <= level - LevelW'(pop);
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
      level_matches_a: assert (level == model_level_q);
      level_in_range_a: assert (level <= LevelW'(Depth));
      no_push_when_full_a: assert (!(push_ready && level == LevelW'(Depth)));
      no_pop_when_empty_a: assert (!(pop_valid && level == '0));
      tracked_in_order_a: assert (!tracked_pop || pop_data == tracked_data_q);
      tracked_inside_a: assert (!tracking_q || ahead_q < level);
    end
  end

endmodule
