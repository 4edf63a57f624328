// Shared parameters, node formats and unit interfaces of the route lookup block.
package pys_lpm_pkg;

  // GEOMETRY
  localparam int unsigned NumStages = 20;
  localparam int unsigned StageW = 5;
  localparam int unsigned UnitW = 64;
  localparam int unsigned UnitsPerRow = 16;
  localparam int unsigned RowW = UnitW * UnitsPerRow;
  localparam int unsigned BankRows = 2048;
  localparam int unsigned RowAddrW = 11;
  localparam int unsigned UnitAddrW = 15;  // row and column of a 64-bit unit
  localparam int unsigned BankUnits = BankRows * UnitsPerRow;

  localparam int unsigned NextHopW = 20;
  localparam int unsigned VrfW = 12;
  localparam int unsigned TagW = 16;
  localparam int unsigned KeyW = 128;
  localparam int unsigned LenW = 8;
  localparam int unsigned VersionW = 32;

  localparam int unsigned RootEntries = 8192;  // family x VRF
  localparam int unsigned RootIdxW = 13;

  localparam int unsigned ResultEntries = 393216;
  localparam int unsigned ResultIdxW = 19;
  localparam int unsigned ResultLanes = 8;
  localparam int unsigned ResultRows = ResultEntries / ResultLanes;
  localparam int unsigned ResultRowAddrW = 16;
  localparam int unsigned ResultPairs = ResultEntries / 2;
  localparam int unsigned ResultPairW = 18;

  localparam int unsigned MaxLevels = 16;
  localparam int unsigned LevelW = 4;
  localparam int unsigned Ipv4Levels = 4;

  // Cycles from a lookup presented on the input to its result on the output
  localparam int unsigned LookupLatency = 46;

  // Units per node kind
  localparam int unsigned BitmapUnits = 16;
  localparam int unsigned ListUnits = 4;
  localparam int unsigned Leaf4Units = 1;
  localparam int unsigned Leaf6Units = 4;
  localparam int unsigned ListEntries = 16;

  // Largest order a free block may have
  localparam int unsigned BankMaxOrder = 15;
  localparam int unsigned ResultMaxOrder = 15;  // in pairs
  localparam int unsigned OrderW = 4;

  // ENUMS
  typedef enum logic {
    FAM_IPV4 = 1'b0,
    FAM_IPV6 = 1'b1
  } family_e;

  typedef enum logic [1:0] {
    CODE_NONE   = 2'd0,
    CODE_LEAF   = 2'd1,
    CODE_LIST   = 2'd2,
    CODE_BITMAP = 2'd3
  } code_e;

  typedef enum logic [1:0] {
    LKP_MISS    = 2'd0,
    LKP_DEFAULT = 2'd1,
    LKP_HIT     = 2'd2
  } lkp_status_e;

  typedef enum logic [3:0] {
    OP_INSERT = 4'd1,
    OP_DELETE = 4'd2
  } cmd_op_e;

  typedef enum logic [2:0] {
    ST_INSERTED  = 3'd0,
    ST_REPLACED  = 3'd1,
    ST_DELETED   = 3'd2,
    ST_NOT_FOUND = 3'd3,
    ST_NO_MEMORY = 3'd4,
    ST_MALFORMED = 3'd5,
    ST_INTERNAL  = 3'd6
  } cpl_status_e;

  typedef enum logic [1:0] {
    MEM_BANK   = 2'd0,
    MEM_ROOT   = 2'd1,
    MEM_RESULT = 2'd2
  } mem_e;

  typedef enum logic [1:0] {
    PLACE_EARLY = 2'd0,  // earliest admitting bank from stage_pref, then from stage_lo
    PLACE_EMPTY = 2'd1,  // admitting bank with the most free units, same order
    PLACE_ROOM  = 2'd2   // admitting bank with the most spare, for moves
  } place_e;

  typedef enum logic [1:0] {
    EDIT_NONE   = 2'd0,
    EDIT_INSERT = 2'd1,
    EDIT_REMOVE = 2'd2
  } edit_e;

  // NODE FORMATS
  typedef struct packed {
    code_e                code;
    logic [StageW-1:0]    stage;
    logic [UnitAddrW-1:0] addr;
  } node_ptr_t;

  typedef struct packed {
    node_ptr_t           root1;      // key bit 0 set
    node_ptr_t           root0;      // key bit 0 clear
    logic [NextHopW-1:0] def_nh;
    logic                def_valid;
  } root_entry_t;

  localparam int unsigned RootW = $bits(root_entry_t);

  typedef struct packed {
    logic [31:0]         prefix;
    logic [5:0]          len;
    logic [5:0]          spare;
    logic [NextHopW-1:0] nh;
  } leaf4_t;

  typedef struct packed {
    logic [127:0]        prefix;
    logic [7:0]          len;
    logic [99:0]         spare;
    logic [NextHopW-1:0] nh;
  } leaf6_t;

  // A prefix entry holds a bitmap position (1 to 255), zero when empty.
  // A child entry holds the child code and the 8-bit child index.
  typedef struct packed {
    logic       is_child;
    code_e      code;
    logic [7:0] value;
  } list_entry_t;

  typedef struct packed {
    logic [11:0]                   spare;
    list_entry_t [ListEntries-1:0] entry;
    logic [UnitAddrW-1:0]          leaf_base;    // in units
    logic [12:0]                   list_base;    // in lists of 4 units
    logic [10:0]                   bitmap_base;  // in rows
    logic [StageW-1:0]             leaf_stage;
    logic [StageW-1:0]             int_stage;
    logic [ResultIdxW-1:0]         result_base;
  } list_node_t;

  typedef struct packed {
    logic [70:0]               spare;
    logic [255:0]              int_bitmap;   // bit 0 unused
    code_e [255:0]             child_code;
    logic [3:0][UnitAddrW-1:0] leaf_base;
    logic [3:0][12:0]          list_base;
    logic [3:0][10:0]          bitmap_base;
    logic [StageW-1:0]         leaf_stage;
    logic [StageW-1:0]         int_stage;
    logic [ResultIdxW-1:0]     result_base;
  } bitmap_node_t;

  // Head unit of a free block in a node bank
  typedef struct packed {
    logic [27:0]          spare;
    logic [OrderW-1:0]    order;
    logic                 prev_valid;
    logic [UnitAddrW-1:0] prev;
    logic                 next_valid;
    logic [UnitAddrW-1:0] next;
  } bank_free_head_t;

  // Head pair of a free block in the result memory, links are pair indices
  localparam logic [ResultPairW-1:0] ResultNullPair = '1;
  typedef struct packed {
    logic [OrderW-1:0]      order;
    logic [ResultPairW-1:0] prev;
    logic [ResultPairW-1:0] next;
  } result_free_head_t;

  // LOOKUP AND RESULT
  typedef struct packed {
    family_e         family;
    logic [VrfW-1:0] vrf;
    logic [KeyW-1:0] addr;
    logic [TagW-1:0] tag;
  } lkp_req_t;

  typedef struct packed {
    logic [TagW-1:0]     tag;
    logic [NextHopW-1:0] next_hop;
    logic [LenW-1:0]     length;
    lkp_status_e         status;
  } lkp_rsp_t;

  // COMMANDS AND COMPLETIONS
  localparam int unsigned AxisW = 64;

  typedef struct packed {
    cmd_op_e             op;
    family_e             family;
    logic [2:0]          spare;
    logic [LenW-1:0]     len;
    logic [VrfW-1:0]     vrf;
    logic [TagW-1:0]     tag;
    logic [NextHopW-1:0] nh;
  } cmd_header_t;

  typedef struct packed {
    logic                malformed;
    cmd_op_e             op;
    family_e             family;
    logic [VrfW-1:0]     vrf;
    logic [KeyW-1:0]     prefix;     // host bits cleared
    logic [LenW-1:0]     len;
    logic [NextHopW-1:0] nh;
    logic [TagW-1:0]     tag;
  } cmd_t;

  typedef struct packed {
    logic [VersionW-1:0] version;
    logic [12:0]         spare;
    cpl_status_e         status;
    logic [TagW-1:0]     tag;
  } cpl_t;

  // UPDATE ACCESS BUS
  localparam int unsigned UpdSrcW = 2;
  localparam logic [UpdSrcW-1:0] UpdSrcEngine = 2'd0;
  localparam logic [UpdSrcW-1:0] UpdSrcCopy = 2'd1;
  localparam logic [UpdSrcW-1:0] UpdSrcAlloc = 2'd2;
  localparam int unsigned UpdRowW = 16;

  // Row is a bank row, a root index or a result row. Mask enables bank
  // columns or result lanes. Result lane k is wdata[20k +: 20]. Root
  // entries are wdata[RootW-1:0].
  typedef struct packed {
    mem_e                   mem;
    logic [StageW-1:0]      stage;
    logic                   write;
    logic [UpdRowW-1:0]     row;
    logic [UnitsPerRow-1:0] mask;
    logic [RowW-1:0]        wdata;
    logic [UpdSrcW-1:0]     src;
  } upd_req_t;

  typedef struct packed {
    logic [UpdSrcW-1:0] src;
    logic               write;
    logic [RowW-1:0]    rdata;
  } upd_rsp_t;

  // The engine and the copier share one bus row to every memory, and each
  // allocator sequencer has a link path of one unit to its own memory. A link
  // word is a bank unit, or a result lane pair in bits [39:0].
  localparam int unsigned LinkWordW = UnitW;

  typedef enum logic {
    ROW_ENGINE = 1'b0,
    ROW_COPIER = 1'b1
  } row_owner_e;

  typedef struct packed {
    logic                   write;
    logic [UpdRowW-1:0]     row;
    logic [UnitsPerRow-1:0] mask;
    logic [RowW-1:0]        wdata;
  } upd_bus_t;

  typedef struct packed {
    logic                   write;
    logic [UpdRowW-1:0]     row;
    logic [UnitsPerRow-1:0] mask;
    logic [LinkWordW-1:0]   word;
  } upd_link_t;

  // ALLOCATOR
  localparam int unsigned AllocMems = NumStages + 1;  // banks 0 to 19, then the result memory
  localparam int unsigned AllocAddrW = 19;  // unit address or result index
  localparam int unsigned AllocSizeW = 16;  // units or result entries
  localparam int unsigned ResvW = 11;  // reserved units of one block, 0 to 1,024

  typedef struct packed {
    mem_e                  mem;
    logic [StageW-1:0]     stage_lo;
    logic [StageW-1:0]     stage_hi;
    logic [StageW-1:0]     stage_pref;  // preferred low stage of the policy
    logic [NumStages-1:0]  stage_mask;  // banks left out, already tried by a move
    place_e                policy;
    logic [AllocSizeW-1:0] size;
    logic [ResvW-1:0]      resv;        // units the block adds to its bank's reservation
    logic                  covered;     // admitted by every bank that fits
    logic                  reserve_ok;
  } alloc_req_t;

  typedef struct packed {
    logic                  from_reserve;  // granted only because reserve_ok was set
    logic                  admitted;      // the chosen bank admitted the request
    logic                  ok;
    logic [StageW-1:0]     stage;
    logic [AllocAddrW-1:0] addr;
  } alloc_rsp_t;

  // Free-list links of a block head inside an allocator sequencer, in block
  // addresses (units in a bank, pairs in the result memory)
  typedef struct packed {
    logic [OrderW-1:0]      order;
    logic                   prev_valid;
    logic [ResultPairW-1:0] prev;
    logic                   next_valid;
    logic [ResultPairW-1:0] next;
  } alloc_link_t;

  typedef struct packed {
    mem_e                  mem;
    logic [StageW-1:0]     stage;
    logic [AllocAddrW-1:0] addr;
    logic [AllocSizeW-1:0] size;
    logic [ResvW-1:0]      resv;      // units the block took from its bank's reservation
    logic                  deferred;  // hold for one pipeline latency
  } free_req_t;

  // ARRAY COPY
  typedef struct packed {
    mem_e                  mem;
    logic [StageW-1:0]     stage;        // destination bank
    logic [StageW-1:0]     src_stage;    // source bank, the same one unless a group moves
    logic [AllocAddrW-1:0] src_addr;
    logic [AllocAddrW-1:0] dst_addr;
    logic [8:0]            count;        // source elements
    logic [4:0]            elem_size;    // 1, 4 or 16 units, 1 for results
    edit_e                 edit;
    logic [8:0]            edit_index;
    logic [RowW-1:0]       insert_data;
  } copy_req_t;

  // HELPERS
  // Key bits 8L+1 to 8L+8, most significant bit first, zero past bit 127
  function automatic logic [7:0] key_byte(input logic [KeyW-1:0] key,
                                          input logic [LevelW-1:0] level);
    logic [KeyW:0] ext;
    ext = {key, 1'b0};
    return ext[KeyW-1-8*level-:8];
  endfunction

  // Bitmap position of the prefix of relative length rel on a key byte
  function automatic logic [7:0] prefix_pos(input logic [7:0] kbyte, input logic [2:0] rel);
    logic [8:0] full;
    full = {1'b1, kbyte};
    return 8'(full >> (4'd8 - {1'b0, rel}));
  endfunction

endpackage
