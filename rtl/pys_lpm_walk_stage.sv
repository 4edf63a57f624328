// Walk stage: reads and decodes one trie node per lookup from its own bank.
`include "pys_lpm_assert.svh"

module pys_lpm_walk_stage
  import pys_lpm_pkg::*;
  import pys_lpm_walk_pkg::*;
#(
  parameter int unsigned Stage = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic        valid_i,
  input logic        read_i,           // this stage reads its bank
  input walk_state_t state_i,
  input logic        pending_valid_i,
  input pending_t    pending_i,

  output logic                bank_rd_valid_o,
  output logic [RowAddrW-1:0] bank_rd_row_o,
  input  logic [    RowW-1:0] bank_rd_data_i,

  output logic        valid_o,
  output logic        read_o,           // the next stage reads its bank
  output walk_state_t state_o,
  output logic        pending_valid_o,
  output pending_t    pending_o
);

  localparam int unsigned ColumnW = 4;
  localparam int unsigned QuadW = RowW / 4;  // list node or IPv6 leaf
  localparam int unsigned Ipv4W = 32;
  localparam int unsigned Ipv4LenW = 6;
  localparam int unsigned RelLenW = 3;
  localparam int unsigned NumRelLens = 8;
  localparam int unsigned PositionW = 8;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned QuarterIndexW = 6;
  localparam int unsigned ListRankW = 4;  // the matching entry is never below itself
  localparam int unsigned QuarterRankW = 6;
  localparam int unsigned ListScale = 2;  // list bases count 4-unit lists
  localparam int unsigned BitmapScale = 4;  // bitmap bases count 16-unit rows
  localparam logic [StageW-1:0] NextStage = StageW'(Stage + 1);
  // The last levels are read only by assertions
  // verilator lint_off UNUSEDPARAM
  localparam logic [LevelW-1:0] LastIpv4Level = LevelW'(Ipv4Levels - 1);
  localparam logic [LevelW-1:0] LastIpv6Level = LevelW'(MaxLevels - 1);
  // verilator lint_on UNUSEDPARAM

  // READ CYCLE
  walk_state_t read_state;
  logic [7:0] read_kbyte;
  logic [IndexMaskW-1:0] read_index_mask;

  logic decode_valid_q;
  logic decode_read_q;
  walk_state_t decode_state_q;
  logic [7:0] decode_kbyte_q;
  logic [IndexMaskW-1:0] decode_index_mask_q;  // child indices of the quarter below the key byte

  assign bank_rd_valid_o = read_i;
  assign bank_rd_row_o   = state_i.next.addr[UnitAddrW-1:ColumnW];

  // The rank left by the previous stage is added here, off the decode path.
  always_comb begin
    read_state = state_i;
    if (pending_valid_i) begin
      read_state.best.value = NextHopW'(pending_index(pending_i));
    end
  end

  assign read_kbyte = key_byte(state_i.key, state_i.level);

  always_comb begin
    for (int j = 0; j < IndexMaskW; j++) begin
      read_index_mask[j] = QuarterIndexW'(j) < read_kbyte[QuarterIndexW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      decode_read_q  <= 1'b0;
    end else begin
      decode_valid_q <= valid_i;
      decode_read_q  <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    decode_state_q      <= read_state;
    decode_kbyte_q      <= read_kbyte;
    decode_index_mask_q <= read_index_mask;
  end

  // NODE EXTRACT
  logic         [ColumnW-1:0] column;
  logic         [  QuadW-1:0] quad;
  // Spare bits of the node formats are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  leaf4_t                     leaf4;
  leaf6_t                     leaf6;
  list_node_t                 list;
  bitmap_node_t               bitmap;
  /* verilator lint_on UNUSEDSIGNAL */
  code_e                      kind;
  logic                       is_bitmap;

  assign column    = decode_state_q.next.addr[ColumnW-1:0];
  assign quad      = bank_rd_data_i[QuadW*column[ColumnW-1:2]+:QuadW];
  assign leaf4     = leaf4_t'(quad[UnitW*column[1:0]+:UnitW]);
  assign leaf6     = leaf6_t'(quad);
  assign list      = list_node_t'(quad);
  assign bitmap    = bitmap_node_t'(bank_rd_data_i);
  assign kind      = decode_state_q.next.code;
  assign is_bitmap = kind == CODE_BITMAP;

  // LEAF COMPARE
  logic  [Ipv4W-1:0] leaf4_mask;
  logic  [ KeyW-1:0] leaf6_mask;
  logic              leaf4_match;
  logic              leaf6_match;
  logic              leaf_match;
  best_t             leaf_best;

  always_comb begin
    for (int j = 0; j < Ipv4W; j++) begin
      leaf4_mask[Ipv4W-1-j] = Ipv4LenW'(j) < leaf4.len;
    end
    for (int j = 0; j < KeyW; j++) begin
      leaf6_mask[KeyW-1-j] = LenW'(j) < leaf6.len;
    end
  end

  assign leaf4_match = ((decode_state_q.key[KeyW-1-:Ipv4W] ^ leaf4.prefix) & leaf4_mask) == '0;
  assign leaf6_match = ((decode_state_q.key ^ leaf6.prefix) & leaf6_mask) == '0;

  always_comb begin
    leaf_best.kind = BEST_INLINE;
    if (decode_state_q.family == FAM_IPV4) begin
      leaf_match      = leaf4_match;
      leaf_best.len   = LenW'(leaf4.len);
      leaf_best.value = leaf4.nh;
    end else begin
      leaf_match      = leaf6_match;
      leaf_best.len   = leaf6.len;
      leaf_best.value = leaf6.nh;
    end
  end

  // PREFIX MATCH
  logic [  PositionW-1:0] position       [NumRelLens];
  logic [ NumRelLens-1:0] bitmap_present;
  logic [ NumRelLens-1:0] list_present;
  logic [ NumRelLens-1:0] present;
  logic [    RelLenW-1:0] match_rel;
  logic [  PositionW-1:0] match_position;
  logic [  RankBitsW-1:0] bitmap_below;
  logic [ListEntries-1:0] list_below;

  always_comb begin
    for (int r = 0; r < NumRelLens; r++) begin
      position[r]       = prefix_pos(decode_kbyte_q, RelLenW'(r));
      bitmap_present[r] = bitmap.int_bitmap[position[r]];
      list_present[r]   = 1'b0;
      for (int k = 0; k < ListEntries; k++) begin
        list_present[r] |= !list.entry[k].is_child && (list.entry[k].value == position[r]);
      end
    end
  end

  assign present = is_bitmap ? bitmap_present : list_present;

  always_comb begin
    match_rel = '0;
    for (int r = 1; r < NumRelLens; r++) begin
      if (present[r]) begin
        match_rel = RelLenW'(r);
      end
    end
  end

  assign match_position = position[match_rel];

  always_comb begin
    for (int j = 1; j <= RankBitsW; j++) begin
      bitmap_below[j-1] = bitmap.int_bitmap[j] && (PositionW'(j) < match_position);
    end
    for (int k = 0; k < ListEntries; k++) begin
      list_below[k] = !list.entry[k].is_child && (list.entry[k].value != '0) &&
                      (list.entry[k].value < match_position);
    end
  end

  // CHILD INDEX
  logic  [   QuarterW-1:0] quarter;
  code_e                   quarter_code   [IndexMaskW];
  logic  [ IndexMaskW-1:0] quarter_leaf;
  logic  [ IndexMaskW-1:0] quarter_list;
  logic  [ IndexMaskW-1:0] quarter_bitmap;
  code_e                   bitmap_child;
  logic  [ListEntries-1:0] list_hit;
  logic  [ListEntries-1:0] list_leaf;
  logic  [ListEntries-1:0] list_list;
  logic  [ListEntries-1:0] list_bitmap;
  code_e                   list_child;

  assign quarter = decode_kbyte_q[7-:QuarterW];

  always_comb begin
    for (int j = 0; j < IndexMaskW; j++) begin
      quarter_code[j]   = bitmap.child_code[{quarter, QuarterIndexW'(j)}];
      quarter_leaf[j]   = decode_index_mask_q[j] && (quarter_code[j] == CODE_LEAF);
      quarter_list[j]   = decode_index_mask_q[j] && (quarter_code[j] == CODE_LIST);
      quarter_bitmap[j] = decode_index_mask_q[j] && (quarter_code[j] == CODE_BITMAP);
    end
  end

  assign bitmap_child = quarter_code[decode_kbyte_q[QuarterIndexW-1:0]];

  always_comb begin
    list_child = CODE_NONE;
    for (int k = 0; k < ListEntries; k++) begin
      list_hit[k] = list.entry[k].is_child && (list.entry[k].value == decode_kbyte_q);
      list_leaf[k]   = list.entry[k].is_child && (list.entry[k].code == CODE_LEAF) &&
                       (list.entry[k].value < decode_kbyte_q);
      list_list[k]   = list.entry[k].is_child && (list.entry[k].code == CODE_LIST) &&
                       (list.entry[k].value < decode_kbyte_q);
      list_bitmap[k] = list.entry[k].is_child && (list.entry[k].code == CODE_BITMAP) &&
                       (list.entry[k].value < decode_kbyte_q);
      list_child = code_e'(list_child | (list_hit[k] ? list.entry[k].code : CODE_NONE));
    end
  end

  // CHILD ADDRESS
  // Ranks are counted for every code at once and picked by the child code afterwards,
  // so the 256-way code select runs beside the popcounts instead of ahead of them.
  logic      [QuarterRankW-1:0] leaf_rank;
  logic      [QuarterRankW-1:0] list_rank;
  logic      [QuarterRankW-1:0] bitmap_rank;
  logic      [   UnitAddrW-1:0] leaf_base;
  logic      [   UnitAddrW-1:0] list_base;
  logic      [   UnitAddrW-1:0] bitmap_base;
  logic      [      StageW-1:0] leaf_stage;
  logic      [      StageW-1:0] int_stage;
  code_e                        child;
  node_ptr_t                    child_ptr;

  always_comb begin
    if (is_bitmap) begin
      leaf_rank   = QuarterRankW'(count_ones(CountBits'(quarter_leaf)));
      list_rank   = QuarterRankW'(count_ones(CountBits'(quarter_list)));
      bitmap_rank = QuarterRankW'(count_ones(CountBits'(quarter_bitmap)));
      leaf_base   = bitmap.leaf_base[quarter];
      list_base   = UnitAddrW'(bitmap.list_base[quarter]);
      bitmap_base = UnitAddrW'(bitmap.bitmap_base[quarter]);
      leaf_stage  = bitmap.leaf_stage;
      int_stage   = bitmap.int_stage;
      child       = bitmap_child;
    end else begin
      leaf_rank   = QuarterRankW'(ListRankW'(count_ones(CountBits'(list_leaf))));
      list_rank   = QuarterRankW'(ListRankW'(count_ones(CountBits'(list_list))));
      bitmap_rank = QuarterRankW'(ListRankW'(count_ones(CountBits'(list_bitmap))));
      leaf_base   = list.leaf_base;
      list_base   = UnitAddrW'(list.list_base);
      bitmap_base = UnitAddrW'(list.bitmap_base);
      leaf_stage  = list.leaf_stage;
      int_stage   = list.int_stage;
      child       = list_child;
    end
  end

  always_comb begin
    child_ptr.code  = child;
    child_ptr.stage = (child == CODE_LEAF) ? leaf_stage : int_stage;
    unique case (child)
      CODE_LIST: begin
        child_ptr.addr = UnitAddrW'({list_base + UnitAddrW'(list_rank), ListScale'(0)});
      end
      CODE_BITMAP: begin
        child_ptr.addr = UnitAddrW'({bitmap_base + UnitAddrW'(bitmap_rank), BitmapScale'(0)});
      end
      default: begin
        if (decode_state_q.family == FAM_IPV4) begin
          child_ptr.addr = leaf_base + UnitAddrW'(leaf_rank);
        end else begin
          child_ptr.addr = leaf_base + UnitAddrW'({leaf_rank, 2'b00});
        end
      end
    endcase
  end

  // NEXT STATE
  logic        node_match;
  walk_state_t out_state_d;
  pending_t    out_pending_d;
  logic        out_pending_valid_d;
  logic        out_read_d;

  assign node_match = |present;

  always_comb begin
    out_state_d         = decode_state_q;
    out_pending_d.base  = list.result_base;
    out_pending_d.below = RankBitsW'(list_below);
    out_pending_valid_d = 1'b0;
    if (is_bitmap) begin
      out_pending_d.base  = bitmap.result_base;
      out_pending_d.below = bitmap_below;
    end
    if (decode_read_q) begin
      if (kind == CODE_LEAF) begin
        out_state_d.next.code = CODE_NONE;
        if (leaf_match) begin
          out_state_d.best = leaf_best;
        end
      end else begin
        out_state_d.next  = child_ptr;
        out_state_d.level = decode_state_q.level + 1'b1;
        if (node_match) begin
          out_state_d.best.kind = BEST_RESULT;
          out_state_d.best.len  = LenW'({decode_state_q.level, match_rel}) + 1'b1;
          out_pending_valid_d   = decode_valid_q;
        end
      end
    end
  end

  assign out_read_d = decode_valid_q && (out_state_d.next.code != CODE_NONE) &&
                      (out_state_d.next.stage == NextStage);

  logic        out_valid_q;
  logic        out_read_q;
  walk_state_t out_state_q;
  logic        out_pending_valid_q;
  pending_t    out_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q         <= 1'b0;
      out_read_q          <= 1'b0;
      out_pending_valid_q <= 1'b0;
    end else begin
      out_valid_q         <= decode_valid_q;
      out_read_q          <= out_read_d;
      out_pending_valid_q <= out_pending_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_state_q   <= out_state_d;
    out_pending_q <= out_pending_d;
  end

  assign valid_o         = out_valid_q;
  assign read_o          = out_read_q;
  assign state_o         = out_state_q;
  assign pending_valid_o = out_pending_valid_q;
  assign pending_o       = out_pending_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic last_level;
  logic own_stage;
  logic quad_read;
  logic leaf4_read;
  logic leaf6_read;
  logic child_read;
  logic child_stage_ok;

  assign last_level = decode_state_q.level ==
                      ((decode_state_q.family == FAM_IPV4) ? LastIpv4Level : LastIpv6Level);
  assign own_stage = valid_i && (state_i.next.code != CODE_NONE) &&
                     (state_i.next.stage == StageW'(Stage));
  assign leaf4_read = decode_read_q && (kind == CODE_LEAF) && (decode_state_q.family == FAM_IPV4);
  assign leaf6_read = decode_read_q && (kind == CODE_LEAF) && (decode_state_q.family == FAM_IPV6);
  assign quad_read = (decode_read_q && (kind == CODE_LIST)) || leaf6_read;
  assign child_read = decode_valid_q && decode_read_q && (kind != CODE_LEAF) && (child != CODE_NONE);
  assign child_stage_ok = (child_ptr.stage > StageW'(Stage)) && (32'(child_ptr.stage) < NumStages);
`endif

  `PYS_ASSERT_KNOWN(read_known_a, read_i, clk_i, rst_ni)
  `PYS_ASSERT(read_own_stage_a, read_i |-> own_stage, clk_i, rst_ni)
  `PYS_ASSERT(pending_after_node_a,
              pending_valid_i |-> valid_i && (state_i.best.kind == BEST_RESULT), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(node_known_a, decode_read_q ? kind : CODE_NONE, clk_i, rst_ni)
  `PYS_ASSERT(bitmap_aligned_a, decode_read_q && is_bitmap |-> column == '0, clk_i, rst_ni)
  `PYS_ASSERT(quad_aligned_a, quad_read |-> column[1:0] == '0, clk_i, rst_ni)
  `PYS_ASSERT(leaf4_length_a, leaf4_read |-> (leaf4.len != '0) && (32'(leaf4.len) <= Ipv4W), clk_i,
              rst_ni)
  `PYS_ASSERT(leaf6_length_a, leaf6_read |-> (leaf6.len != '0) && (32'(leaf6.len) <= KeyW), clk_i,
              rst_ni)
  `PYS_ASSERT(list_index_unique_a, decode_read_q && (kind == CODE_LIST) |-> $onehot0(list_hit),
              clk_i, rst_ni)
  `PYS_ASSERT(child_stage_later_a, child_read |-> child_stage_ok, clk_i, rst_ni)
  `PYS_ASSERT(child_level_a, child_read |-> !last_level, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(read_out_known_a, read_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(pending_out_known_a, pending_valid_o, clk_i, rst_ni)

endmodule
