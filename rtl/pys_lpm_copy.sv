// Array copier: row-wise copy of a node or result array with one element inserted or removed.
`include "pys_lpm_assert.svh"

module pys_lpm_copy
  import pys_lpm_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // COPY REQUEST
  input  logic      copy_valid_i,
  output logic      copy_ready_o,
  input  copy_req_t copy_i,
  output logic      done_o,

  // UPDATE BUS
  output logic     req_valid_o,
  input  logic     req_ready_i,
  output upd_req_t req_o,
  input  logic     rsp_valid_i,
  // The answer source is read only by assertions
  // verilator lint_off UNUSEDSIGNAL
  input  upd_rsp_t rsp_i
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned AddrW = AllocAddrW + 1;  // room for the end of a range
  localparam int unsigned CountW = 14;  // units of one array
  localparam int unsigned PieceW = 5;  // 0 to 16 units
  localparam int unsigned ColW = 4;
  localparam int unsigned RingSlots = 64;
  localparam int unsigned RingPtrW = 6;
  localparam int unsigned RingRowW = 3;
  localparam int unsigned FillW = 7;
  localparam int unsigned BankRowW = 16;  // units per bank row
  localparam int unsigned ResultRowW = ResultLanes;  // entries per result row
  localparam int unsigned PieceSlots = 4;  // pieces issued and not yet captured
  localparam int unsigned PiecePtrW = 2;
  localparam int unsigned PieceCountW = 3;
  localparam int unsigned WritePendW = 2;  // the memory holds at most two requests

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COPY,
    ST_FENCE,
    ST_EMPTY
  } state_e;

  typedef enum logic [1:0] {
    PH_HEAD,    // source elements before the edit point
    PH_INSERT,  // the inserted element
    PH_TAIL,    // source elements after the edit point
    PH_END
  } phase_e;

  // UNIT ADDRESS HELPERS
  function automatic logic [AddrW-1:0] scale(input logic [AddrW-1:0] value,
                                             input logic [4:0] elem_size);
    unique case (elem_size)
      5'd16:   return value << 4;
      5'd4:    return value << 2;
      default: return value;
    endcase
  endfunction

  function automatic logic [UpdRowW-1:0] row_of(input logic [AddrW-1:0] addr,
                                                input logic is_result);
    return is_result ? UpdRowW'(addr >> 3) : UpdRowW'(addr >> 4);
  endfunction

  function automatic logic [ColW-1:0] col_of(input logic [ColW-1:0] low_bits,
                                             input logic is_result);
    return is_result ? {1'b0, low_bits[2:0]} : low_bits;
  endfunction

  state_e                   state_q;
  state_e                   state_d;
  logic                     ready_q;
  logic                     result_q;
  logic   [     StageW-1:0] stage_q;
  logic   [     StageW-1:0] src_stage_q;
  logic   [            4:0] elem_q;
  edit_e                    edit_q;
  logic   [     PieceW-1:0] row_units;
  logic   [   RingRowW-1:0] ring_last_row;

  // SOURCE WALK
  phase_e                   phase_q;
  phase_e                   phase_d;
  logic   [      AddrW-1:0] src_q;
  logic   [      AddrW-1:0] src_d;
  logic   [     CountW-1:0] left_q;
  logic   [     CountW-1:0] left_d;
  logic   [      AddrW-1:0] tail_src_q;
  logic   [     CountW-1:0] tail_len_q;
  logic   [       RowW-1:0] insert_q;

  // DESTINATION
  logic   [    UpdRowW-1:0] dst_row_q;
  logic   [    UpdRowW-1:0] first_row_q;
  logic   [    UpdRowW-1:0] last_row_q;
  logic   [       ColW-1:0] first_col_q;
  logic   [       ColW-1:0] last_col_q;

  // PIECES IN FLIGHT
  // Read answers come back in order but after a varying number of cycles, so
  // issued pieces wait here until their data arrives.
  logic                     queue_insert_q                               [PieceSlots];
  logic   [       ColW-1:0] queue_col_q                                  [PieceSlots];
  logic   [     PieceW-1:0] queue_len_q                                  [PieceSlots];
  logic   [  PiecePtrW-1:0] queue_head_q;
  logic   [  PiecePtrW-1:0] queue_tail_q;
  logic   [PieceCountW-1:0] queue_count_q;
  logic   [      FillW-1:0] queue_units_q;  // units of all queued pieces
  logic                     read_answer;
  logic                     pop;
  logic   [ WritePendW-1:0] write_pend_q;
  logic                     write_answer;

  // CAPTURE AND RING
  logic                     captured_valid_q;
  logic   [       ColW-1:0] captured_col_q;
  logic   [     PieceW-1:0] captured_len_q;
  logic   [       RowW-1:0] captured_data_q;
  logic   [      UnitW-1:0] ring_q                                       [ RingSlots];
  logic   [   RingPtrW-1:0] ring_write_q;
  logic   [   RingRowW-1:0] ring_read_q;
  logic   [      FillW-1:0] fill_q;
  logic   [      FillW-1:0] fill_d;
  logic                     read_held_q;

  // REQUEST DERIVED VALUES
  logic                     req_is_result;
  logic   [       ColW-1:0] req_dst_col;
  logic   [      AddrW-1:0] req_units;
  logic   [      AddrW-1:0] req_edit;
  logic   [      AddrW-1:0] req_elem;
  logic   [      AddrW-1:0] req_out_units;
  logic   [      AddrW-1:0] req_head_len;
  logic   [      AddrW-1:0] req_tail_src;
  logic   [      AddrW-1:0] req_tail_len;
  logic   [      AddrW-1:0] req_dst_last;
  phase_e                   req_phase;
  logic                     accept;

  // PER-CYCLE CONTROL
  phase_e                   after_head;
  phase_e                   after_insert;
  logic   [       ColW-1:0] piece_col;
  logic   [     PieceW-1:0] piece_room;
  logic   [     PieceW-1:0] piece_len;
  logic   [      FillW-1:0] occupancy;
  logic                     credit_ok;
  logic                     read_ready;
  logic                     write_ready;
  logic                     flush_ok;
  logic                     choose_write;
  logic                     choose_read;
  logic                     read_taken;
  logic                     write_taken;
  logic                     insert_issue;
  logic                     piece_issue;
  logic                     last_write;
  logic   [UnitsPerRow-1:0] write_mask;
  logic   [       RowW-1:0] write_data;

  // APPEND
  logic   [      UnitW-1:0] unit_in                                      [  BankRowW];
  logic   [      UnitW-1:0] rotated                                      [  BankRowW];
  logic   [       ColW-1:0] rotate;
  logic   [     RingPtrW:0] ring_write_sum;
  logic   [   RingPtrW-1:0] ring_write_next;

  assign row_units = result_q ? PieceW'(ResultRowW) : PieceW'(BankRowW);
  assign ring_last_row = result_q ? RingRowW'(RingSlots / ResultRowW - 1)
                       : RingRowW'(RingSlots / BankRowW - 1);

  // REQUEST DECODE
  assign req_is_result = (copy_i.mem == MEM_RESULT);
  assign req_dst_col = col_of(copy_i.dst_addr[ColW-1:0], req_is_result);

  always_comb begin
    req_elem      = req_is_result ? AddrW'(1) : AddrW'(copy_i.elem_size);
    req_units     = scale(AddrW'(copy_i.count), req_elem[4:0]);
    req_edit      = scale(AddrW'(copy_i.edit_index), req_elem[4:0]);
    req_out_units = req_units;
    req_head_len  = req_units;
    req_tail_src  = AddrW'(copy_i.src_addr) + req_edit;
    req_tail_len  = '0;
    unique case (copy_i.edit)
      EDIT_INSERT: begin
        req_out_units = req_units + req_elem;
        req_head_len  = req_edit;
        req_tail_len  = req_units - req_edit;
      end
      EDIT_REMOVE: begin
        req_out_units = req_units - req_elem;
        req_head_len  = req_edit;
        req_tail_src  = req_tail_src + req_elem;
        req_tail_len  = req_units - req_edit - req_elem;
      end
      default: begin
      end
    endcase
    req_dst_last = AddrW'(copy_i.dst_addr) + req_out_units - 1'b1;

    if (req_head_len != '0) begin
      req_phase = PH_HEAD;
    end else if (copy_i.edit == EDIT_INSERT) begin
      req_phase = PH_INSERT;
    end else if (req_tail_len != '0) begin
      req_phase = PH_TAIL;
    end else begin
      req_phase = PH_END;
    end
  end

  // The request port stays closed in reset and opens one cycle after it.
  assign copy_ready_o = ready_q;
  assign accept       = copy_valid_i && copy_ready_o;

  // PIECE SELECTION
  // A piece is the run of source units taken from one row, or the inserted
  // element. It enters the ring two cycles after it leaves the queue.
  always_comb begin
    if (edit_q == EDIT_INSERT) begin
      after_head = PH_INSERT;
    end else if ((edit_q == EDIT_REMOVE) && (tail_len_q != '0)) begin
      after_head = PH_TAIL;
    end else begin
      after_head = PH_END;
    end
    after_insert = (tail_len_q != '0) ? PH_TAIL : PH_END;
  end

  assign piece_col = (phase_q == PH_INSERT) ? '0 : col_of(src_q[ColW-1:0], result_q);
  assign piece_room = row_units - PieceW'(piece_col);
  assign piece_len  = (phase_q == PH_INSERT) ? elem_q
                    : (left_q < CountW'(piece_room)) ? PieceW'(left_q) : piece_room;

  assign occupancy = fill_q + queue_units_q + (captured_valid_q ? FillW'(captured_len_q) : '0);
  assign credit_ok = (occupancy + FillW'(piece_len)) <= FillW'(RingSlots);

  assign read_ready   = (state_q == ST_COPY) && ((phase_q == PH_HEAD) || (phase_q == PH_TAIL))
                     && credit_ok;
  // The new element waits until every earlier read has been answered. Its
  // piece is then captured in the next cycle, before any later read answer.
  assign insert_issue = (state_q == ST_COPY) && (phase_q == PH_INSERT) && credit_ok
                     && (queue_count_q == '0);
  assign flush_ok = (phase_q == PH_END) && (queue_count_q == '0) && !captured_valid_q;
  assign write_ready  = (state_q == ST_COPY)
                     && ((fill_q >= FillW'(row_units)) || (flush_ok && (fill_q != '0)));

  // BUS REQUEST
  // Writes go first so the ring drains, but a read already offered is held
  // until it is taken because a request may not change while it waits.
  // Reads go to the source bank and writes to the destination bank. The
  // update paths hold a master to one memory at a time, so a copy between two
  // banks drains its answers at every switch and runs slower than one in place.
  assign choose_write = write_ready && !read_held_q;
  assign choose_read = !choose_write && read_ready;
  assign req_valid_o = choose_write || choose_read;
  assign read_taken = choose_read && req_ready_i;
  assign write_taken = choose_write && req_ready_i;
  assign piece_issue = read_taken || insert_issue;
  assign last_write = write_taken && (dst_row_q == last_row_q);

  always_comb begin
    for (int c = 0; c < UnitsPerRow; c++) begin
      write_mask[c] = (c < 32'(row_units))
                   && ((dst_row_q != first_row_q) || (c >= 32'(first_col_q)))
                   && ((dst_row_q != last_row_q) || (c <= 32'(last_col_q)));
    end
  end

  always_comb begin
    write_data = '0;
    if (result_q) begin
      for (int r = 0; r < RingSlots / ResultRowW; r++) begin
        for (int c = 0; c < ResultRowW; c++) begin
          if (32'(ring_read_q) == r) begin
            write_data[c*NextHopW+:NextHopW] = ring_q[r*ResultRowW+c][NextHopW-1:0];
          end
        end
      end
    end else begin
      for (int r = 0; r < RingSlots / BankRowW; r++) begin
        for (int c = 0; c < BankRowW; c++) begin
          if (32'(ring_read_q) == r) begin
            write_data[c*UnitW+:UnitW] = ring_q[r*BankRowW+c];
          end
        end
      end
    end
  end

  always_comb begin
    req_o       = '0;
    req_o.mem   = result_q ? MEM_RESULT : MEM_BANK;
    req_o.stage = choose_write ? stage_q : src_stage_q;
    req_o.write = choose_write;
    req_o.row   = choose_write ? dst_row_q : row_of(src_q, result_q);
    req_o.mask  = choose_write ? write_mask : '1;
    req_o.wdata = choose_write ? write_data : '0;
    req_o.src   = UpdSrcCopy;
  end

  // CONTROL STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          state_d = (req_out_units == '0) ? ST_EMPTY : ST_COPY;
        end
      end
      ST_COPY: begin
        if (last_write) begin
          state_d = ST_FENCE;
        end
      end
      ST_FENCE: begin
        if (write_answer && (write_pend_q == WritePendW'(1))) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign write_answer = rsp_valid_i && rsp_i.write;
  assign done_o = ((state_q == ST_FENCE) && write_answer && (write_pend_q == WritePendW'(1)))
                || (state_q == ST_EMPTY);

  always_comb begin
    phase_d = phase_q;
    src_d   = src_q;
    left_d  = left_q;
    if (accept) begin
      phase_d = req_phase;
      src_d   = AddrW'(copy_i.src_addr);
      left_d  = CountW'(req_head_len);
      if (req_phase == PH_TAIL) begin
        src_d  = req_tail_src;
        left_d = CountW'(req_tail_len);
      end
    end else if (piece_issue) begin
      if (phase_q == PH_INSERT) begin
        phase_d = after_insert;
        src_d   = tail_src_q;
        left_d  = tail_len_q;
      end else if (left_q == CountW'(piece_len)) begin
        phase_d = (phase_q == PH_HEAD) ? after_head : PH_END;
        src_d   = tail_src_q;
        left_d  = tail_len_q;
      end else begin
        src_d  = src_q + AddrW'(piece_len);
        left_d = left_q - CountW'(piece_len);
      end
    end
  end

  always_comb begin
    fill_d = fill_q + (captured_valid_q ? FillW'(captured_len_q) : '0);
    if (write_taken) begin
      fill_d = fill_d - ((fill_q >= FillW'(row_units)) ? FillW'(row_units) : fill_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_IDLE;
      ready_q          <= 1'b0;
      phase_q          <= PH_END;
      result_q         <= 1'b0;
      stage_q          <= '0;
      src_stage_q      <= '0;
      elem_q           <= '0;
      edit_q           <= EDIT_NONE;
      src_q            <= '0;
      left_q           <= '0;
      tail_src_q       <= '0;
      tail_len_q       <= '0;
      dst_row_q        <= '0;
      first_row_q      <= '0;
      last_row_q       <= '0;
      first_col_q      <= '0;
      last_col_q       <= '0;
      queue_head_q     <= '0;
      queue_tail_q     <= '0;
      queue_count_q    <= '0;
      queue_units_q    <= '0;
      write_pend_q     <= '0;
      captured_valid_q <= 1'b0;
      captured_col_q   <= '0;
      captured_len_q   <= '0;
      ring_write_q     <= '0;
      ring_read_q      <= '0;
      fill_q           <= '0;
      read_held_q      <= 1'b0;
    end else begin
      state_q          <= state_d;
      ready_q          <= (state_d == ST_IDLE);
      phase_q          <= phase_d;
      src_q            <= src_d;
      left_q           <= left_d;
      captured_valid_q <= pop;
      if (pop) begin
        captured_col_q <= queue_col_q[queue_head_q];
        captured_len_q <= queue_len_q[queue_head_q];
        queue_head_q   <= queue_head_q + 1'b1;
      end
      if (piece_issue) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      queue_count_q <= queue_count_q + PieceCountW'(piece_issue) - PieceCountW'(pop);
      queue_units_q <= queue_units_q + (piece_issue ? FillW'(piece_len) : '0)
                     - (pop ? FillW'(queue_len_q[queue_head_q]) : '0);
      write_pend_q <= write_pend_q + WritePendW'(write_taken) - WritePendW'(write_answer);
      read_held_q <= choose_read && !req_ready_i;
      fill_q <= fill_d;

      if (accept) begin
        result_q     <= req_is_result;
        stage_q      <= copy_i.stage;
        src_stage_q  <= copy_i.src_stage;
        elem_q       <= PieceW'(req_elem);
        edit_q       <= copy_i.edit;
        tail_src_q   <= req_tail_src;
        tail_len_q   <= CountW'(req_tail_len);
        dst_row_q    <= row_of(AddrW'(copy_i.dst_addr), req_is_result);
        first_row_q  <= row_of(AddrW'(copy_i.dst_addr), req_is_result);
        last_row_q   <= row_of(req_dst_last, req_is_result);
        first_col_q  <= req_dst_col;
        last_col_q   <= col_of(req_dst_last[ColW-1:0], req_is_result);
        // The first destination row may start part way in. Its leading slots
        // count as filled and are masked off at the write.
        ring_write_q <= RingPtrW'(req_dst_col);
        fill_q       <= FillW'(req_dst_col);
        ring_read_q  <= '0;
      end else begin
        if (captured_valid_q) begin
          ring_write_q <= ring_write_next;
        end
        if (write_taken) begin
          dst_row_q   <= dst_row_q + 1'b1;
          ring_read_q <= (ring_read_q == ring_last_row) ? '0 : ring_read_q + 1'b1;
        end
      end
    end
  end

  // PIECE CAPTURE
  // The head piece leaves the queue when it is the new element or when the
  // answer to its read arrives.
  assign read_answer = rsp_valid_i && !rsp_i.write;
  assign pop         = (queue_count_q != '0) && (queue_insert_q[queue_head_q] || read_answer);

  always_ff @(posedge clk_i) begin
    if (piece_issue) begin
      queue_insert_q[queue_tail_q] <= insert_issue;
      queue_col_q[queue_tail_q]    <= piece_col;
      queue_len_q[queue_tail_q]    <= piece_len;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      insert_q <= copy_i.insert_data;
    end
    if (pop) begin
      captured_data_q <= queue_insert_q[queue_head_q] ? insert_q : rsp_i.rdata;
    end
  end

  // RING APPEND
  // One rotation lines the piece up with the ring, so slot j takes rotated
  // unit j mod the row size and only the enabled slots load.
  always_comb begin
    for (int k = 0; k < BankRowW; k++) begin
      if (result_q) begin
        unit_in[k] = (k < ResultRowW)
                   ? UnitW'(captured_data_q[(k%ResultRowW)*NextHopW+:NextHopW])
                   : '0;
      end else begin
        unit_in[k] = captured_data_q[k*UnitW+:UnitW];
      end
    end
  end

  assign rotate = result_q ? {1'b0, 3'(captured_col_q[2:0] - ring_write_q[2:0])}
                : (captured_col_q - ring_write_q[3:0]);

  always_comb begin
    for (int k = 0; k < BankRowW; k++) begin
      if (result_q) begin
        rotated[k] = unit_in[(k+32'(rotate))%ResultRowW];
      end else begin
        rotated[k] = unit_in[(k+32'(rotate))%BankRowW];
      end
    end
  end

  assign ring_write_sum = {1'b0, ring_write_q} + (RingPtrW + 1)'(captured_len_q);
  assign ring_write_next = (ring_write_sum >= (RingPtrW + 1)'(RingSlots))
                         ? RingPtrW'(ring_write_sum - (RingPtrW + 1)'(RingSlots))
                         : RingPtrW'(ring_write_sum);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < RingSlots; j++) begin
      logic [RingPtrW-1:0] offset;
      offset = (RingPtrW'(j) >= ring_write_q) ? RingPtrW'(j) - ring_write_q
             : RingPtrW'(j + RingSlots) - ring_write_q;
      if (captured_valid_q && (offset < RingPtrW'(captured_len_q))) begin
        ring_q[j] <= result_q ? rotated[j%ResultRowW] : rotated[j%BankRowW];
      end
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  logic [AddrW-1:0] dst_lo_q;
  logic [AddrW-1:0] dst_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_lo_q <= '0;
      dst_hi_q <= '0;
    end else if (accept) begin
      dst_lo_q <= AddrW'(copy_i.dst_addr);
      dst_hi_q <= AddrW'(copy_i.dst_addr) + req_out_units;
    end
  end
`endif

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(copy_valid_known_a, copy_valid_i, clk_i, rst_ni)
  `PYS_ASSERT(copy_hold_a, (copy_valid_i && !copy_ready_o) |=> (copy_valid_i && $stable(copy_i)),
              clk_i, rst_ni)
  `PYS_ASSERT(one_copy_a, copy_ready_o |-> (state_q == ST_IDLE), clk_i, rst_ni)
  `PYS_ASSERT(copy_mem_a, accept |-> ((copy_i.mem == MEM_BANK) || (copy_i.mem == MEM_RESULT)),
              clk_i, rst_ni)
  `PYS_ASSERT(
      copy_elem_a,
      (accept && (copy_i.mem == MEM_BANK)) |-> ((copy_i.elem_size == 5'd1) || (copy_i.elem_size == 5'd4) || (copy_i.elem_size == 5'd16)),
      clk_i, rst_ni)
  `PYS_ASSERT(copy_align_a, accept |-> ((AddrW'(copy_i.dst_addr) & (req_elem - 1'b1)) == '0),
              clk_i, rst_ni)
  `PYS_ASSERT(
      copy_edit_a,
      accept |-> ((copy_i.edit == EDIT_NONE) || ((copy_i.edit == EDIT_INSERT) && (copy_i.edit_index <= copy_i.count)) || ((copy_i.edit == EDIT_REMOVE) && (copy_i.edit_index < copy_i.count))),
      clk_i, rst_ni)
  `PYS_ASSERT(
      copy_apart_a,
      (accept && ((copy_i.mem == MEM_RESULT) || (copy_i.src_stage == copy_i.stage))) |-> ((AddrW'(copy_i.src_addr) + req_units <= AddrW'(copy_i.dst_addr)) || (AddrW'(copy_i.dst_addr) + req_out_units <= AddrW'(copy_i.src_addr))),
      clk_i, rst_ni)

  `PYS_ASSERT(req_hold_a, (req_valid_o && !req_ready_i) |=> (req_valid_o && $stable(req_o)), clk_i,
              rst_ni)
  `PYS_ASSERT(read_held_a, read_held_q |-> read_ready, clk_i, rst_ni)
  `PYS_ASSERT(ring_bound_a, occupancy <= FillW'(RingSlots), clk_i, rst_ni)
  `PYS_ASSERT(read_answer_a,
              read_answer |-> ((queue_count_q != '0) && !queue_insert_q[queue_head_q]), clk_i,
              rst_ni)
  `PYS_ASSERT(answer_src_a, rsp_valid_i |-> (rsp_i.src == UpdSrcCopy), clk_i, rst_ni)
  `PYS_ASSERT(write_answer_a, write_answer |-> (write_pend_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(queue_bound_a, queue_count_q <= PieceCountW'(PieceSlots), clk_i, rst_ni)
  `PYS_ASSERT(queue_no_overflow_a, (queue_count_q == PieceCountW'(PieceSlots)) |-> !piece_issue,
              clk_i, rst_ni)
  `PYS_ASSERT(write_pend_bound_a, write_pend_q <= WritePendW'(2), clk_i, rst_ni)
  `PYS_ASSERT(insert_alone_a, insert_issue |-> (queue_count_q == '0), clk_i, rst_ni)
  `PYS_ASSERT(
      write_in_row_range_a,
      (req_valid_o && req_o.write) |-> ((dst_row_q >= first_row_q) && (dst_row_q <= last_row_q)),
      clk_i, rst_ni)
  for (genvar c = 0; c < UnitsPerRow; c++) begin : g_mask_check
    `PYS_ASSERT(write_confined_a,
                (req_valid_o && req_o.write && req_o.mask[c])
                  |-> (((AddrW'(req_o.row) * AddrW'(row_units) + AddrW'(c)) >= dst_lo_q)
                       && ((AddrW'(req_o.row) * AddrW'(row_units) + AddrW'(c)) < dst_hi_q)),
                clk_i, rst_ni)
  end
  `PYS_ASSERT(fence_answer_a, ((state_q == ST_FENCE) && rsp_valid_i) |-> rsp_i.write, clk_i, rst_ni)
  `PYS_ASSERT(fence_pending_a, (state_q == ST_FENCE) |-> (write_pend_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(
      done_drained_a,
      done_o |-> ((state_q == ST_EMPTY) || ((write_pend_q == WritePendW'(1)) && write_answer)),
      clk_i, rst_ni)
  `PYS_ASSERT(
      drained_at_fence_a,
      (state_q == ST_FENCE) |-> ((fill_q == '0) && (queue_count_q == '0) && !captured_valid_q && (phase_q == PH_END)),
      clk_i, rst_ni)

  `PYS_COVER(insert_cover_c, accept && (copy_i.edit == EDIT_INSERT), clk_i, rst_ni)
  `PYS_COVER(remove_cover_c, accept && (copy_i.edit == EDIT_REMOVE), clk_i, rst_ni)
  `PYS_COVER(read_held_c, read_held_q, clk_i, rst_ni)
  `PYS_COVER(ring_full_c, occupancy == FillW'(RingSlots), clk_i, rst_ni)

endmodule
