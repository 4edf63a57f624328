// Flop-based FIFO with a registered push ready.
`include "pys_lpm_assert.svh"

module pys_lpm_fifo #(
  parameter  int unsigned Width  = 64,
  parameter  int unsigned Depth  = 4,
  localparam int unsigned PtrW   = $clog2(Depth),
  localparam int unsigned LevelW = PtrW + 1
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  logic             push_valid_i,
  output logic             push_ready_o,
  input  logic [Width-1:0] push_data_i,

  output logic             pop_valid_o,
  input  logic             pop_ready_i,
  output logic [Width-1:0] pop_data_o,

  output logic [LevelW-1:0] level_o
);

  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("pys_lpm_fifo Depth must be a power of two of at least 2");
  end

  logic [ Width-1:0] entry_q                                   [Depth];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic              ready_q;  // clear in reset and while full
  logic              push;
  logic              pop;

  // HANDSHAKES
  assign push = push_valid_i & ready_q;
  assign pop  = pop_valid_o & pop_ready_i;

  always_comb begin
    level_d = level_q;
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
      ready_q     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q <= level_d;
      ready_q <= level_d != FullLevel;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_data_i;
    end
  end

  assign push_ready_o = ready_q;
  assign pop_valid_o  = level_q != '0;
  assign pop_data_o   = entry_q[read_ptr_q];
  assign level_o      = level_q;

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CountW = 32;

  logic [CountW-1:0] push_count_q;
  logic [CountW-1:0] pop_count_q;
  logic              tracking_q;
  logic [CountW-1:0] tracked_push_q;  // push count of the tracked element
  logic [ Width-1:0] tracked_data_q;
  logic              tracked_pop;

  // Track the next push as soon as the previous tracked element has left.
  assign tracked_pop = tracking_q && pop && pop_count_q == tracked_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q   <= '0;
      pop_count_q    <= '0;
      tracking_q     <= 1'b0;
      tracked_push_q <= '0;
      tracked_data_q <= '0;
    end else begin
      if (push) begin
        push_count_q <= push_count_q + 1'b1;
      end
      if (pop) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (push && (!tracking_q || tracked_pop)) begin
        tracking_q     <= 1'b1;
        tracked_push_q <= push_count_q;
        tracked_data_q <= push_data_i;
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
      end
    end
  end
`endif

  // ASSERTIONS
  `PYS_ASSERT(level_in_range_a, level_q <= FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_push_when_full_a, push |-> level_q != FullLevel, clk_i, rst_ni)
  `PYS_ASSERT(no_pop_when_empty_a, pop |-> level_q != '0, clk_i, rst_ni)
  `PYS_ASSERT(pointers_match_level_a, (write_ptr_q - read_ptr_q) == PtrW'(level_q), clk_i, rst_ni)
  `PYS_ASSERT(level_matches_a, CountW'(level_q) == push_count_q - pop_count_q, clk_i, rst_ni)
  `PYS_ASSERT(tracked_in_order_a, tracked_pop |-> pop_data_o == tracked_data_q, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(push_valid_known_a, push_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i, clk_i, rst_ni)

endmodule
