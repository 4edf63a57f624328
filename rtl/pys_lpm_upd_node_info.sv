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

  localparam int unsigned Positions = 256;
  localparam int unsigned NumCodes = 4;
  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned QuarterIndexW = 6;
  localparam int unsigned QuarterSize = Positions / Quarters;
  localparam int unsigned TreeLevels = 9;  // log2 of twice Positions
  localparam int unsigned PositionLevels = $clog2(Positions);
  localparam int unsigned QuarterLevels = $clog2(QuarterSize);
  localparam int unsigned ListLevels = $clog2(ListEntries);

  // The adders are written out as gates, because Yosys merges a tree of
  // additions into one carry-save sum over every flag, which maps about
  // 250 ps slower than a tree of ripple-carry adders.
  function automatic logic [CountW-1:0] add_counts(input logic [CountW-1:0] augend,
                                                   input logic [CountW-1:0] addend,
                                                   input int unsigned width);
    logic [CountW-1:0] sum;
    logic              carry;
    sum   = '0;
    carry = 1'b0;
    for (int i = 0; i < width; i++) begin
      sum[i] = augend[i] ^ addend[i] ^ carry;
      carry  = (augend[i] & addend[i]) | (carry & (augend[i] ^ addend[i]));
    end
    if (width < CountW) begin
      sum[width] = carry;
    end
    return sum;
  endfunction

  // Balanced adder tree over the low 2**levels flags
  function automatic logic [CountW-1:0] count_flags(input logic [Positions-1:0] flags,
                                                    input int unsigned levels);
    logic [CountW-1:0] sum[Positions];
    for (int i = 0; i < (1 << levels); i++) begin
      sum[i] = CountW'(flags[i]);
    end
    for (int level = 0; level < levels; level++) begin
      for (int i = 0; i < ((1 << levels) >> (level + 1)); i++) begin
        sum[i] = add_counts(sum[2*i], sum[2*i+1], level + 1);
      end
    end
    return sum[0];
  endfunction

  // Exactly one bit set, as a tree of any and many flags
  function automatic logic exactly_one(input logic [2*Positions-1:0] bits);
    logic any [2*Positions];
    logic many[2*Positions];
    for (int i = 0; i < 2 * Positions; i++) begin
      any[i]  = bits[i];
      many[i] = 1'b0;
    end
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < ((2 * Positions) >> (level + 1)); i++) begin
        many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return any[0] && !many[0];
  endfunction

  list_node_t                  list;
  bitmap_node_t                bitmap;
  logic         [QuarterW-1:0] quarter;

  assign list    = list_node_t'(node_i[$bits(list_node_t)-1:0]);
  assign bitmap  = bitmap_node_t'(node_i[$bits(bitmap_node_t)-1:0]);
  assign quarter = index_i[7-:QuarterW];

  // LIST NODE
  logic  [ListEntries-1:0]                  list_prefix;
  logic  [ListEntries-1:0]                  list_child;
  logic  [ListEntries-1:0]                  list_hit;
  logic  [ListEntries-1:0]                  list_prefix_below;
  logic  [ListEntries-1:0]                  list_leaf_in_quarter;
  logic  [ListEntries-1:0]                  list_leaf_below_quarter;
  logic  [   NumCodes-1:0][ListEntries-1:0] list_of_code;
  logic  [   NumCodes-1:0][ListEntries-1:0] list_code_below;
  logic                                     list_present;
  code_e                                    list_code;
  logic  [     CountW-1:0]                  list_rank;
  logic  [     CountW-1:0]                  list_prefixes;
  logic  [   NumCodes-1:0][     CountW-1:0] list_count;
  logic  [   NumCodes-1:0][     CountW-1:0] list_below_index;
  logic  [     CountW-1:0]                  list_in_quarter;
  logic  [     CountW-1:0]                  list_below_quarter;
  logic                                     list_full;
  logic                                     list_single;

  always_comb begin
    list_present = 1'b0;
    list_code    = CODE_NONE;
    for (int k = 0; k < ListEntries; k++) begin
      list_prefix[k] = !list.entry[k].is_child && (list.entry[k].value != '0);
      list_child[k] = list.entry[k].is_child;
      list_hit[k] = list_child[k] && (list.entry[k].value == index_i);
      list_prefix_below[k] = list_prefix[k] && (list.entry[k].value < pos_i);
      list_leaf_in_quarter[k] = list_child[k] && (list.entry[k].code == CODE_LEAF) &&
                                (list.entry[k].value[7-:QuarterW] == quarter);
      list_leaf_below_quarter[k] = list_child[k] && (list.entry[k].code == CODE_LEAF) &&
                                   (list.entry[k].value[7-:QuarterW] < quarter);
      for (int c = 0; c < NumCodes; c++) begin
        list_of_code[c][k]    = list_child[k] && (list.entry[k].code == code_e'(c));
        list_code_below[c][k] = list_of_code[c][k] && (list.entry[k].value < index_i);
      end
      list_present |= list_prefix[k] && (list.entry[k].value == pos_i);
      // Child indices of a list are unique, so at most one entry hits
      list_code = code_e'(list_code | (list_hit[k] ? list.entry[k].code : CODE_NONE));
    end
  end

  assign list_rank          = count_flags(Positions'(list_prefix_below), ListLevels);
  assign list_prefixes      = count_flags(Positions'(list_prefix), ListLevels);
  assign list_in_quarter    = count_flags(Positions'(list_leaf_in_quarter), ListLevels);
  assign list_below_quarter = count_flags(Positions'(list_leaf_below_quarter), ListLevels);

  for (genvar c = 0; c < NumCodes; c++) begin : g_list_code
    assign list_count[c]       = count_flags(Positions'(list_of_code[c]), ListLevels);
    assign list_below_index[c] = count_flags(Positions'(list_code_below[c]), ListLevels);
  end

  assign list_full = &(list_prefix | list_child);

  // PAIR OF ENTRIES
  logic        [ListEntries-1:0] list_used;
  logic        [ListEntries-1:0] list_first;
  logic        [ListEntries-1:0] list_second;
  list_entry_t [            1:0] list_pair_entry;
  logic                          list_pair;
  logic        [     CountW-1:0] list_entries;

  assign list_used    = list_prefix | list_child;
  assign list_first   = list_used & ~(list_used - 1'b1);
  assign list_second  = list_used & ~list_first;
  assign list_entries = count_flags(Positions'(list_used), ListLevels);
  assign list_pair    = list_entries == CountW'(2);

  always_comb begin
    list_pair_entry = '0;
    for (int k = 0; k < ListEntries; k++) begin
      if (list_first[k]) begin
        list_pair_entry[0] = list.entry[k];
      end
      if (list_second[k]) begin
        list_pair_entry[1] = list.entry[k];
      end
    end
  end
  assign list_single = exactly_one((2 * Positions)'(list_prefix | list_child));

  // BITMAP NODE
  logic  [  Positions-1:0]                  bitmap_prefix;
  logic  [  Positions-1:0]                  bitmap_prefix_below;
  logic  [  Positions-1:0]                  bitmap_child;
  code_e [QuarterSize-1:0]                  quarter_code;
  logic  [   NumCodes-1:0][QuarterSize-1:0] quarter_of_code;
  logic  [   NumCodes-1:0][QuarterSize-1:0] quarter_code_below;
  logic  [     CountW-1:0]                  bitmap_rank;
  logic  [     CountW-1:0]                  bitmap_prefixes;
  logic  [     CountW-1:0]                  bitmap_children;
  logic  [   NumCodes-1:0][     CountW-1:0] bitmap_in_quarter;
  logic  [   NumCodes-1:0][     CountW-1:0] bitmap_below_index;
  logic                                     bitmap_has_leaf;
  logic                                     bitmap_has_internal;
  logic                                     bitmap_single;

  always_comb begin
    bitmap_has_leaf     = 1'b0;
    bitmap_has_internal = 1'b0;
    for (int p = 0; p < Positions; p++) begin
      // Position 0 is unused by format
      bitmap_prefix[p]       = (p != 0) && bitmap.int_bitmap[p];
      bitmap_prefix_below[p] = bitmap_prefix[p] && (p < 32'(pos_i));
      bitmap_child[p]        = bitmap.child_code[p] != CODE_NONE;
      bitmap_has_leaf |= bitmap.child_code[p] == CODE_LEAF;
      bitmap_has_internal |= (bitmap.child_code[p] == CODE_LIST) ||
                             (bitmap.child_code[p] == CODE_BITMAP);
    end
    for (int j = 0; j < QuarterSize; j++) begin
      quarter_code[j] = bitmap.child_code[{quarter, QuarterIndexW'(j)}];
      for (int c = 0; c < NumCodes; c++) begin
        quarter_of_code[c][j]    = quarter_code[j] == code_e'(c);
        quarter_code_below[c][j] = quarter_of_code[c][j] && (j < 32'(index_i[QuarterIndexW-1:0]));
      end
    end
  end

  assign bitmap_rank     = count_flags(bitmap_prefix_below, PositionLevels);
  assign bitmap_prefixes = count_flags(bitmap_prefix, PositionLevels);
  assign bitmap_children = count_flags(bitmap_child, PositionLevels);

  for (genvar c = 0; c < NumCodes; c++) begin : g_bitmap_code
    assign bitmap_in_quarter[c]  = count_flags(Positions'(quarter_of_code[c]), QuarterLevels);
    assign bitmap_below_index[c] = count_flags(Positions'(quarter_code_below[c]), QuarterLevels);
  end

  assign bitmap_single = exactly_one({bitmap_prefix, bitmap_child});

  // SELECT BY KIND
  always_comb begin
    if (bitmap_i) begin
      facts_o.present                 = bitmap.int_bitmap[pos_i];
      facts_o.prefix_rank             = bitmap_rank;
      facts_o.prefix_count            = bitmap_prefixes;
      facts_o.entries                 = add_counts(bitmap_prefixes, bitmap_children, CountW);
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
      facts_o.single                  = bitmap_single;
      facts_o.pair                    = 1'b0;
      facts_o.pair_entry              = '0;
      facts_o.leaf_stage              = bitmap.leaf_stage;
      facts_o.int_stage               = bitmap.int_stage;
      facts_o.result_base             = bitmap.result_base;
    end else begin
      facts_o.present                 = list_present;
      facts_o.prefix_rank             = list_rank;
      facts_o.prefix_count            = list_prefixes;
      facts_o.entries                 = list_entries;
      facts_o.code                    = list_code;
      facts_o.group_count             = list_count;
      facts_o.group_rank              = list_below_index;
      facts_o.leaf_quarter_count      = list_in_quarter;
      facts_o.leaf_quarter_below      = list_below_quarter;
      facts_o.group_base[CODE_NONE]   = '0;
      facts_o.group_base[CODE_LEAF]   = list.leaf_base;
      facts_o.group_base[CODE_LIST]   = UnitAddrW'({list.list_base, 2'b00});
      facts_o.group_base[CODE_BITMAP] = UnitAddrW'({list.bitmap_base, 4'b0000});
      facts_o.has_leaf                = |list_of_code[CODE_LEAF];
      facts_o.has_internal            = |{list_of_code[CODE_LIST], list_of_code[CODE_BITMAP]};
      facts_o.full                    = list_full;
      facts_o.single                  = list_single;
      facts_o.pair                    = list_pair;
      facts_o.pair_entry              = list_pair_entry;
      facts_o.leaf_stage              = list.leaf_stage;
      facts_o.int_stage               = list.int_stage;
      facts_o.result_base             = list.result_base;
    end
  end

  // Spare fields are zero by format
  logic unused_spare;
  assign unused_spare = ^{list.spare, bitmap.spare};

  `PYS_ASSERT(list_count_bound_a, !bitmap_i |-> (list_prefixes <= CountW'(ListEntries)), clk_i,
              rst_ni)
  `PYS_ASSERT(position_nonzero_a, pos_i != '0, clk_i, rst_ni)

endmodule
