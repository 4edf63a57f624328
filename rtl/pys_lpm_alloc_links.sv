// List heads and link edits of one memory's free lists.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_links
  import pys_lpm_pkg::*;
#(
  parameter  int unsigned MemIndex   = 0,
  localparam int unsigned NumOrders  = 1 << OrderW,
  localparam int unsigned BlockAddrW = ResultPairW
) (
  input logic clk_i,
  input logic rst_ni,

  // COMMANDS
  input logic read_i,  // link word of addr_i
  input logic write_i,  // link_i to addr_i
  input logic test_i,  // head bit of addr_i
  input logic unlink_i,  // free block addr_i with link_i
  input logic unlink_next_i,  // popped head addr_i, link_i, from its successor
  input logic push_i,  // block addr_i of order_i onto its list
  input logic [BlockAddrW-1:0] addr_i,
  input alloc_link_t link_i,
  input logic [OrderW-1:0] order_i,
  output logic done_o,
  output alloc_link_t read_link_o,
  output logic head_bit_o,
  output logic [OrderW-1:0] unlink_order_o,
  output logic push_dropped_o,  // the last push found its block free already

  // LIST HEADS
  input  logic                                  head_write_i,
  input  logic [    OrderW-1:0]                 head_write_order_i,
  input  logic                                  head_write_valid_i,
  input  logic [BlockAddrW-1:0]                 head_write_addr_i,
  output logic [ NumOrders-1:0]                 head_valid_o,
  output logic [ NumOrders-1:0][BlockAddrW-1:0] head_addr_o,

  // HEAD-BIT SWEEP
  output logic sweep_done_o,

  // UPDATE PORT
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output upd_req_t req_o,
  input  logic     rsp_valid_i,
  input  upd_rsp_t rsp_i
);

  typedef enum logic [3:0] {
    LkIdle,
    LkBusReq,
    LkBusRsp,
    LkHbRead,
    LkHbModify,
    LkUnlink,
    LkUnlinkPrev,
    LkUnlinkNext,
    LkUnlinkNextWrite,
    LkUnlinkHb,
    LkPushHead,
    LkPushLink,
    LkPushWrite,
    LkPushHb
  } link_state_e;

  typedef enum logic [1:0] {
    HbTest,
    HbSet,
    HbClear
  } hb_op_e;

  // LIST HEADS
  logic [ NumOrders-1:0]                 head_valid_q;
  logic [ NumOrders-1:0][BlockAddrW-1:0] head_addr_q;
  logic                                  head_write;
  logic [    OrderW-1:0]                 head_write_order;
  logic                                  head_write_valid;
  logic [BlockAddrW-1:0]                 head_write_addr;

  // EDIT STATE
  link_state_e state_q, state_d;
  link_state_e return_q, return_d;

  // PORT ACCESS
  logic access_write_q, access_write_d;
  logic [BlockAddrW-1:0] access_addr_q, access_addr_d;
  alloc_link_t access_link_q, access_link_d;
  alloc_link_t read_link_q, read_link_d;
  logic        rsp_take;
  alloc_link_t rsp_link;

  // FREE-HEAD BIT
  logic hb_read;
  logic hb_write;
  logic hb_bit;
  hb_op_e hb_op_q, hb_op_d;
  logic [BlockAddrW-1:0] hb_addr_q, hb_addr_d;
  logic hb_bit_q, hb_bit_d;
  logic dropped_q, dropped_d;

  // BLOCK BEING UNLINKED OR PUSHED
  logic [BlockAddrW-1:0] edit_addr_q, edit_addr_d;
  logic [OrderW-1:0] edit_order_q, edit_order_d;
  alloc_link_t unlink_link_q, unlink_link_d;

  pys_lpm_alloc_port #(
    .MemIndex(MemIndex)
  ) u_port (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(req_valid_o),
    .write_i(access_write_q),
    .addr_i (access_addr_q),
    .link_i (access_link_q),
    .req_o  (req_o),
    .rsp_i  (rsp_i),
    .link_o (rsp_link)
  );

  assign req_valid_o = (state_q == LkBusReq);
  assign rsp_take    = (state_q == LkBusRsp) && rsp_valid_i;

  assign hb_read  = (state_q == LkHbRead);
  assign hb_write = (state_q == LkHbModify) && (hb_op_q != HbTest);

  pys_lpm_alloc_head_bits #(
    .IsResult(MemIndex == NumStages)
  ) u_head_bits (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_i      (hb_read),
    .write_i     (hb_write),
    .value_i     (hb_op_q == HbSet),
    .addr_i      (hb_addr_q),
    .bit_o       (hb_bit),
    .sweep_done_o(sweep_done_o)
  );

  // EDITS
  // A return to LkIdle finishes the command, and done_o tells the sequencer in that cycle.
  alloc_link_t new_link;

  always_comb begin
    state_d          = state_q;
    return_d         = return_q;
    access_write_d   = access_write_q;
    access_addr_d    = access_addr_q;
    access_link_d    = access_link_q;
    read_link_d      = read_link_q;
    hb_op_d          = hb_op_q;
    hb_addr_d        = hb_addr_q;
    hb_bit_d         = hb_bit_q;
    dropped_d        = dropped_q;
    edit_addr_d      = edit_addr_q;
    edit_order_d     = edit_order_q;
    unlink_link_d    = unlink_link_q;
    head_write       = head_write_i;
    head_write_order = head_write_order_i;
    head_write_valid = head_write_valid_i;
    head_write_addr  = head_write_addr_i;
    new_link         = '0;

    unique case (state_q)
      // COMMAND INTAKE
      LkIdle: begin
        return_d = LkIdle;
        if (read_i || write_i || test_i || unlink_i || unlink_next_i || push_i) begin
          dropped_d = 1'b0;
        end
        if (read_i || write_i) begin
          access_write_d = write_i;
          access_addr_d  = addr_i;
          state_d        = LkBusReq;
          if (write_i) begin
            access_link_d = link_i;
          end
        end else if (test_i) begin
          hb_op_d   = HbTest;
          hb_addr_d = addr_i;
          state_d   = LkHbRead;
        end else if (unlink_i || unlink_next_i) begin
          edit_addr_d   = addr_i;
          unlink_link_d = link_i;
          state_d       = unlink_i ? LkUnlink : LkUnlinkNext;
        end else if (push_i) begin
          edit_addr_d  = addr_i;
          edit_order_d = order_i;
          hb_op_d      = HbTest;
          hb_addr_d    = addr_i;
          return_d     = LkPushHead;
          state_d      = LkHbRead;
        end
      end

      // PORT ACCESS
      LkBusReq: begin
        if (req_ready_i) begin
          state_d = LkBusRsp;
        end
      end

      LkBusRsp: begin
        if (rsp_take) begin
          read_link_d = rsp_link;
          state_d     = return_q;
        end
      end

      // FREE-HEAD BIT
      LkHbRead: begin
        state_d = LkHbModify;
      end

      LkHbModify: begin
        hb_bit_d = hb_bit;
        state_d  = return_q;
      end

      // UNLINK
      LkUnlink: begin
        if (unlink_link_q.prev_valid) begin
          access_write_d = 1'b0;
          access_addr_d  = unlink_link_q.prev;
          return_d       = LkUnlinkPrev;
          state_d        = LkBusReq;
        end else begin
          head_write       = 1'b1;
          head_write_order = unlink_link_q.order;
          head_write_valid = unlink_link_q.next_valid;
          head_write_addr  = unlink_link_q.next;
          state_d          = LkUnlinkNext;
        end
      end

      LkUnlinkPrev: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.next_valid = unlink_link_q.next_valid;
        access_link_d.next       = unlink_link_q.next;
        return_d                 = LkUnlinkNext;
        state_d                  = LkBusReq;
      end

      LkUnlinkNext: begin
        if (unlink_link_q.next_valid) begin
          access_write_d = 1'b0;
          access_addr_d  = unlink_link_q.next;
          return_d       = LkUnlinkNextWrite;
          state_d        = LkBusReq;
        end else begin
          state_d = LkUnlinkHb;
        end
      end

      LkUnlinkNextWrite: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.prev_valid = unlink_link_q.prev_valid;
        access_link_d.prev       = unlink_link_q.prev;
        return_d                 = LkUnlinkHb;
        state_d                  = LkBusReq;
      end

      LkUnlinkHb: begin
        hb_op_d   = HbClear;
        hb_addr_d = edit_addr_q;
        return_d  = LkIdle;
        state_d   = LkHbRead;
      end

      // PUSH
      // A block whose head bit is set is free already, so pushing it would corrupt its list
      LkPushHead: begin
        if (hb_bit_q) begin
          dropped_d = 1'b1;
          state_d   = LkIdle;
        end else if (head_valid_q[edit_order_q]) begin
          access_write_d = 1'b0;
          access_addr_d  = head_addr_q[edit_order_q];
          return_d       = LkPushLink;
          state_d        = LkBusReq;
        end else begin
          state_d = LkPushWrite;
        end
      end

      LkPushLink: begin
        access_write_d           = 1'b1;
        access_link_d            = read_link_q;
        access_link_d.prev_valid = 1'b1;
        access_link_d.prev       = edit_addr_q;
        return_d                 = LkPushWrite;
        state_d                  = LkBusReq;
      end

      LkPushWrite: begin
        new_link.order      = edit_order_q;
        new_link.next_valid = head_valid_q[edit_order_q];
        new_link.next       = head_addr_q[edit_order_q];
        access_write_d      = 1'b1;
        access_addr_d       = edit_addr_q;
        access_link_d       = new_link;
        return_d            = LkPushHb;
        state_d             = LkBusReq;
      end

      LkPushHb: begin
        hb_op_d   = HbSet;
        hb_addr_d = edit_addr_q;
        return_d  = LkIdle;
        state_d   = LkHbRead;
      end

      default: begin
        state_d = LkIdle;
      end
    endcase
  end

  assign done_o = (state_q != LkIdle) && (state_d == LkIdle);

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q                    <= LkIdle;
      return_q                   <= LkIdle;
      dropped_q                  <= 1'b0;
      head_valid_q               <= '0;
      head_valid_q[BankMaxOrder] <= 1'b1;
      head_addr_q                <= '0;
    end else begin
      state_q   <= state_d;
      return_q  <= return_d;
      dropped_q <= dropped_d;

      if (head_write) begin
        head_valid_q[head_write_order] <= head_write_valid;
        head_addr_q[head_write_order]  <= head_write_addr;
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    access_write_q <= access_write_d;
    access_addr_q  <= access_addr_d;
    access_link_q  <= access_link_d;
    read_link_q    <= read_link_d;
    hb_op_q        <= hb_op_d;
    hb_addr_q      <= hb_addr_d;
    hb_bit_q       <= hb_bit_d;
    edit_addr_q    <= edit_addr_d;
    edit_order_q   <= edit_order_d;
    unlink_link_q  <= unlink_link_d;
  end

  // OUTPUTS
  assign read_link_o    = read_link_q;
  assign head_bit_o     = hb_bit_q;
  assign unlink_order_o = unlink_link_q.order;
  assign push_dropped_o = dropped_q;
  assign head_valid_o   = head_valid_q;
  assign head_addr_o    = head_addr_q;

  // ASSERTIONS
  `PYS_ASSERT(req_stable_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `PYS_ASSERT(rsp_expected_a, rsp_valid_i |-> state_q == LkBusRsp, clk_i, rst_ni)
  `PYS_ASSERT(
      command_idle_a,
      read_i || write_i || test_i || unlink_i || unlink_next_i || push_i |-> state_q == LkIdle,
      clk_i, rst_ni)
  `PYS_ASSERT(command_one_a, $onehot0({read_i, write_i, test_i, unlink_i, unlink_next_i, push_i}),
              clk_i, rst_ni)
  `PYS_ASSERT(head_write_idle_a, head_write_i |-> state_q == LkIdle, clk_i, rst_ni)
  `PYS_ASSERT(
      push_head_order_a,
      state_q == LkPushLink |-> read_link_q.order == edit_order_q && !read_link_q.prev_valid,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_prev_a,
      state_q == LkUnlinkPrev |-> read_link_q.order == unlink_link_q.order && read_link_q.next_valid && read_link_q.next == edit_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_next_a,
      state_q == LkUnlinkNextWrite |-> read_link_q.order == unlink_link_q.order && read_link_q.prev_valid && read_link_q.prev == edit_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(
      unlink_head_a,
      state_q == LkUnlink && !unlink_link_q.prev_valid |-> head_valid_q[unlink_link_q.order] && head_addr_q[unlink_link_q.order] == edit_addr_q,
      clk_i, rst_ni)
  `PYS_ASSERT(set_was_clear_a, state_q == LkHbModify && hb_op_q == HbSet |-> !hb_bit, clk_i,
              rst_ni)
  `PYS_ASSERT(clear_was_set_a, state_q == LkHbModify && hb_op_q == HbClear |-> hb_bit, clk_i,
              rst_ni)
  `PYS_ASSERT(link_state_known_a, !$isunknown(state_q), clk_i, rst_ni)

endmodule
