// Move of a node's leaf or internal group to another bank when its own bank is full.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_move
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e              state_i,
  input step_e                   step_i,
  input logic                    clear_i,            // a new plan is captured
  input logic                    start_i,            // the group's bank refused the edited array
  input logic                    unadmitted_i,       // by a grant that it did not admit
  input logic       [  RowW-1:0] node_i,             // owner of the group
  input logic                    bitmap_i,           // the owner is a bitmap node
  input logic       [StageW-1:0] node_stage_i,       // the group lies after this stage
  input logic       [StageW-1:0] stage_cap_i,        // and no later than this one
  input family_e                 family_i,
  input logic                    internal_i,         // the internal group moves, else leaves
  input logic                    pair_edit_i,        // the quarter's list array is edited too
  input logic       [       1:0] edit_quarter_i,
  input logic       [       4:0] leaf_units_i,
  input logic       [StageW-1:0] limit_i,            // stage limit of the child level
  input logic                    rsp_read_i,
  input logic       [  RowW-1:0] rsp_data_i,
  input logic                    alloc_rsp_valid_i,
  // Only the address and the answer of a grant are read
  /* verilator lint_off UNUSEDSIGNAL */
  input alloc_rsp_t              alloc_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    copy_load_i,
  input logic                    turn_i,             // the move step at hand is this group's

  // OTHER CONTEXT
  input logic                    restart_i,          // its new bank refused it, so start again
  input logic                    other_known_i,      // it holds blocks in its new bank
  input logic       [StageW-1:0] other_stage_i,

  // CHILD SCAN
  output logic                  active_o,
  output step_e                 first_step_o,  // step of the refused array
  output logic                  again_o,       // the new bank refused the group, try another
  output logic                  fallback_o,    // no bank is left, so the copy stays covered
  output logic                  own_o,         // the edited array is asked again in its own bank
  output logic     [StageW-1:0] new_stage_o,
  output logic                  scan_left_o,   // a node of the group is still to be read
  output upd_req_t              read_req_o,
  output logic                  range_ok_o,
  output logic     [StageW-1:0] stage_lo_o,
  output logic     [StageW-1:0] stage_hi_o,
  output logic  [NumStages-1:0] mask_o,        // banks tried, the old bank among them

  // OTHER ARRAYS OF THE GROUP
  output logic       alloc_any_o,
  output logic       alloc_left_o,  // an array of the group is still to be requested
  output logic       alloc_more_o,
  output alloc_req_t alloc_req_o,
  output logic       copy_left_o,
  output logic       copy_more_o,
  output copy_req_t  copy_req_o,
  output logic       known_o,        // the group holds blocks in its new bank

  // COMMIT AND FREES
  output logic        [  MoveSlots-1:0] base_valid_o,
  output move_bases_t                   base_o,
  output logic        [ShrinkFrees-1:0] free_valid_o,
  output free_req_t   [ShrinkFrees-1:0] free_o
);

  // A slot is one array of the group: bit 2 picks the bitmap array over the list array (or the leaf
  // array of the leaf group) and bits 1:0 the quarter. A list node uses slots 0 and 4 only.
  localparam int unsigned Slots = MoveSlots;
  localparam int unsigned SlotW = 3;
  localparam int unsigned QuarterSize = 64;

  // NODE FIELDS
  // Spare bits, results and entries are read only for the kind of node at hand
  /* verilator lint_off UNUSEDSIGNAL */
  list_node_t   list_in;
  bitmap_node_t bitmap_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign list_in   = list_node_t'(node_i[$bits(list_node_t)-1:0]);
  assign bitmap_in = bitmap_node_t'(node_i[$bits(bitmap_node_t)-1:0]);

  function automatic code_e slot_code(input logic internal, input logic bitmap_array);
    if (!internal) begin
      return CODE_LEAF;
    end
    return bitmap_array ? CODE_BITMAP : CODE_LIST;
  endfunction

  function automatic logic [4:0] slot_units(input logic internal, input logic bitmap_array,
                                            input logic [4:0] leaf_units);
    return code_units(slot_code(internal, bitmap_array), leaf_units);
  endfunction

  // GROUP ARRAYS AT THE START
  logic [Slots-1:0][   CountW-1:0] start_count;
  logic [Slots-1:0][UnitAddrW-1:0] start_base;
  logic [Slots-1:0]                start_used;
  logic [SlotW-1:0]                edit_slot;
  logic [Slots-1:0]                edit_mask;

  // The edited array is a leaf array, a list array for a split, or for a conversion the bitmap
  // array with the list array of the same quarter
  assign edit_slot = {pair_edit_i, bitmap_i ? edit_quarter_i : 2'd0};
  assign edit_mask = (Slots'(1) << edit_slot) | (pair_edit_i ? (Slots'(1) << edit_slot[1:0]) : '0);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      code_e code;
      code           = slot_code(internal_i, s >= 4);
      start_count[s] = '0;
      start_base[s]  = '0;
      if (bitmap_i) begin
        for (int k = 0; k < QuarterSize; k++) begin
          start_count[s] += CountW'(bitmap_in.child_code[(s%4)*QuarterSize+k] == code);
        end
        unique case (code)
          CODE_LEAF: start_base[s] = bitmap_in.leaf_base[s%4];
          CODE_LIST: start_base[s] = {bitmap_in.list_base[s%4], 2'b00};
          default:   start_base[s] = {bitmap_in.bitmap_base[s%4], 4'b0000};
        endcase
      end else if ((s % 4) == 0) begin
        for (int k = 0; k < ListEntries; k++) begin
          start_count[s] += CountW'(list_in.entry[k].is_child && (list_in.entry[k].code == code));
        end
        unique case (code)
          CODE_LEAF: start_base[s] = list_in.leaf_base;
          CODE_LIST: start_base[s] = {list_in.list_base, 2'b00};
          default:   start_base[s] = {list_in.bitmap_base, 4'b0000};
        endcase
      end
      if (!internal_i && (s >= 4)) begin
        start_count[s] = '0;
      end
      start_used[s] = start_count[s] != '0;
    end
  end

  logic [StageW-1:0] old_stage;

  assign old_stage = internal_i ? (bitmap_i ? bitmap_in.int_stage : list_in.int_stage)
                   : (bitmap_i ? bitmap_in.leaf_stage : list_in.leaf_stage);

  // REGISTERS
  logic                             active_q;
  logic                             internal_q;
  step_e                            first_step_q;
  logic                             pair_q;
  logic                             stage_known_q;  // the edited array has been granted
  logic                             unadmitted_q;   // started by a grant it did not admit
  logic                             own_q;          // the copy went back to its own bank
  logic [ NumStages-1:0]            tried_q;
  logic [ NumStages-1:0]            open_q;  // banks left open once for the other group
  logic [StageW-1:0]                new_stage_q;
  logic [StageW-1:0]                old_stage_q;
  logic [StageW-1:0]                limit_q;
  logic [StageW-1:0]                child_min_q;  // smallest child stage met so far
  logic [ Slots-1:0][   CountW-1:0] count_q;
  logic [ Slots-1:0][UnitAddrW-1:0] base_q;
  logic [ Slots-1:0]                other_q;  // arrays copied with no edit
  logic [ Slots-1:0]                scan_q;  // arrays whose nodes are still to be read
  logic [CountW-1:0]                scan_index_q;
  logic [ Slots-1:0]                alloc_todo_q;
  logic [ Slots-1:0]                copy_todo_q;
  logic [ Slots-1:0][UnitAddrW-1:0] new_base_q;

  // CURRENT SLOTS
  function automatic logic [SlotW-1:0] lowest(input logic [Slots-1:0] mask);
    logic [SlotW-1:0] pick;
    pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (mask[s]) begin
        pick = SlotW'(s);
      end
    end
    return pick;
  endfunction

  logic [SlotW-1:0] scan_slot;
  logic [SlotW-1:0] alloc_slot;
  logic [SlotW-1:0] copy_slot;

  assign scan_slot  = lowest(scan_q);
  assign alloc_slot = lowest(alloc_todo_q);
  assign copy_slot  = lowest(copy_todo_q);

  // CHILD READ
  logic [          4:0] scan_units;
  // Node addresses are multiples of four units
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UnitAddrW-1:0] scan_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scan_units = slot_units(1'b1, scan_slot[2], leaf_units_i);
  assign scan_addr  = base_q[scan_slot] + UnitAddrW'(scale(scan_index_q, scan_units));

  assign read_req_o = read_req(MEM_BANK, old_stage_q, UpdRowW'(scan_addr[UnitAddrW-1:4]));

  // CHILD STAGES
  // A list child fills one quarter of the row it was read from. Its result base and spare bits are
  // not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  list_node_t                child_list;
  bitmap_node_t              child_bitmap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      child_leaf;
  logic                      child_internal;
  logic         [StageW-1:0] child_min;

  assign child_list   = list_node_t'(rsp_data_i[{scan_addr[3:2], 8'b0}+:$bits(list_node_t)]);
  assign child_bitmap = bitmap_node_t'(rsp_data_i[$bits(bitmap_node_t)-1:0]);

  always_comb begin
    child_leaf     = 1'b0;
    child_internal = 1'b0;
    if (scan_slot[2]) begin
      for (int k = 0; k < 256; k++) begin
        child_leaf |= child_bitmap.child_code[k] == CODE_LEAF;
        child_internal |= (child_bitmap.child_code[k] == CODE_LIST)
                       || (child_bitmap.child_code[k] == CODE_BITMAP);
      end
    end else begin
      for (int k = 0; k < ListEntries; k++) begin
        child_leaf |= child_list.entry[k].is_child && (child_list.entry[k].code == CODE_LEAF);
        child_internal |= child_list.entry[k].is_child
                       && ((child_list.entry[k].code == CODE_LIST)
                           || (child_list.entry[k].code == CODE_BITMAP));
      end
    end
    child_min = child_min_q;
    if (scan_slot[2]) begin
      if (child_leaf && (child_bitmap.leaf_stage < child_min)) begin
        child_min = child_bitmap.leaf_stage;
      end
      if (child_internal && (child_bitmap.int_stage < child_min)) begin
        child_min = child_bitmap.int_stage;
      end
    end else begin
      if (child_leaf && (child_list.leaf_stage < child_min)) begin
        child_min = child_list.leaf_stage;
      end
      if (child_internal && (child_list.int_stage < child_min)) begin
        child_min = child_list.int_stage;
      end
    end
  end

  logic scan_step;
  logic scan_last;

  assign scan_step = (state_i == StMoveWait) && rsp_read_i && (scan_q != '0);
  assign scan_last = (scan_index_q + 1'b1) == count_q[scan_slot];

  // RANGE
  // An internal group stays after the node and before every child of its nodes. The child minus
  // one is taken on six bits, so a child in stage 0 cannot wrap the bound.
  logic [     StageW:0] child_bound;
  logic [   StageW-1:0] lower;
  logic [   StageW-1:0] upper;
  logic [NumStages-1:0] window;
  logic [NumStages-1:0] untried;  // window banks not yet tried

  assign child_bound = {1'b0, child_min_q} - 1'b1;
  assign lower = node_stage_i + 1'b1;
  assign upper       = !internal_q ? LastStage
                     : ((child_bound[StageW-1:0] < limit_q) && !child_bound[StageW])
                       ? child_bound[StageW-1:0] : limit_q;
  assign stage_lo_o = lower;
  assign stage_hi_o = (stage_cap_i < upper) ? stage_cap_i : upper;
  assign mask_o = tried_q;

  always_comb begin
    for (int b = 0; b < NumStages; b++) begin
      window[b] = (StageW'(b) >= lower) && (StageW'(b) <= stage_hi_o);
    end
  end

  assign untried = window & ~tried_q;
  assign range_ok_o = (!internal_q || !child_bound[StageW]) && (untried != '0);

  logic give_up;

  assign give_up = active_q && (state_i == StMoveRead) && (scan_q == '0) && !range_ok_o;
  assign active_o = active_q;
  assign first_step_o = first_step_q;
  assign new_stage_o = new_stage_q;
  assign scan_left_o = scan_q != '0;

  // SEQUENCE
  logic alloc_step;
  logic copy_step;

  assign alloc_step = (state_i == StAlloc) && (step_i == StepMove) && turn_i && alloc_rsp_valid_i
                   && alloc_rsp_i.ok;
  assign copy_step = (state_i == StBuild) && (step_i == StepMove) && turn_i && copy_load_i;

  // The group's bank is known from the grant of its refused array, whichever step comes first
  logic stage_grant;

  assign stage_grant = active_q && !stage_known_q && (state_i == StAlloc) && alloc_rsp_valid_i
                    && alloc_rsp_i.ok && (step_i == first_step_q);

  // A later array of the group refused in the new bank sends the command back to its first request
  // with the range starting after that bank, because the bank was chosen for one array only
  logic group_refused;

  assign group_refused = active_q && stage_known_q && (state_i == StAlloc) && alloc_rsp_valid_i
                      && !alloc_rsp_i.ok
                      && (((step_i == StepMove) && turn_i) || (pair_q && (step_i == StepRem)));

  // The old bank stays tried from the start, and the new bank is marked when it refuses. A bank
  // where the other group holds blocks is left open once, because those blocks go back on the
  // restart and may be what the group needs.
  logic                 mark;
  logic [NumStages-1:0] new_bit;
  logic [NumStages-1:0] left_after;

  assign new_bit    = NumStages'(1) << new_stage_q;
  assign mark       = !(other_known_i && (other_stage_i == new_stage_q))
                   || ((open_q & new_bit) != '0);
  assign left_after = untried & ~(mark ? new_bit : '0);
  // A copy that its own bank only failed to admit goes back there, covered, once no other bank of
  // the window can take the group
  logic room_refused;
  logic own_next;

  assign room_refused = active_q && !stage_known_q && (state_i == StAlloc) && alloc_rsp_valid_i
                     && !alloc_rsp_i.ok && (step_i == first_step_q);
  assign fallback_o = unadmitted_q && !own_q;
  assign own_next = fallback_o
                 && ((group_refused && (left_after == '0)) || room_refused || give_up);
  assign again_o = (group_refused && (left_after != '0)) || own_next;
  assign own_o = own_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      internal_q    <= 1'b0;
      first_step_q  <= StepChain;
      pair_q        <= 1'b0;
      stage_known_q <= 1'b0;
      unadmitted_q  <= 1'b0;
      own_q         <= 1'b0;
      tried_q       <= '0;
      open_q        <= '0;
      new_stage_q   <= '0;
      old_stage_q   <= '0;
      limit_q       <= '0;
      child_min_q   <= '1;
      count_q       <= '0;
      base_q        <= '0;
      other_q       <= '0;
      scan_q        <= '0;
      scan_index_q  <= '0;
      alloc_todo_q  <= '0;
      copy_todo_q   <= '0;
      new_base_q    <= '0;
    end else begin
      if (clear_i) begin
        active_q      <= 1'b0;
        stage_known_q <= 1'b0;
        unadmitted_q  <= 1'b0;
        own_q         <= 1'b0;
        other_q       <= '0;
        scan_q        <= '0;
        alloc_todo_q  <= '0;
        copy_todo_q   <= '0;
      end else if (start_i) begin
        active_q <= 1'b1;
        unadmitted_q <= unadmitted_i;
        tried_q <= NumStages'(1) << old_stage;
        open_q <= '0;
        internal_q <= internal_i;
        first_step_q <= internal_i ? StepChain : step_i;
        pair_q <= pair_edit_i;
        stage_known_q <= 1'b0;
        old_stage_q <= old_stage;
        limit_q <= limit_i;
        child_min_q <= '1;
        count_q <= start_count;
        base_q <= start_base;
        other_q <= start_used & ~edit_mask;
        alloc_todo_q <= start_used & ~edit_mask;
        copy_todo_q <= start_used & ~edit_mask;
        scan_q <= internal_i ? start_used : '0;
        scan_index_q <= '0;
      end else if (own_next) begin
        // No other bank of the window can take the group, so the copy goes back to its own bank
        active_q      <= 1'b0;
        own_q         <= 1'b1;
        stage_known_q <= 1'b0;
        other_q       <= '0;
        alloc_todo_q  <= '0;
        copy_todo_q   <= '0;
      end else if (again_o) begin
        tried_q       <= tried_q | (mark ? new_bit : '0);
        open_q        <= open_q | (mark ? '0 : new_bit);
        stage_known_q <= 1'b0;
        alloc_todo_q  <= other_q;
        copy_todo_q   <= other_q;
      end else if (restart_i && active_q) begin
        // The group chooses its bank again
        stage_known_q <= 1'b0;
        alloc_todo_q  <= other_q;
        copy_todo_q   <= other_q;
      end else begin
        if (stage_grant) begin
          stage_known_q <= 1'b1;
          new_stage_q   <= alloc_rsp_i.stage;
        end
        if (scan_step) begin
          child_min_q <= child_min;
          if (scan_last) begin
            scan_q       <= scan_q & ~(Slots'(1) << scan_slot);
            scan_index_q <= '0;
          end else begin
            scan_index_q <= scan_index_q + 1'b1;
          end
        end
        if (alloc_step) begin
          alloc_todo_q           <= alloc_todo_q & ~(Slots'(1) << alloc_slot);
          new_base_q[alloc_slot] <= alloc_rsp_i.addr[UnitAddrW-1:0];
        end
        if (copy_step) begin
          copy_todo_q <= copy_todo_q & ~(Slots'(1) << copy_slot);
        end
      end
    end
  end

  // OTHER ARRAYS
  logic [4:0] alloc_units;
  logic [4:0] copy_units;

  assign alloc_units = slot_units(internal_q, alloc_slot[2], leaf_units_i);
  assign copy_units = slot_units(internal_q, copy_slot[2], leaf_units_i);
  assign alloc_any_o = active_q && (other_q != '0);
  assign alloc_more_o = (alloc_todo_q & (alloc_todo_q - 1'b1)) != '0;
  assign alloc_req_o = copy_req(
      family_i,
      slot_code(
          internal_q, alloc_slot[2]
      ),
      new_stage_q,
      scale(
          count_q[alloc_slot], alloc_units
      ),
      1'b0,
      1'b1
  );
  assign copy_more_o = (copy_todo_q & (copy_todo_q - 1'b1)) != '0;
  assign alloc_left_o = alloc_todo_q != '0;
  assign copy_left_o = copy_todo_q != '0;
  assign known_o = active_q && stage_known_q;

  always_comb begin
    copy_req_o = '{
        mem: MEM_BANK,
        stage: new_stage_q,
        src_stage: old_stage_q,
        src_addr: AllocAddrW'(base_q[copy_slot]),
        dst_addr: AllocAddrW'(new_base_q[copy_slot]),
        count: count_q[copy_slot],
        elem_size: copy_units,
        edit: EDIT_NONE,
        edit_index: '0,
        insert_data: '0
    };
  end

  // COMMIT AND FREES
  always_comb begin
    base_valid_o = active_q ? other_q : '0;
    base_o       = new_base_q;
    free_valid_o = '0;
    free_o       = '0;
    for (int s = 0; s < Slots; s++) begin
      free_valid_o[s] = active_q && other_q[s];
      free_o[s] = block(
        MEM_BANK,
        old_stage_q,
        AllocAddrW'(base_q[s]),
        scale(
          count_q[s], slot_units(internal_q, s >= 4, leaf_units_i)),
        array_resv(
          family_i,
          slot_code(
            internal_q, s >= 4),
          scale(
            count_q[s], slot_units(internal_q, s >= 4, leaf_units_i)))
      );
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(start_once_a, start_i |-> !active_q, clk_i, rst_ni)
  `PYS_ASSERT(scan_in_move_a, (scan_q != '0) |-> active_q, clk_i, rst_ni)
  `PYS_ASSERT(move_steps_a,
              ((state_i inside {StAlloc, StBuild}) && (step_i == StepMove) && turn_i)
              |-> (active_q && (other_q != '0)),
              clk_i, rst_ni)
  `PYS_ASSERT(stage_before_others_a, alloc_step |-> stage_known_q, clk_i, rst_ni)
  `PYS_ASSERT(alloc_in_order_a, alloc_step |-> alloc_todo_q[alloc_slot], clk_i, rst_ni)
  `PYS_ASSERT(copy_after_alloc_a, copy_step |-> ((alloc_todo_q == '0) && copy_todo_q[copy_slot]),
              clk_i, rst_ni)
  `PYS_ASSERT(child_after_node_a,
              (scan_step && (child_min < child_min_q)) |-> (child_min >= lower), clk_i, rst_ni)
  `PYS_COVER(internal_move_c, start_i && internal_i, clk_i, rst_ni)
  `PYS_COVER(leaf_move_c, start_i && !internal_i, clk_i, rst_ni)
  `PYS_COVER(bitmap_move_c, start_i && bitmap_i && (start_used != '0), clk_i, rst_ni)
  `PYS_COVER(pair_move_c, start_i && pair_edit_i, clk_i, rst_ni)
  `PYS_COVER(removal_move_c, start_i && (step_i == StepRem), clk_i, rst_ni)
  `PYS_COVER(conversion_leaf_move_c, start_i && !internal_i && (step_i == StepConv), clk_i, rst_ni)
  `PYS_COVER(capped_window_c, active_q && (stage_cap_i < upper), clk_i, rst_ni)
  `PYS_COVER(move_again_c, again_o, clk_i, rst_ni)
  `PYS_COVER(move_unadmitted_c, start_i && unadmitted_i, clk_i, rst_ni)
  `PYS_COVER(move_own_bank_c, own_next, clk_i, rst_ni)
  `PYS_ASSERT(own_from_unadmitted_a, own_next |-> unadmitted_q, clk_i, rst_ni)
  `PYS_ASSERT(old_bank_tried_a, active_q |-> tried_q[old_stage_q], clk_i, rst_ni)
  `PYS_ASSERT(no_move_after_own_a, own_q |-> !start_i, clk_i, rst_ni)
  `PYS_ASSERT(one_restart_a, !(restart_i && again_o), clk_i, rst_ni)
  `PYS_COVER(bank_left_open_c, again_o && !own_next && !mark, clk_i, rst_ni)
  `PYS_COVER(other_restart_c, restart_i && active_q, clk_i, rst_ni)

endmodule
