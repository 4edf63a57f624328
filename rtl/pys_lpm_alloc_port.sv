// Free-list link words of one memory, packed into update requests and read back from answers.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_port
  import pys_lpm_pkg::*;
#(
  parameter  int unsigned MemIndex   = 0,
  localparam int unsigned BlockAddrW = ResultPairW
) (
  input logic clk_i,
  input logic rst_ni,

  // ACCESS
  input  logic                         valid_i,
  input  logic                         write_i,
  input  logic        [BlockAddrW-1:0] addr_i,
  input  alloc_link_t                  link_i,
  output upd_req_t                     req_o,

  // ANSWER
  input  upd_rsp_t    rsp_i,
  output alloc_link_t link_o  // link word of addr_i in the answered row
);

  localparam bit IsResult = (MemIndex == NumStages);
  localparam int unsigned PairW = 2 * NextHopW;
  localparam int unsigned PairsPerRow = ResultLanes / 2;

  // LINK FORMATS
  function automatic logic [UnitW-1:0] bank_pack(input alloc_link_t link);
    bank_free_head_t head;
    head            = '0;
    head.order      = link.order;
    head.prev_valid = link.prev_valid;
    head.prev       = link.prev[UnitAddrW-1:0];
    head.next_valid = link.next_valid;
    head.next       = link.next[UnitAddrW-1:0];
    return head;
  endfunction

  function automatic alloc_link_t bank_unpack(input logic [UnitW-1:0] word);
    // verilator lint_off UNUSEDSIGNAL
    bank_free_head_t head;  // spare bits are ignored
    // verilator lint_on UNUSEDSIGNAL
    alloc_link_t     link;
    head            = word;
    link.order      = head.order;
    link.prev_valid = head.prev_valid;
    link.prev       = BlockAddrW'(head.prev);
    link.next_valid = head.next_valid;
    link.next       = BlockAddrW'(head.next);
    return link;
  endfunction

  function automatic logic [PairW-1:0] result_pack(input alloc_link_t link);
    result_free_head_t head;
    head.order = link.order;
    head.prev  = link.prev_valid ? link.prev : ResultNullPair;
    head.next  = link.next_valid ? link.next : ResultNullPair;
    return head;
  endfunction

  function automatic alloc_link_t result_unpack(input logic [PairW-1:0] word);
    result_free_head_t head;
    alloc_link_t       link;
    head            = word;
    link.order      = head.order;
    link.prev_valid = (head.prev != ResultNullPair);
    link.prev       = head.prev;
    link.next_valid = (head.next != ResultNullPair);
    link.next       = head.next;
    return link;
  endfunction

  // REQUEST
  // A write enables only the unit or the lane pair of the link word
  always_comb begin
    req_o       = '0;
    req_o.src   = UpdSrcAlloc;
    req_o.write = write_i;
    if (IsResult) begin
      req_o.mem                          = MEM_RESULT;
      req_o.row                          = UpdRowW'(addr_i[BlockAddrW-1:2]);
      req_o.mask                         = UnitsPerRow'(2'b11) << {addr_i[1:0], 1'b0};
      req_o.wdata[PairsPerRow*PairW-1:0] = {PairsPerRow{result_pack(link_i)}};
    end else begin
      req_o.mem   = MEM_BANK;
      req_o.stage = StageW'(MemIndex);
      req_o.row   = UpdRowW'(addr_i[UnitAddrW-1:4]);
      req_o.mask  = UnitsPerRow'(1) << addr_i[3:0];
      req_o.wdata = {UnitsPerRow{bank_pack(link_i)}};
    end
  end

  // ANSWER
  always_comb begin
    if (IsResult) begin
      link_o = result_unpack(rsp_i.rdata[addr_i[1:0]*PairW+:PairW]);
    end else begin
      link_o = bank_unpack(rsp_i.rdata[addr_i[3:0]*UnitW+:UnitW]);
    end
  end

  // Writes need no data back, and the clock, reset and valid serve the checks alone
  logic unused_inputs;
  assign unused_inputs = ^{rsp_i.src, rsp_i.write, clk_i, rst_ni, valid_i};

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned MemBlocks = IsResult ? ResultPairs : BankUnits;
`endif
  `PYS_ASSERT(addr_in_memory_a, valid_i |-> 32'(addr_i) < MemBlocks, clk_i, rst_ni)
  `PYS_ASSERT(
      link_in_memory_a,
      valid_i && write_i |-> (!link_i.prev_valid || 32'(link_i.prev) < MemBlocks) && (!link_i.next_valid || 32'(link_i.next) < MemBlocks),
      clk_i, rst_ni)

endmodule
