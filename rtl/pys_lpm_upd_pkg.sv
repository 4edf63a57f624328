// Types and helpers shared by the units of the update engine.
package pys_lpm_upd_pkg;

  import pys_lpm_pkg::*;

  localparam int unsigned CountW = 9;  // elements of one array, up to 256
  localparam int unsigned AllocLogDepth = 28;  // a chain of 16 lists, four arrays and a moved group
  localparam int unsigned LogIdxW = 5;
  localparam int unsigned FixedFrees = 4;
  localparam int unsigned ShrinkFrees = 12;  // quarter arrays of a shrunk bitmap node, per code
  localparam int unsigned FreeSlotW = 5;
  localparam int unsigned MoveSlots = 8;  // list and bitmap arrays of four quarters
  localparam int unsigned RootListResv = 16;  // a level-0 list node's units for its conversion
  typedef logic [MoveSlots-1:0][UnitAddrW-1:0] move_bases_t;
  // A bitmap node left with this many entries or fewer becomes a list. The gap to the 17 entries
  // that make a list grow keeps a route inserted and deleted at the boundary from rebuilding nodes.
  localparam int unsigned ShrinkEntries = 12;
  localparam int unsigned LeafW = 256;
  localparam int unsigned PairLeafW = 2 * LeafW;
  localparam int unsigned PairResultW = 2 * NextHopW;
  localparam logic [StageW-1:0] LastStage = StageW'(NumStages - 1);

  typedef enum logic [4:0] {
    StIdle,
    StRootRead,
    StRootWait,
    StNodeRead,
    StNodeWait,
    StInfo,
    StDecode,
    StLeafRead,
    StLeafWait,
    StLeafPrep,
    StLeafDecode,
    StCollapseRead,
    StCollapseWait,
    StEmpty,
    StAlloc,
    StBuild,
    StCommit,
    StCommitWait,
    StCommitAnswer,
    StFinish,
    StFailFree,
    StFailIdle,
    StMoveRead,
    StMoveWait
  } upd_state_e;

  typedef enum logic [3:0] {
    PlanNone,
    PlanRootDefault,  // /0 route in the root entry
    PlanRootLeaf,     // standalone leaf under an empty root pointer
    PlanRootClear,    // root pointer back to none
    PlanResultHop,    // next hop of an internal prefix
    PlanLeafHop,      // next hop of a leaf
    PlanPrefixAdd,
    PlanPrefixDel,
    PlanLeafAdd,
    PlanChildDel,
    PlanConvert,      // full list becomes a bitmap node
    PlanSplit,        // leaf becomes a chain of list nodes
    PlanCollapse,     // chain of single-entry nodes becomes a leaf
    PlanShrink        // bitmap node becomes a list
  } plan_e;

  // Allocation and build steps run in this order, each only where needed
  typedef enum logic [3:0] {
    StepChain,
    StepBottomLeaf,
    StepBottomResult,
    StepConv,
    StepIns,
    StepRem,
    StepShrink,
    StepMove,
    StepDone
  } step_e;

  // One array rebuilt with an element inserted or removed
  typedef struct packed {
    logic                  need;
    alloc_req_t            req;
    logic [AllocAddrW-1:0] src;
    logic [CountW-1:0]     count;  // source elements
    logic [CountW-1:0]     rank;
    logic [4:0]            elem;   // units, or 1 for results
  } array_edit_t;

  typedef struct packed {
    logic                       rem_slice;       // the shorter array stays in the old block
    logic [AllocAddrW-1:0]      rem_base;        // and starts here
    plan_e                      plan;
    cpl_status_e                status;
    logic                       anchor_root;
    logic                       conv_leaf;       // converted or shrunk node gains or loses a leaf
    logic                       conv_from_prev;  // its leaf array follows the node just placed
    array_edit_t                ins;
    alloc_req_t                 ins_alt;         // asked for when the first request fails below
    logic                       alt_refused;     // the first request may be refused
    logic                       alt_unadmitted;  // the first request may be granted unadmitted
    array_edit_t                conv;
    array_edit_t                rem;
    logic [LogIdxW-1:0]         chain_count;
    logic [FixedFrees-1:0]      fix_valid;
    free_req_t [FixedFrees-1:0] fix;
    logic                       path_free;
    logic [LevelW:0]            path_lo;
    logic [LevelW-1:0]          path_hi;
    logic [ResultIdxW-1:0]      result_base;     // of a shrunk node whose result array stays
  } plan_t;

  typedef struct packed {
    logic                  empty_mode;      // rereading the anchor of an emptied path
    logic                  collapse_child;  // the remaining route is a leaf child, else a prefix
    logic [7:0]            collapse_pos;
    logic [ResultIdxW-1:0] hop_index;       // next hop of a remaining prefix
    logic [LevelW-1:0]     level;
    node_ptr_t             node_ptr;
    node_ptr_t             leaf_ptr;
    logic                  leaf_root;       // leaf hangs from a root pointer
    root_entry_t           root;
  } walk_t;

  // Facts about one node around the prefix position and child index of a command
  typedef struct packed {
    logic                      present;
    logic [CountW-1:0]         prefix_rank;
    logic [CountW-1:0]         prefix_count;
    logic [CountW-1:0]         entries;             // prefixes and children
    code_e                     code;
    logic [3:0][CountW-1:0]    group_count;         // per code, in the array that holds the index
    logic [3:0][CountW-1:0]    group_rank;          // per code, below the index in that array
    logic [3:0][UnitAddrW-1:0] group_base;          // per code, in units
    logic [CountW-1:0]         leaf_quarter_count;
    logic [CountW-1:0]         leaf_quarter_below;  // leaves of the array before the quarter
    logic                      has_leaf;
    logic                      has_internal;
    logic                      full;
    logic                      single;
    logic                      pair;                // a list with exactly two entries
    list_entry_t [1:0]         pair_entry;          // those two, in slot order
    logic [StageW-1:0]         leaf_stage;
    logic [StageW-1:0]         int_stage;
    logic [ResultIdxW-1:0]     result_base;
  } node_facts_t;

  // Bottom node of a split chain
  typedef struct packed {
    logic [LevelW-1:0]      start;
    list_entry_t [1:0]      entry;
    logic                   leaf_need;
    logic [4:0]             leaf_units;
    logic                   result_need;
    logic [1:0]             result_count;
    logic [PairResultW-1:0] result;
  } bottom_t;

  // HELPERS
  function automatic logic [StageW-1:0] stage_limit(input family_e family,
                                                    input logic [LevelW-1:0] level);
    logic [StageW:0] limit;
    limit = (family == FAM_IPV6) ? (StageW + 1)'(level) + 6'd4 : (StageW + 1)'(level) + 6'd16;
    return (limit > (StageW + 1)'(LastStage)) ? LastStage : limit[StageW-1:0];
  endfunction

  function automatic logic [AllocSizeW-1:0] scale(input logic [CountW-1:0] count,
                                                  input logic [4:0] elem);
    unique case (elem)
      5'd16:   return AllocSizeW'({count, 4'b0000});
      5'd4:    return AllocSizeW'({count, 2'b00});
      default: return AllocSizeW'(count);
    endcase
  endfunction

  function automatic logic [4:0] code_units(input code_e code, input logic [4:0] leaf_units);
    unique case (code)
      CODE_LIST:   return 5'(ListUnits);
      CODE_BITMAP: return 5'(BitmapUnits);
      default:     return leaf_units;
    endcase
  endfunction

  function automatic alloc_req_t bank_req(
      input logic [StageW-1:0] stage_lo, input logic [StageW-1:0] stage_hi, input place_e policy,
      input logic [AllocSizeW-1:0] size, input logic reserve_ok);
    return
    '{
        mem: MEM_BANK,
        stage_lo: stage_lo,
        stage_hi: stage_hi,
        stage_pref: stage_lo,
        stage_mask: '0,
        policy: policy,
        size: size,
        resv: '0,
        covered: 1'b0,
        reserve_ok: reserve_ok
    }
    ;
  endfunction

  function automatic alloc_req_t result_req(input logic [AllocSizeW-1:0] size,
                                            input logic reserve_ok);
    return
    '{
        mem: MEM_RESULT,
        stage_lo: '0,
        stage_hi: '0,
        stage_pref: '0,
        stage_mask: '0,
        policy: PLACE_EMPTY,
        size: size,
        resv: '0,
        covered: 1'b0,
        reserve_ok: reserve_ok
    }
    ;
  endfunction

  // PLACEMENT
  function automatic logic [StageW-1:0] leaf_gap(input family_e family);
    return (family == FAM_IPV6) ? StageW'(2) : StageW'(4);
  endfunction

  // Preferred stage, capped one past the high stage so that the preferred range is then empty
  function automatic logic [StageW-1:0] pref_stage(input logic [StageW-1:0] base,
                                                   input logic [StageW-1:0] offset,
                                                   input logic [StageW-1:0] stage_hi);
    logic [StageW:0] pref;
    pref = {1'b0, base} + {1'b0, offset};
    return (pref > {1'b0, stage_hi} + 1'b1) ? stage_hi + 1'b1 : pref[StageW-1:0];
  endfunction

  // Units that an array, or a slice of one, holds in its bank's reservation. A node array holds at
  // most 64 bitmap nodes, so the size fits the reservation width.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ResvW-1:0] array_resv(input family_e family, input code_e code,
                                                  input logic [AllocSizeW-1:0] size);
    return ((family == FAM_IPV6) && ((code == CODE_LIST) || (code == CODE_BITMAP)))
        ? ResvW'(size) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Copy of an array of a group in the group's own bank
  function automatic alloc_req_t copy_req(input family_e family, input code_e code,
                                          input logic [StageW-1:0] stage,
                                          input logic [AllocSizeW-1:0] size,
                                          input logic reserve_ok, input logic insert);
    alloc_req_t req;
    req         = bank_req(stage, stage, PLACE_EMPTY, size, reserve_ok);
    req.resv    = array_resv(family, code, size);
    req.covered = (req.resv != '0) || !insert;
    return req;
  endfunction

  // First list or bitmap array of a node, also the array of a chain node in the node above
  function automatic alloc_req_t first_internal_req(input family_e family,
                                                    input logic [StageW-1:0] node_stage,
                                                    input logic parent_bitmap,
                                                    input logic [StageW-1:0] limit,
                                                    input logic [AllocSizeW-1:0] size,
                                                    input logic reserve_ok);
    alloc_req_t req;
    logic [StageW-1:0] near;
    near = (node_stage + StageW'(2) < limit) ? node_stage + StageW'(2) : limit;
    if (family == FAM_IPV6) begin
      req            = bank_req(node_stage + 1'b1, near, PLACE_EARLY, size, reserve_ok);
      req.stage_pref = pref_stage(node_stage, parent_bitmap ? StageW'(2) : StageW'(1), near);
      req.resv       = ResvW'(size);
    end else begin
      req            = bank_req(node_stage + 1'b1, limit, PLACE_EARLY, size, reserve_ok);
      req.stage_pref = pref_stage(node_stage, StageW'(4), limit);
    end
    return req;
  endfunction

  // The same array over its whole range, when its first choice did not admit it
  function automatic alloc_req_t room_req(input alloc_req_t first, input logic [StageW-1:0] limit);
    alloc_req_t req;
    req            = first;
    req.stage_hi   = limit;
    req.stage_pref = first.stage_lo;
    req.policy     = PLACE_ROOM;
    return req;
  endfunction

  // A node's first leaf array
  function automatic alloc_req_t first_leaf_req(input family_e family,
                                                input logic [StageW-1:0] node_stage,
                                                input logic [AllocSizeW-1:0] size,
                                                input logic reserve_ok);
    alloc_req_t req;
    req            = bank_req(node_stage + 1'b1, LastStage, PLACE_EMPTY, size, reserve_ok);
    req.stage_pref = pref_stage(node_stage, leaf_gap(family), LastStage);
    return req;
  endfunction

  // Plan that changes nothing, keeping the fields that are only read when a flag is set
  function automatic plan_t idle_plan(input plan_t plan);
    plan_t idle;
    idle                = plan;
    idle.plan           = PlanNone;
    idle.status         = ST_NOT_FOUND;
    idle.anchor_root    = 1'b0;
    idle.ins.need       = 1'b0;
    idle.alt_refused    = 1'b0;
    idle.alt_unadmitted = 1'b0;
    idle.conv.need      = 1'b0;
    idle.rem.need       = 1'b0;
    idle.chain_count    = '0;
    idle.fix_valid      = '0;
    idle.path_free      = 1'b0;
    idle.rem_slice      = 1'b0;
    return idle;
  endfunction

  function automatic free_req_t block(input mem_e mem, input logic [StageW-1:0] stage,
                                      input logic [AllocAddrW-1:0] addr,
                                      input logic [AllocSizeW-1:0] size,
                                      input logic [ResvW-1:0] resv = '0);
    return '{mem: mem, stage: stage, addr: addr, size: size, resv: resv, deferred: 1'b1};
  endfunction

  // Write of count units of a bank, count entries of the result memory, or one root entry
  function automatic upd_req_t write_req(input mem_e mem, input logic [StageW-1:0] stage,
                                         input logic [AllocAddrW-1:0] addr, input logic [4:0] count,
                                         input logic [RowW-1:0] data);
    upd_req_t req;
    req = '{
        mem: mem,
        stage: stage,
        write: 1'b1,
        row: '0,
        mask: '0,
        wdata: '0,
        src: UpdSrcEngine
    };
    unique case (mem)
      MEM_BANK: begin
        req.row   = UpdRowW'(addr[UnitAddrW-1:4]);
        req.mask  = UnitsPerRow'(((17'd1 << count) - 17'd1) << addr[3:0]);
        req.wdata = data << (UnitW * 32'(addr[3:0]));
      end
      MEM_RESULT: begin
        req.row   = UpdRowW'(addr[ResultIdxW-1:3]);
        req.mask  = UnitsPerRow'(((17'd1 << count) - 17'd1) << addr[2:0]);
        req.wdata = data << (NextHopW * 32'(addr[2:0]));
      end
      default: begin
        req.row   = UpdRowW'(addr[RootIdxW-1:0]);
        req.mask  = '1;
        req.wdata = data;
      end
    endcase
    return req;
  endfunction

  function automatic upd_req_t read_req(input mem_e mem, input logic [StageW-1:0] stage,
                                        input logic [UpdRowW-1:0] row);
    return
    '{mem: mem, stage: stage, write: 1'b0, row: row, mask: '1, wdata: '0, src: UpdSrcEngine}
    ;
  endfunction

endpackage
