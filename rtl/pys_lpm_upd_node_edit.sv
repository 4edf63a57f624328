// Rewrite of a list or bitmap node with one entry changed and new array bases.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_node_edit
  import pys_lpm_pkg::*;
(
  // Clock and reset serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input logic            clk_i,
  input logic            rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  input logic [RowW-1:0] node_i,
  input logic            bitmap_i,

  // ENTRY CHANGE
  input logic        set_prefix_i,
  input logic        clear_prefix_i,
  input logic        set_child_i,     // add or recode the child at index_i
  input logic        clear_child_i,
  input logic  [7:0] pos_i,
  input logic  [7:0] index_i,
  input code_e       code_i,

  // NEW BASES
  input logic                   result_we_i,
  input logic  [ResultIdxW-1:0] result_base_i,
  input logic                   first_we_i,
  input code_e                  first_code_i,
  input logic  [ UnitAddrW-1:0] first_base_i,       // in units
  input logic                   first_stage_we_i,
  input logic  [    StageW-1:0] first_stage_i,
  input logic                   second_we_i,
  input code_e                  second_code_i,
  input logic  [ UnitAddrW-1:0] second_base_i,      // in units
  input logic                   second_stage_we_i,
  input logic  [    StageW-1:0] second_stage_i,

  output logic [RowW-1:0] node_o
);

  logic [1:0] quarter;

  assign quarter = index_i[7:6];

  // FREE AND MATCHING LIST SLOTS
  list_node_t                   list_in;
  logic       [ListEntries-1:0] slot_free;
  logic       [ListEntries-1:0] slot_prefix;
  logic       [ListEntries-1:0] slot_child;
  logic       [ListEntries-1:0] first_free;

  assign list_in = list_node_t'(node_i[$bits(list_node_t)-1:0]);

  always_comb begin
    for (int k = 0; k < ListEntries; k++) begin
      slot_free[k]   = !list_in.entry[k].is_child && (list_in.entry[k].value == '0);
      slot_prefix[k] = !list_in.entry[k].is_child && (list_in.entry[k].value == pos_i);
      slot_child[k]  = list_in.entry[k].is_child && (list_in.entry[k].value == index_i);
    end
    first_free = slot_free & ~(slot_free - 1'b1);
  end

  // LIST REWRITE
  list_node_t list_out;

  always_comb begin
    list_out = list_in;
    for (int k = 0; k < ListEntries; k++) begin
      if (set_prefix_i && first_free[k]) begin
        list_out.entry[k] = '{is_child: 1'b0, code: CODE_NONE, value: pos_i};
      end
      if (clear_prefix_i && slot_prefix[k]) begin
        list_out.entry[k] = '0;
      end
      if (set_child_i && (slot_child != '0 ? slot_child[k] : first_free[k])) begin
        list_out.entry[k] = '{is_child: 1'b1, code: code_i, value: index_i};
      end
      if (clear_child_i && slot_child[k]) begin
        list_out.entry[k] = '0;
      end
    end

    if (result_we_i) begin
      list_out.result_base = result_base_i;
    end

    if (first_we_i) begin
      unique case (first_code_i)
        CODE_LEAF: list_out.leaf_base = first_base_i;
        CODE_LIST: list_out.list_base = first_base_i[UnitAddrW-1:2];
        CODE_BITMAP: list_out.bitmap_base = first_base_i[UnitAddrW-1:4];
        default: ;
      endcase
    end
    if (first_stage_we_i) begin
      if (first_code_i == CODE_LEAF) begin
        list_out.leaf_stage = first_stage_i;
      end else begin
        list_out.int_stage = first_stage_i;
      end
    end

    if (second_we_i) begin
      unique case (second_code_i)
        CODE_LEAF: list_out.leaf_base = second_base_i;
        CODE_LIST: list_out.list_base = second_base_i[UnitAddrW-1:2];
        CODE_BITMAP: list_out.bitmap_base = second_base_i[UnitAddrW-1:4];
        default: ;
      endcase
    end
    if (second_stage_we_i) begin
      if (second_code_i == CODE_LEAF) begin
        list_out.leaf_stage = second_stage_i;
      end else begin
        list_out.int_stage = second_stage_i;
      end
    end
  end

  // BITMAP REWRITE
  bitmap_node_t bitmap_in;
  bitmap_node_t bitmap_out;

  assign bitmap_in = bitmap_node_t'(node_i[$bits(bitmap_node_t)-1:0]);

  always_comb begin
    bitmap_out = bitmap_in;
    if (set_prefix_i) begin
      bitmap_out.int_bitmap[pos_i] = 1'b1;
    end
    if (clear_prefix_i) begin
      bitmap_out.int_bitmap[pos_i] = 1'b0;
    end
    if (set_child_i) begin
      bitmap_out.child_code[index_i] = code_i;
    end
    if (clear_child_i) begin
      bitmap_out.child_code[index_i] = CODE_NONE;
    end

    if (result_we_i) begin
      bitmap_out.result_base = result_base_i;
    end

    if (first_we_i) begin
      unique case (first_code_i)
        CODE_LEAF: bitmap_out.leaf_base[quarter] = first_base_i;
        CODE_LIST: bitmap_out.list_base[quarter] = first_base_i[UnitAddrW-1:2];
        CODE_BITMAP: bitmap_out.bitmap_base[quarter] = first_base_i[UnitAddrW-1:4];
        default: ;
      endcase
    end
    if (first_stage_we_i) begin
      if (first_code_i == CODE_LEAF) begin
        bitmap_out.leaf_stage = first_stage_i;
      end else begin
        bitmap_out.int_stage = first_stage_i;
      end
    end

    if (second_we_i) begin
      unique case (second_code_i)
        CODE_LEAF: bitmap_out.leaf_base[quarter] = second_base_i;
        CODE_LIST: bitmap_out.list_base[quarter] = second_base_i[UnitAddrW-1:2];
        CODE_BITMAP: bitmap_out.bitmap_base[quarter] = second_base_i[UnitAddrW-1:4];
        default: ;
      endcase
    end
    if (second_stage_we_i) begin
      if (second_code_i == CODE_LEAF) begin
        bitmap_out.leaf_stage = second_stage_i;
      end else begin
        bitmap_out.int_stage = second_stage_i;
      end
    end
  end

  assign node_o = bitmap_i ? RowW'(bitmap_out) : RowW'(list_out);

  // Base low bits below the element size are zero by alignment
  logic unused_low_bits;
  assign unused_low_bits = ^{first_base_i[1:0], second_base_i[1:0]};

  `PYS_ASSERT(one_change_a, $onehot0({set_prefix_i, clear_prefix_i, set_child_i, clear_child_i}),
              clk_i, rst_ni)
  `PYS_ASSERT(
      list_room_a,
      (!bitmap_i && (set_prefix_i || (set_child_i && (slot_child == '0)))) |-> (slot_free != '0),
      clk_i, rst_ni)
  `PYS_ASSERT(list_clear_hits_a, (!bitmap_i && clear_child_i) |-> $onehot(slot_child), clk_i,
              rst_ni)
  `PYS_ASSERT(list_prefix_hits_a, (!bitmap_i && clear_prefix_i) |-> $onehot(slot_prefix), clk_i,
              rst_ni)

endmodule
