// Allocator front end whose sweep flag waits for the head-bit sweep of one memory.
module pys_lpm_alloc_front_equiv
  import pys_lpm_pkg::*;
#(
  localparam int unsigned NumMems = AllocMems,
  localparam int unsigned NumOrders = 1 << OrderW,
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned BlockAddrW = ResultPairW,
  localparam int unsigned CursorW = BlockAddrW + 2,
  localparam int unsigned SpareW = 18
) (
  input logic clk_i,
  input logic rst_ni,

  // ALLOCATION
  input  logic       alloc_valid_i,
  output logic       alloc_ready_o,
  input  alloc_req_t alloc_req_i,
  output logic       alloc_rsp_valid_o,
  output alloc_rsp_t alloc_rsp_o,

  // RESERVATIONS
  input  logic [NumStages-1:0][SpareW-1:0] spare_i,
  output logic                             grant_o,
  output logic [   StageW-1:0]             grant_stage_o,
  output logic [    ResvW-1:0]             grant_resv_o,

  // RECLAMATION QUEUE
  input  logic      queued_i,
  input  logic      rc_valid_i,
  output logic      rc_ready_o,
  input  free_req_t rc_req_i,

  // SEQUENCERS
  output logic [   NumMems-1:0]                 seq_alloc_valid_o,
  input  logic [   NumMems-1:0]                 seq_alloc_ready_i,
  output logic [    OrderW-1:0]                 seq_order_o,
  output logic [AllocSizeW-1:0]                 seq_need_o,
  input  logic [   NumMems-1:0]                 seq_answer_valid_i,
  input  logic [   NumMems-1:0]                 seq_answer_ok_i,
  input  logic [   NumMems-1:0][BlockAddrW-1:0] seq_answer_addr_i,
  output logic [   NumMems-1:0]                 seq_free_valid_o,
  input  logic [   NumMems-1:0]                 seq_free_ready_i,
  output logic [   CursorW-1:0]                 seq_free_end_o,
  output logic [   CursorW-1:0]                 seq_free_left_o,
  output logic                                  hold_refill_o,
  output logic [   NumMems-1:0]                 drain_o,
  input  logic [   NumMems-1:0][ NumOrders-1:0] list_valid_i,
  input  logic [   NumMems-1:0][ NumOrders-1:0] ready_orders_i,
  input  logic [   NumMems-1:0][    CountW-1:0] free_count_i,
  input  logic [   NumMems-1:0][    CountW-1:0] big_count_i,
  input  logic [   NumMems-1:0]                 drained_i,
  output logic                                  busy_o,

  // HEAD BITS OF ONE MEMORY
  input  logic                  head_read_i,
  input  logic                  head_write_i,
  input  logic                  head_value_i,
  input  logic [BlockAddrW-1:0] head_addr_i,
  output logic                  head_bit_o,
  input  logic                  others_swept_i  // every other sequencer's flag
);

  logic head_swept;
  logic sweep_done;
  logic front_ready;
  logic ready_late_q;

  // The front end reads its own ready output. Reporting it one cycle late keeps
  // that net from becoming an eqy cut point that would free the request handshake.
  always_ff @(posedge clk_i) begin
    ready_late_q <= front_ready;
  end

  assign alloc_ready_o = ready_late_q;

  // The allocator opens only when every sequencer has swept, so one real sweep
  // and a free input for the rest cover every reachable timing.
  assign sweep_done = head_swept && others_swept_i;

  pys_lpm_alloc_head_bits u_head_bits (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_i      (head_read_i),
    .write_i     (head_write_i),
    .value_i     (head_value_i),
    .addr_i      (head_addr_i),
    .bit_o       (head_bit_o),
    .sweep_done_o(head_swept)
  );

  pys_lpm_alloc_front u_front (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_ready_o     (front_ready),
    .alloc_req_i       (alloc_req_i),
    .alloc_rsp_valid_o (alloc_rsp_valid_o),
    .alloc_rsp_o       (alloc_rsp_o),
    .spare_i           (spare_i),
    .grant_o           (grant_o),
    .grant_stage_o     (grant_stage_o),
    .grant_resv_o      (grant_resv_o),
    .queued_i          (queued_i),
    .rc_valid_i        (rc_valid_i),
    .rc_ready_o        (rc_ready_o),
    .rc_req_i          (rc_req_i),
    .seq_alloc_valid_o (seq_alloc_valid_o),
    .seq_alloc_ready_i (seq_alloc_ready_i),
    .seq_order_o       (seq_order_o),
    .seq_need_o        (seq_need_o),
    .seq_answer_valid_i(seq_answer_valid_i),
    .seq_answer_ok_i   (seq_answer_ok_i),
    .seq_answer_addr_i (seq_answer_addr_i),
    .seq_free_valid_o  (seq_free_valid_o),
    .seq_free_ready_i  (seq_free_ready_i),
    .seq_free_end_o    (seq_free_end_o),
    .seq_free_left_o   (seq_free_left_o),
    .hold_refill_o     (hold_refill_o),
    .drain_o           (drain_o),
    .list_valid_i      (list_valid_i),
    .ready_orders_i    (ready_orders_i),
    .free_count_i      (free_count_i),
    .big_count_i       (big_count_i),
    .drained_i         (drained_i),
    .sweep_done_i      (sweep_done),
    .busy_o            (busy_o)
  );

endmodule
