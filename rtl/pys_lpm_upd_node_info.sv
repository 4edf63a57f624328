// Decode of a list or bitmap node around one prefix position and one child index.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_node_info
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  // Clock and reset serve only the assertions, which synthesis leaves out
  // verilator lint_off UNUSEDSIGNAL
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        [RowW-1:0] node_i,
  input  logic                   bitmap_i,
  input  logic        [     7:0] pos_i,
  input  logic        [     7:0] index_i,
  output node_facts_t            facts_o
);

  list_node_t         list;
  bitmap_node_t       bitmap;
  logic         [1:0] quarter;

  assign list    = list_node_t'(node_i[$bits(list_node_t)-1:0]);
  assign bitmap  = bitmap_node_t'(node_i[$bits(bitmap_node_t)-1:0]);
  assign quarter = index_i[7:6];

  // LIST NODE
  logic                           list_present;
  logic  [CountW-1:0]             list_rank;
  logic  [CountW-1:0]             list_prefixes;
  logic  [CountW-1:0]             list_used;
  code_e                          list_code;
  logic  [       3:0][CountW-1:0] list_count;
  logic  [       3:0][CountW-1:0] list_below_index;
  logic  [CountW-1:0]             list_in_quarter;
  logic  [CountW-1:0]             list_below_quarter;

  always_comb begin
    list_present       = 1'b0;
    list_rank          = '0;
    list_prefixes      = '0;
    list_used          = '0;
    list_code          = CODE_NONE;
    list_count         = '0;
    list_below_index   = '0;
    list_in_quarter    = '0;
    list_below_quarter = '0;
    for (int k = 0; k < ListEntries; k++) begin
      if (!list.entry[k].is_child && (list.entry[k].value != '0)) begin
        list_prefixes = list_prefixes + 1'b1;
        list_used     = list_used + 1'b1;
        if (list.entry[k].value == pos_i) begin
          list_present = 1'b1;
        end
        if (list.entry[k].value < pos_i) begin
          list_rank = list_rank + 1'b1;
        end
      end
      if (list.entry[k].is_child) begin
        list_used                      = list_used + 1'b1;
        list_count[list.entry[k].code] = list_count[list.entry[k].code] + 1'b1;
        if (list.entry[k].value == index_i) begin
          list_code = list.entry[k].code;
        end
        if (list.entry[k].value < index_i) begin
          list_below_index[list.entry[k].code] = list_below_index[list.entry[k].code] + 1'b1;
        end
        if ((list.entry[k].code == CODE_LEAF) && (list.entry[k].value[7:6] == quarter)) begin
          list_in_quarter = list_in_quarter + 1'b1;
        end
        if ((list.entry[k].code == CODE_LEAF) && (list.entry[k].value[7:6] < quarter)) begin
          list_below_quarter = list_below_quarter + 1'b1;
        end
      end
    end
  end

  // BITMAP NODE
  logic [CountW-1:0]             bitmap_rank;
  logic [CountW-1:0]             bitmap_prefixes;
  logic [CountW-1:0]             bitmap_children;
  logic [       3:0][CountW-1:0] bitmap_in_quarter;
  logic [       3:0][CountW-1:0] bitmap_below_index;
  logic                          bitmap_has_leaf;
  logic                          bitmap_has_internal;

  always_comb begin
    bitmap_rank         = '0;
    bitmap_prefixes     = '0;
    bitmap_children     = '0;
    bitmap_in_quarter   = '0;
    bitmap_below_index  = '0;
    bitmap_has_leaf     = 1'b0;
    bitmap_has_internal = 1'b0;
    for (int p = 1; p < 256; p++) begin
      bitmap_prefixes = bitmap_prefixes + CountW'(bitmap.int_bitmap[p]);
      if (p < 32'(pos_i)) begin
        bitmap_rank = bitmap_rank + CountW'(bitmap.int_bitmap[p]);
      end
    end
    for (int i = 0; i < 256; i++) begin
      if (bitmap.child_code[i] != CODE_NONE) begin
        bitmap_children = bitmap_children + 1'b1;
      end
      if (bitmap.child_code[i] == CODE_LEAF) begin
        bitmap_has_leaf = 1'b1;
      end
      if ((bitmap.child_code[i] == CODE_LIST) || (bitmap.child_code[i] == CODE_BITMAP)) begin
        bitmap_has_internal = 1'b1;
      end
    end
    for (int j = 0; j < 64; j++) begin
      bitmap_in_quarter[bitmap.child_code[{
        quarter, 6'(j)
      }]] = bitmap_in_quarter[bitmap.child_code[{quarter, 6'(j)}]] + 1'b1;
      if (j < 32'(index_i[5:0])) begin
        bitmap_below_index[bitmap.child_code[{
          quarter, 6'(j)
        }]] = bitmap_below_index[bitmap.child_code[{quarter, 6'(j)}]] + 1'b1;
      end
    end
  end

  // SELECT BY KIND
  always_comb begin
    if (bitmap_i) begin
      facts_o.present                 = bitmap.int_bitmap[pos_i];
      facts_o.prefix_rank             = bitmap_rank;
      facts_o.prefix_count            = bitmap_prefixes;
      facts_o.code                    = bitmap.child_code[index_i];
      facts_o.group_count             = bitmap_in_quarter;
      facts_o.group_rank              = bitmap_below_index;
      facts_o.leaf_quarter_count      = bitmap_in_quarter[CODE_LEAF];
      facts_o.leaf_quarter_below      = '0;
      facts_o.group_base[CODE_NONE]   = '0;
      facts_o.group_base[CODE_LEAF]   = bitmap.leaf_base[quarter];
      facts_o.group_base[CODE_LIST]   = UnitAddrW'({bitmap.list_base[quarter], 2'b00});
      facts_o.group_base[CODE_BITMAP] = UnitAddrW'({bitmap.bitmap_base[quarter], 4'b0000});
      facts_o.has_leaf                = bitmap_has_leaf;
      facts_o.has_internal            = bitmap_has_internal;
      facts_o.full                    = 1'b0;
      facts_o.single                  = (bitmap_prefixes + bitmap_children) == CountW'(1);
      facts_o.leaf_stage              = bitmap.leaf_stage;
      facts_o.int_stage               = bitmap.int_stage;
      facts_o.result_base             = bitmap.result_base;
    end else begin
      facts_o.present = list_present;
      facts_o.prefix_rank = list_rank;
      facts_o.prefix_count = list_prefixes;
      facts_o.code = list_code;
      facts_o.group_count = list_count;
      facts_o.group_rank = list_below_index;
      facts_o.leaf_quarter_count = list_in_quarter;
      facts_o.leaf_quarter_below = list_below_quarter;
      facts_o.group_base[CODE_NONE] = '0;
      facts_o.group_base[CODE_LEAF] = list.leaf_base;
      facts_o.group_base[CODE_LIST] = UnitAddrW'({list.list_base, 2'b00});
      facts_o.group_base[CODE_BITMAP] = UnitAddrW'({list.bitmap_base, 4'b0000});
      facts_o.has_leaf = list_count[CODE_LEAF] != '0;
      facts_o.has_internal = (list_count[CODE_LIST] != '0) || (list_count[CODE_BITMAP] != '0);
      facts_o.full = list_used == CountW'(ListEntries);
      facts_o.single = list_used == CountW'(1);
      facts_o.leaf_stage = list.leaf_stage;
      facts_o.int_stage = list.int_stage;
      facts_o.result_base = list.result_base;
    end
  end

  // Spare fields are zero by format
  logic unused_spare;
  assign unused_spare = ^{list.spare, bitmap.spare};

  `PYS_ASSERT(list_count_bound_a, !bitmap_i |-> (list_used <= CountW'(ListEntries)), clk_i, rst_ni)
  `PYS_ASSERT(position_nonzero_a, pos_i != '0, clk_i, rst_ni)

endmodule
