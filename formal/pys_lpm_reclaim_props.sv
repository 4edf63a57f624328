// Formal wrapper of the reclamation queue with a tracked-free scoreboard.
module pys_lpm_reclaim_props
  import pys_lpm_pkg::*;
#(
  parameter int unsigned Depth = 2,
  localparam int unsigned LevelW = $clog2(Depth) + 2,
  localparam int unsigned AgeW = 8,
  localparam int unsigned DataW = 2
) (
  input logic      clk_i,
  input logic      rst_ni,
  input logic      free_valid_i,
  input free_req_t free_req_raw_i,
  input logic      out_ready_i,
  input logic      track_i,  // picks the tracked free
  input logic      drain_i   // out_ready_i high from the first cycle it is seen
);

  // An entry leaves no earlier than one cycle past the lookup latency.
  localparam logic [AgeW-1:0] MinAge = AgeW'(LookupLatency + 1);
  // Each entry ahead, and an immediate free between any two pops, adds a cycle.
  localparam logic [AgeW-1:0] MaxAge = AgeW'(LookupLatency + 1 + 2 * Depth);

  // NARROW PAYLOAD
  // Only the low DataW address bits and the deferred flag are free, and the other
  // fields are zero. The queue treats every bit alike, and the full width makes
  // the 47-cycle latency too deep to search.
  free_req_t free_req;

  always_comb begin
    free_req = '0;
    free_req.addr = AllocAddrW'(free_req_raw_i.addr[DataW-1:0]);
    free_req.deferred = free_req_raw_i.deferred;
  end

  logic      free_ready;
  logic      out_valid;
  free_req_t out_req;
  logic      empty;
  logic [$clog2(Depth):0] level;

  pys_lpm_reclaim #(
    .Depth(Depth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(free_valid_i),
    .free_ready_o(free_ready),
    .free_req_i  (free_req),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready_i),
    .out_req_o   (out_req),
    .empty_o     (empty),
    .level_o     (level)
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

  // HANDSHAKES
  logic push;
  logic push_deferred;
  logic pop;
  logic pop_deferred;

  assign push = free_valid_i && free_ready;
  assign push_deferred = push && free_req.deferred;
  assign pop = out_valid && out_ready_i;
  assign pop_deferred = pop && out_req.deferred;

  // DRAIN MODE
  // Once drain_i is seen, the downstream is ready in every later cycle.
  logic draining_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (drain_i) begin
      draining_q <= 1'b1;
    end
  end

  always_comb begin
    if (draining_q) begin
      assume (out_ready_i);
    end
  end

  // REFERENCE LEVEL
  logic [LevelW-1:0] model_level_q = '0;  // deferred entries held
  logic              model_slot_q = 1'b0;  // immediate entry held

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_level_q <= '0;
      model_slot_q <= 1'b0;
    end else begin
      model_level_q <= model_level_q + LevelW'(push_deferred) - LevelW'(pop_deferred);
      if (push && !free_req.deferred) begin
        model_slot_q <= 1'b1;
      end else if (pop && !out_req.deferred) begin
        model_slot_q <= 1'b0;
      end
    end
  end

  // TRACKED FREE
  logic              tracking_q = 1'b0;
  logic              tracked_done_q = 1'b0;
  free_req_t         tracked_req_q;
  logic [LevelW-1:0] ahead_q;  // deferred entries to leave before the tracked one
  logic [AgeW-1:0]   age_q;
  logic              track;
  logic              tracked_pop;

  assign track = push && track_i && !tracking_q && !tracked_done_q;
  assign tracked_pop = tracking_q && pop && (out_req.deferred == tracked_req_q.deferred)
                    && (!tracked_req_q.deferred || ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_done_q <= 1'b0;
    end else begin
      if (track) begin
        tracking_q <= 1'b1;
        tracked_req_q <= free_req;
        ahead_q <= model_level_q - LevelW'(pop_deferred);
        age_q <= AgeW'(1);
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
        tracked_done_q <= 1'b1;
      end else if (tracking_q) begin
        if (pop_deferred) begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  // DRAIN TIMER
  // Age of the tracked free counted from the later of its push and drain start.
  logic [AgeW-1:0] drain_age_q;

  always_ff @(posedge clk_i) begin
    if (track || (tracking_q && !draining_q)) begin
      drain_age_q <= AgeW'(1);
    end else if (tracking_q && drain_age_q != '1) begin
      drain_age_q <= drain_age_q + 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      tracked_same_a: assert (!tracked_pop || out_req == tracked_req_q);
      deferred_ripe_a: assert (!(tracked_pop && tracked_req_q.deferred) || age_q >= MinAge);
      tracked_inside_a: assert (!(tracking_q && tracked_req_q.deferred) || ahead_q < model_level_q);
      tracked_slot_a: assert (!(tracking_q && !tracked_req_q.deferred) || model_slot_q);
      level_range_a: assert (model_level_q <= LevelW'(Depth));
      ready_when_full_a: assert (!(free_ready && free_req.deferred
                                   && model_level_q == LevelW'(Depth)));
      ready_when_slot_full_a: assert (!(free_ready && !free_req.deferred && model_slot_q));
      empty_a: assert (empty == (model_level_q == '0 && !model_slot_q));
      level_a: assert (LevelW'(level) == model_level_q);
      released_in_time_a: assert (!(tracking_q && draining_q) || drain_age_q <= MaxAge);
    end
  end

endmodule
