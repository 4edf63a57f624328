// List node, array copies and frees of a bitmap node that a delete shrinks back to a list.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_shrink
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENGINE VIEW
  input upd_state_e                  state_i,
  input step_e                       step_i,
  input logic                        start_i,            // scan node_i from the next cycle
  input logic       [      RowW-1:0] node_i,             // the bitmap node
  input family_e                     family_i,
  input logic       [           4:0] leaf_units_i,
  input logic                        removed_leaf_i,     // the delete removes a leaf, else a prefix
  input logic       [           7:0] removed_value_i,    // its child index or bitmap position
  input logic       [    CountW-1:0] removed_rank_i,     // its rank in the quarter leaf array
  input logic       [ResultIdxW-1:0] result_base_i,      // result base after the delete
  input logic                        alloc_rsp_valid_i,
  input alloc_rsp_t                  alloc_rsp_i,
  input logic                        copy_load_i,

  // SEQUENCING
  output logic       busy_o,
  output logic       alloc_any_o,
  output logic       alloc_more_o,  // another array follows the one requested
  output alloc_req_t alloc_req_o,
  output logic       copy_any_o,
  output logic       copy_more_o,   // another quarter copy follows this one
  output copy_req_t  copy_req_o,

  // RESULTS
  output list_node_t                   list_o,
  output logic       [ShrinkFrees-1:0] free_valid_o,
  output free_req_t  [ShrinkFrees-1:0] free_o
);

  localparam int unsigned Positions = 256;
  localparam int unsigned NumCodes = 4;
  localparam int unsigned Quarters = 4;
  localparam int unsigned PickW = 9;  // prefix positions below 256, children above
  localparam int unsigned FillW = 5;
  localparam int unsigned QuarterCountW = 5;
  localparam int unsigned SlotW = 4;
  localparam int unsigned CodeW = 2;

  // The result base and spare bits of the bitmap node are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  bitmap_node_t bitmap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bitmap = bitmap_node_t'(node_i[$bits(bitmap_node_t)-1:0]);

  typedef logic [Quarters-1:0][QuarterCountW-1:0] quarter_counts_t;

  // REGISTERS
  logic                              busy_q;
  logic            [2*Positions-1:0] left_q;
  list_entry_t     [ListEntries-1:0] entry_q;
  logic            [      FillW-1:0] fill_q;
  quarter_counts_t [   NumCodes-1:0] count_q;  // children per code and quarter
  logic            [      CodeW-1:0] code_q;
  logic            [      SlotW-1:0] slot_q;
  alloc_rsp_t      [   NumCodes-1:0] array_q;
  logic                              removed_leaf_q;
  logic            [            1:0] removed_index_q;  // quarter of the leaf
  logic            [     CountW-1:0] removed_rank_q;

  // ENTRIES TO SCAN
  logic            [2*Positions-1:0] start_left;

  always_comb begin
    for (int p = 0; p < Positions; p++) begin
      start_left[p]           = (p != 0) && bitmap.int_bitmap[p];
      start_left[Positions+p] = bitmap.child_code[p] != CODE_NONE;
    end
    start_left[{removed_leaf_i, removed_value_i}] = 1'b0;
  end

  // LOWEST ENTRY LEFT
  logic        [2*Positions-1:0] lowest;
  logic        [      PickW-1:0] pick;
  code_e                         pick_code;
  list_entry_t                   pick_entry;

  assign lowest = left_q & ~(left_q - 1'b1);

  always_comb begin
    pick = '0;
    for (int i = 0; i < 2 * Positions; i++) begin
      if (lowest[i]) begin
        pick |= PickW'(i);
      end
    end
  end

  assign pick_code = bitmap.child_code[pick[7:0]];
  assign pick_entry = pick[8] ?
      '{is_child: 1'b1, code: pick_code, value: pick[7:0]}
      : '{is_child: 1'b0, code: CODE_NONE, value: pick[7:0]};

  // ARRAYS PER CODE
  logic [NumCodes-1:0][QuarterCountW-1:0]                    total;
  logic [NumCodes-1:0][     Quarters-1:0][QuarterCountW-1:0] offset;
  logic [NumCodes-1:0][     Quarters-1:0][QuarterCountW-1:0] held;
  logic [NumCodes-1:0][              4:0]                    elem_units;
  logic [NumCodes-1:0][       StageW-1:0]                    stage;
  logic [NumCodes-1:0][     Quarters-1:0][    UnitAddrW-1:0] base;
  logic [Quarters-1:0]                                       removed_here;

  always_comb begin
    elem_units[CODE_NONE]   = '0;
    elem_units[CODE_LEAF]   = leaf_units_i;
    elem_units[CODE_LIST]   = 5'(ListUnits);
    elem_units[CODE_BITMAP] = 5'(BitmapUnits);
    stage[CODE_NONE]        = '0;
    stage[CODE_LEAF]        = bitmap.leaf_stage;
    stage[CODE_LIST]        = bitmap.int_stage;
    stage[CODE_BITMAP]      = bitmap.int_stage;
    for (int q = 0; q < Quarters; q++) begin
      removed_here[q]      = removed_leaf_q && (removed_index_q == 2'(q));
      base[CODE_NONE][q]   = '0;
      base[CODE_LEAF][q]   = bitmap.leaf_base[q];
      base[CODE_LIST][q]   = UnitAddrW'({bitmap.list_base[q], 2'b00});
      base[CODE_BITMAP][q] = UnitAddrW'({bitmap.bitmap_base[q], 4'b0000});
    end
    for (int c = 0; c < NumCodes; c++) begin
      total[c] = '0;
      for (int q = 0; q < Quarters; q++) begin
        offset[c][q] = total[c];
        held[c][q]   = count_q[c][q] + QuarterCountW'((c == 32'(CODE_LEAF)) && removed_here[q]);
        total[c]     = total[c] + count_q[c][q];
      end
    end
  end

  // NEXT ARRAY AND NEXT QUARTER COPY
  logic [ShrinkFrees-1:0] copy_valid;
  logic [        CodeW:0] code_next;
  logic [        CodeW:0] code_first;
  logic [        SlotW:0] slot_next;
  logic [        SlotW:0] slot_first;

  always_comb begin
    for (int s = 0; s < ShrinkFrees; s++) begin
      copy_valid[s] = count_q[1+s/Quarters][s%Quarters] != '0;
    end
    code_first = '0;
    code_next  = '0;
    for (int c = NumCodes - 1; c > 0; c--) begin
      if (total[c] != '0) begin
        code_first = (CodeW + 1)'(c);
        if (c > 32'(code_q)) begin
          code_next = (CodeW + 1)'(c);
        end
      end
    end
    slot_first = '1;
    slot_next  = '1;
    for (int s = ShrinkFrees - 1; s >= 0; s--) begin
      if (copy_valid[s]) begin
        slot_first = (SlotW + 1)'(s);
        if (s > 32'(slot_q)) begin
          slot_next = (SlotW + 1)'(s);
        end
      end
    end
  end

  // SEQUENCE
  logic scan_end;
  logic array_take;
  logic copy_take;

  assign scan_end = busy_q && (left_q == '0);
  assign array_take = (state_i == StAlloc) && (step_i == StepShrink) && alloc_rsp_valid_i
                   && alloc_rsp_i.ok;
  assign copy_take = (state_i == StBuild) && (step_i == StepShrink) && copy_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      left_q          <= '0;
      entry_q         <= '0;
      fill_q          <= '0;
      count_q         <= '0;
      code_q          <= '0;
      slot_q          <= '0;
      array_q         <= '0;
      removed_leaf_q  <= 1'b0;
      removed_index_q <= '0;
      removed_rank_q  <= '0;
    end else if (start_i) begin
      busy_q          <= 1'b1;
      left_q          <= start_left;
      entry_q         <= '0;
      fill_q          <= '0;
      count_q         <= '0;
      array_q         <= '0;
      removed_leaf_q  <= removed_leaf_i;
      removed_index_q <= removed_value_i[7:6];
      removed_rank_q  <= removed_rank_i;
    end else if (scan_end) begin
      busy_q <= 1'b0;
      code_q <= code_first[CodeW-1:0];
      slot_q <= slot_first[SlotW-1:0];
    end else if (busy_q) begin
      left_q <= left_q & ~lowest;
      fill_q <= fill_q + 1'b1;
      if (fill_q < FillW'(ListEntries)) begin
        entry_q[fill_q[3:0]] <= pick_entry;
      end
      if (pick_entry.is_child) begin
        count_q[pick_code][pick[7:6]] <= count_q[pick_code][pick[7:6]] + 1'b1;
      end
    end else if (array_take) begin
      array_q[code_q] <= alloc_rsp_i;
      code_q          <= code_next[CodeW-1:0];
    end else if (copy_take) begin
      slot_q <= slot_next[SlotW-1:0];
    end
  end

  // REQUESTS
  logic [CodeW-1:0] copy_code;
  logic [      1:0] copy_quarter;

  assign copy_code = CodeW'(1 + 32'(slot_q) / Quarters);
  assign copy_quarter = 2'(32'(slot_q) % Quarters);

  assign busy_o = busy_q;
  assign alloc_any_o = code_first != '0;
  assign alloc_more_o = code_next != '0;
  assign copy_any_o = slot_first != '1;
  assign copy_more_o = slot_next != '1;

  assign alloc_req_o = copy_req(
      family_i,
      code_e'(code_q),
      stage[code_q],
      scale(
          CountW'(total[code_q]), elem_units[code_q]
      ),
      1'b0,
      1'b0
  );

  always_comb begin
    copy_req_o = '{
        mem: MEM_BANK,
        stage: stage[copy_code],
        src_stage: stage[copy_code],
        src_addr: AllocAddrW'(base[copy_code][copy_quarter]),
        dst_addr:
        array_q[copy_code].addr
        +
        AllocAddrW
        '(
        scale(CountW'(offset[copy_code][copy_quarter]), elem_units[copy_code])
        ),
        count: 9'(held[copy_code][copy_quarter]),
        elem_size: elem_units[copy_code],
        edit: EDIT_NONE,
        edit_index: removed_rank_q,
        insert_data: '0
    };
    if ((copy_code == CODE_LEAF) && removed_here[copy_quarter]) begin
      copy_req_o.edit = EDIT_REMOVE;
    end
  end

  // LIST NODE AND FREES
  always_comb begin
    list_o             = '0;
    list_o.entry       = entry_q;
    list_o.leaf_base   = array_q[CODE_LEAF].addr[UnitAddrW-1:0];
    list_o.list_base   = array_q[CODE_LIST].addr[UnitAddrW-1:2];
    list_o.bitmap_base = array_q[CODE_BITMAP].addr[UnitAddrW-1:4];
    list_o.leaf_stage  = bitmap.leaf_stage;
    list_o.int_stage   = bitmap.int_stage;
    list_o.result_base = result_base_i;
    for (int s = 0; s < ShrinkFrees; s++) begin
      free_valid_o[s] = held[1+s/Quarters][s%Quarters] != '0;
      free_o[s] = block(
        MEM_BANK,
        stage[1+s/Quarters],
        AllocAddrW'(base[1+s/Quarters][s%Quarters]),
        scale(
          CountW'(held[1+s/Quarters][s%Quarters]), elem_units[1+s/Quarters]),
        array_resv(
          family_i,
          code_e'(2'(1 + s / Quarters)),
          scale(
            CountW'(held[1+s/Quarters][s%Quarters]), elem_units[1+s/Quarters]))
      );
    end
  end

  // ASSERTIONS
  `PYS_ASSERT(list_room_a, (busy_q && (left_q != '0)) |-> (fill_q < FillW'(ListEntries)), clk_i,
              rst_ni)
  `PYS_ASSERT(no_start_while_busy_a, start_i |-> !busy_q, clk_i, rst_ni)
  `PYS_ASSERT(array_known_a, array_take |-> (code_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(copy_known_a, copy_take |-> copy_valid[slot_q], clk_i, rst_ni)
  `PYS_ASSERT(
      removed_present_a,
      start_i |-> (removed_leaf_i ? (bitmap.child_code[removed_value_i] == CODE_LEAF) : bitmap.int_bitmap[removed_value_i]),
      clk_i, rst_ni)

endmodule
