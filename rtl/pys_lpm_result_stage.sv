// Best-match finish, result memory read and result register.
`include "pys_lpm_assert.svh"

module pys_lpm_result_stage
  import pys_lpm_pkg::*;
  import pys_lpm_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic        valid_i,
  // Family, key and level are no longer needed once the walk has ended.
  /* verilator lint_off UNUSEDSIGNAL */
  input walk_state_t state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic        pending_valid_i,
  input pending_t    pending_i,

  output logic                  result_rd_valid_o,
  output logic [ResultIdxW-1:0] result_rd_index_o,
  input  logic [  NextHopW-1:0] result_rd_data_i,

  output logic     res_valid_o,
  output lkp_rsp_t res_o
);

  // FINISH
  best_t            finish_best_d;
  logic             finish_read_d;

  logic             finish_valid_q;
  logic             finish_read_q;
  logic  [TagW-1:0] finish_tag_q;
  best_t            finish_best_q;

  always_comb begin
    finish_best_d = state_i.best;
    if (pending_valid_i) begin
      finish_best_d.value = NextHopW'(pending_index(pending_i));
    end
  end

  assign finish_read_d = valid_i && (state_i.best.kind == BEST_RESULT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= 1'b0;
      finish_read_q  <= 1'b0;
    end else begin
      finish_valid_q <= valid_i;
      finish_read_q  <= finish_read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    finish_tag_q  <= state_i.tag;
    finish_best_q <= finish_best_d;
  end

  // RESULT READ
  logic             read_valid_q;
  logic  [TagW-1:0] read_tag_q;
  best_t            read_best_q;

  assign result_rd_valid_o = finish_read_q;
  assign result_rd_index_o = finish_best_q.value[ResultIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= finish_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_tag_q  <= finish_tag_q;
    read_best_q <= finish_best_q;
  end

  // OUTPUT
  lkp_rsp_t res_d;
  logic     res_valid_q;
  lkp_rsp_t res_q;

  always_comb begin
    res_d.tag      = read_tag_q;
    res_d.next_hop = read_best_q.value;
    res_d.length   = read_best_q.len;
    unique case (read_best_q.kind)
      BEST_DEFAULT: begin
        res_d.status = LKP_DEFAULT;
      end
      BEST_INLINE: begin
        res_d.status = LKP_HIT;
      end
      BEST_RESULT: begin
        res_d.status   = LKP_HIT;
        res_d.next_hop = result_rd_data_i;
      end
      default: begin
        res_d.status   = LKP_MISS;
        res_d.next_hop = '0;
      end
    endcase
    if (!read_valid_q) begin
      res_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q       <= '0;
    end else begin
      res_valid_q <= read_valid_q;
      res_q       <= res_d;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;

  // ASSERTIONS
  `PYS_ASSERT(walk_ended_a, valid_i |-> state_i.next.code == CODE_NONE, clk_i, rst_ni)
  `PYS_ASSERT(pending_after_node_a,
              pending_valid_i |-> valid_i && (state_i.best.kind == BEST_RESULT), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(result_rd_valid_known_a, result_rd_valid_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(result_data_known_a,
                    read_valid_q && (read_best_q.kind == BEST_RESULT) ? result_rd_data_i : '0,
                    clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(res_valid_known_a, res_valid_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(res_known_a, res_o, clk_i, rst_ni)

endmodule
