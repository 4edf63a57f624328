// Update engine that walks, plans, builds and commits one route command at a time.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_engine
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // COMMANDS
  input  logic cmd_valid_i,
  output logic cmd_ready_o,
  input  cmd_t cmd_i,

  // COMPLETIONS
  output logic cpl_valid_o,
  input  logic cpl_ready_i,
  output cpl_t cpl_o,

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  input  upd_rsp_t bus_rsp_i,

  // ALLOCATOR
  output logic       alloc_valid_o,
  input  logic       alloc_ready_i,
  output alloc_req_t alloc_req_o,
  input  logic       alloc_rsp_valid_i,
  input  alloc_rsp_t alloc_rsp_i,
  output logic       free_valid_o,
  input  logic       free_ready_i,
  output free_req_t  free_req_o,
  input  logic       alloc_idle_i,

  // ARRAY COPIER
  output logic      copy_valid_o,
  input  logic      copy_ready_i,
  output copy_req_t copy_req_o,
  input  logic      copy_done_i,

  // STATUS
  output logic [VersionW-1:0] version_o,
  output logic                busy_o,
  output logic                commit_o,
  output logic                cpl_event_o,
  output logic                stall_o
);

  localparam int unsigned PendW = 6;
  localparam int unsigned SpacingW = 6;

  // REGISTERS
  upd_state_e                      state_q;
  logic                            started_q;
  logic                            retried_q;
  logic                            no_shrink_q;
  logic                            shrink_retried_q;
  logic                            shrink_wait_q;
  cmd_t                            cmd_q;
  walk_t                           walk_q;
  node_ptr_t                       parent_ptr_q;
  plan_t                           plan_q;
  node_facts_t                     facts_q;
  node_facts_t                     parent_facts_q;
  bottom_t                         bottom_q;
  logic        [       LevelW-1:0] split_level_q;
  logic                            leaf_same_q;
  node_ptr_t   [    MaxLevels-1:0] path_ptr_q;
  logic        [    MaxLevels-1:0] path_single_q;
  logic        [         RowW-1:0] node_q;
  logic        [         RowW-1:0] parent_q;
  logic        [         RowW-1:0] conv_q;
  logic        [        LeafW-1:0] leaf_q;
  logic        [        LeafW-1:0] collapse_leaf_q;
  logic        [    PairLeafW-1:0] bottom_leaf_q;
  logic        [              7:0] cur_pos_q;
  logic        [              7:0] cur_byte_q;
  logic        [              7:0] parent_byte_q;

  // Allocation results
  alloc_rsp_t                      ins_ptr_q;
  alloc_rsp_t                      conv_ptr_q;
  alloc_rsp_t                      rem_ptr_q;
  alloc_rsp_t                      bottom_leaf_ptr_q;
  alloc_rsp_t                      bottom_result_ptr_q;
  free_req_t   [AllocLogDepth-1:0] log_q;
  logic        [      LogIdxW-1:0] log_count_q;
  logic        [       StageW-1:0] last_stage_q;

  // Sequencing
  step_e                           step_q;
  logic        [      LogIdxW-1:0] chain_index_q;
  logic                            alloc_wait_q;
  logic        [    FreeSlotW-1:0] free_slot_q;
  logic        [         LevelW:0] free_level_q;
  logic        [      LogIdxW-1:0] free_index_q;
  logic                            cpl_done_q;
  logic        [        PendW-1:0] write_pending_q;
  logic        [        PendW-1:0] copy_pending_q;
  logic        [     SpacingW-1:0] spacing_q;
  logic        [     VersionW-1:0] version_q;

  // Output registers
  logic                            bus_valid_q;
  upd_req_t                        bus_req_q;
  logic                            copy_valid_q;
  copy_req_t                       copy_req_q;
  logic                            alloc_valid_q;
  alloc_req_t                      alloc_req_q;
  logic                            free_valid_q;
  free_req_t                       free_req_q;
  logic                            cpl_valid_q;
  cpl_t                            cpl_q;

  // COMMAND VIEW
  logic        [              4:0] leaf_units;
  logic        [              7:0] cur_byte;
  logic        [              7:0] parent_byte;
  logic        [              2:0] cur_rel;
  logic        [              7:0] cur_pos;
  logic                            is_insert;
  logic        [     RootIdxW-1:0] root_index;

  assign is_insert   = (cmd_q.op == OP_INSERT);
  assign leaf_units  = (cmd_q.family == FAM_IPV6) ? 5'(Leaf6Units) : 5'(Leaf4Units);
  assign cur_byte    = key_byte(cmd_q.prefix, walk_q.level);
  assign parent_byte = key_byte(cmd_q.prefix, walk_q.level - 1'b1);
  assign cur_rel     = 3'(cmd_q.len - {1'b0, walk_q.level, 3'b000} - 8'd1);
  assign cur_pos     = prefix_pos(cur_byte, cur_rel);
  assign root_index  = {cmd_q.family, cmd_q.vrf};

  // BUS RESPONSES
  logic            rsp_read;
  logic            rsp_write;
  logic [RowW-1:0] rsp_data;

  assign rsp_read  = bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcEngine) && !bus_rsp_i.write;
  assign rsp_write = bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcEngine) && bus_rsp_i.write;

  always_comb begin
    logic [3:0] column;
    column   = (state_q == StLeafWait) ? walk_q.leaf_ptr.addr[3:0] : walk_q.node_ptr.addr[3:0];
    rsp_data = bus_rsp_i.rdata >> (UnitW * 32'(column));
  end

  // NODE FACTS
  node_facts_t node_facts;
  node_facts_t parent_facts;

  pys_lpm_upd_node_info u_node_info (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .node_i  (node_q),
    .bitmap_i(walk_q.node_ptr.code == CODE_BITMAP),
    .pos_i   (cur_pos_q),
    .index_i (cur_byte_q),
    .facts_o (node_facts)
  );

  pys_lpm_upd_node_info u_parent_info (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .node_i  (parent_q),
    .bitmap_i(parent_ptr_q.code == CODE_BITMAP),
    .pos_i   (8'd1),
    .index_i (parent_byte_q),
    .facts_o (parent_facts)
  );

  // LIST TO BITMAP
  bitmap_node_t conv_node;

  pys_lpm_upd_list_conv u_list_conv (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .list_i  (list_node_t'(node_q[$bits(list_node_t)-1:0])),
    .family_i(cmd_q.family),
    .bitmap_o(conv_node)
  );

  // STORED LEAF
  logic                    leaf_same;
  logic    [     RowW-1:0] leaf_new_hop;
  logic    [     RowW-1:0] new_leaf;
  logic    [   LevelW-1:0] split_level;
  bottom_t                 split_bottom;
  logic    [PairLeafW-1:0] split_leaf;

  pys_lpm_upd_split u_split (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .check_i      ((state_q == StLeafDecode) && is_insert),
    .leaf_i       (leaf_q),
    .cmd_i        (cmd_q),
    .leaf_root_i  (walk_q.leaf_root),
    .level_i      (walk_q.level),
    .split_level_i(split_level_q),
    .same_o       (leaf_same),
    .new_hop_o    (leaf_new_hop),
    .new_leaf_o   (new_leaf),
    .split_level_o(split_level),
    .bottom_o     (split_bottom),
    .bottom_leaf_o(split_leaf)
  );

  // REMAINING ROUTE OF A COLLAPSE
  logic [LeafW-1:0] collapse_leaf;

  pys_lpm_upd_collapse u_collapse (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .check_i ((state_q == StCollapseWait) && rsp_read),
    .family_i(cmd_q.family),
    .key_i   (cmd_q.prefix),
    .level_i (walk_q.level),
    .child_i (walk_q.collapse_child),
    .pos_i   (walk_q.collapse_pos),
    .column_i(walk_q.leaf_ptr.addr[3:0]),
    .lane_i  (walk_q.hop_index[2:0]),
    .rdata_i (bus_rsp_i.rdata),
    .leaf_o  (collapse_leaf)
  );

  // PLAN
  logic       dec_capture;
  logic       dec_descend;
  upd_state_e dec_state;
  plan_t      plan_d;
  walk_t      walk_d;

  pys_lpm_upd_plan u_plan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_i      (state_q),
    .cmd_i        (cmd_q),
    .root_valid_i (rsp_read && (state_q == StRootWait)),
    .root_i       (root_entry_t'(bus_rsp_i.rdata[RootW-1:0])),
    .facts_i      (facts_q),
    .parent_i     (parent_facts_q),
    .same_i       (leaf_same_q),
    .split_start_i(split_bottom.start),
    .split_level_i(split_level_q),
    .path_ptr_i   (path_ptr_q),
    .path_single_i(path_single_q),
    .no_shrink_i  (no_shrink_q),
    .plan_i       (plan_q),
    .walk_i       (walk_q),
    .capture_o    (dec_capture),
    .descend_o    (dec_descend),
    .state_o      (dec_state),
    .plan_o       (plan_d),
    .walk_o       (walk_d)
  );

  // ALLOCATION SEQUENCE
  step_e      alloc_step_first;
  step_e      alloc_step_next;
  alloc_req_t alloc_next;

  assign alloc_step_first = plan_d.ins.need ? StepChain : (plan_d.rem.need ? StepRem : StepDone);

  always_comb begin
    alloc_step_next = StepDone;
    if ((step_q == StepChain) && ((chain_index_q + 1'b1) < plan_q.chain_count)) begin
      alloc_step_next = StepChain;
    end else if ((step_q <= StepChain) && bottom_q.leaf_need) begin
      alloc_step_next = StepBottomLeaf;
    end else if ((step_q <= StepBottomLeaf) && bottom_q.result_need) begin
      alloc_step_next = StepBottomResult;
    end else if ((step_q <= StepBottomResult) && plan_q.conv.need) begin
      alloc_step_next = StepConv;
    end else if ((step_q <= StepConv) && plan_q.rem.need) begin
      alloc_step_next = StepRem;
    end
  end

  always_comb begin
    alloc_next = plan_q.ins.req;
    unique case (step_q)
      StepChain: begin
        if (chain_index_q != '0) begin
          alloc_next = bank_req(
            last_stage_q + 1'b1,
            stage_limit(
              cmd_q.family, bottom_q.start + LevelW'(chain_index_q)
            ),
            PLACE_EARLY,
            AllocSizeW'(ListUnits),
            !is_insert
          );
        end
      end
      StepBottomLeaf: begin
        alloc_next = bank_req(last_stage_q + 1'b1, LastStage, PLACE_EMPTY,
                              AllocSizeW'(bottom_q.leaf_units), !is_insert);
      end
      StepBottomResult: begin
        alloc_next = result_req(AllocSizeW'(bottom_q.result_count), !is_insert);
      end
      StepConv: begin
        alloc_next = plan_q.conv.req;
        if (plan_q.conv_from_prev) begin
          alloc_next.stage_lo = last_stage_q + 1'b1;
        end
      end
      StepRem: begin
        alloc_next = plan_q.rem.req;
      end
      default: begin
      end
    endcase
  end

  // BUILD SEQUENCE
  step_e     build_step_first;
  step_e     build_step_next;
  logic      build_copy;
  upd_req_t  build_write;
  copy_req_t build_copy_req;
  upd_req_t  commit_write;

  always_comb begin
    if (plan_q.chain_count > LogIdxW'(1)) begin
      build_step_first = StepChain;
    end else if (bottom_q.leaf_need) begin
      build_step_first = StepBottomLeaf;
    end else if (bottom_q.result_need) begin
      build_step_first = StepBottomResult;
    end else if (plan_q.conv.need) begin
      build_step_first = StepConv;
    end else if (plan_q.ins.need) begin
      build_step_first = StepIns;
    end else if (plan_q.rem.need) begin
      build_step_first = StepRem;
    end else begin
      build_step_first = StepDone;
    end
  end

  always_comb begin
    build_step_next = StepDone;
    if ((step_q == StepChain) && ((chain_index_q + 1'b1) < plan_q.chain_count)) begin
      build_step_next = StepChain;
    end else if ((step_q <= StepChain) && bottom_q.leaf_need) begin
      build_step_next = StepBottomLeaf;
    end else if ((step_q <= StepBottomLeaf) && bottom_q.result_need) begin
      build_step_next = StepBottomResult;
    end else if ((step_q <= StepBottomResult) && plan_q.conv.need) begin
      build_step_next = StepConv;
    end else if ((step_q <= StepConv) && plan_q.ins.need) begin
      build_step_next = StepIns;
    end else if ((step_q <= StepIns) && plan_q.rem.need) begin
      build_step_next = StepRem;
    end
  end

  pys_lpm_upd_build u_build (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .state_i            (state_q),
    .step_i             (step_q),
    .chain_index_i      (chain_index_q),
    .cmd_i              (cmd_q),
    .plan_i             (plan_q),
    .walk_i             (walk_q),
    .parent_ptr_i       (parent_ptr_q),
    .facts_i            (facts_q),
    .node_i             (node_q),
    .parent_i           (parent_q),
    .conv_i             (conv_q),
    .ins_ptr_i          (ins_ptr_q),
    .conv_ptr_i         (conv_ptr_q),
    .rem_ptr_i          (rem_ptr_q),
    .bottom_leaf_ptr_i  (bottom_leaf_ptr_q),
    .bottom_result_ptr_i(bottom_result_ptr_q),
    .log_i              (log_q),
    .bottom_i           (bottom_q),
    .bottom_leaf_i      (bottom_leaf_q),
    .new_leaf_i         (new_leaf),
    .new_hop_i          (leaf_new_hop),
    .collapse_leaf_i    (collapse_leaf_q),
    .copy_o             (build_copy),
    .write_o            (build_write),
    .copy_req_o         (build_copy_req),
    .commit_o           (commit_write)
  );

  // FREES
  logic      finish_free_valid;
  free_req_t finish_free;
  logic      path_left;

  assign path_left = plan_q.path_free && (free_level_q <= {1'b0, plan_q.path_hi});

  always_comb begin
    node_ptr_t ptr;
    ptr               = path_ptr_q[free_level_q[LevelW-1:0]];
    finish_free_valid = 1'b0;
    finish_free       = plan_q.fix[0];
    if (free_slot_q < FreeSlotW'(FixedFrees)) begin
      finish_free_valid = plan_q.fix_valid[free_slot_q[1:0]];
      finish_free       = plan_q.fix[free_slot_q[1:0]];
    end else begin
      finish_free_valid = path_left;
      finish_free = block(MEM_BANK, ptr.stage, AllocAddrW'(ptr.addr),
                          AllocSizeW'(code_units(ptr.code, leaf_units)));
    end
  end

  // HANDSHAKES
  logic      bus_free;
  logic      bus_take;
  logic      copy_free;
  logic      copy_take;
  logic      alloc_take;
  logic      free_free;
  logic      free_take;
  logic      cpl_take;
  logic      fence_clear;
  logic      spacing_ok;
  logic      bus_load;
  upd_req_t  bus_next;
  logic      copy_load;
  logic      free_load;
  free_req_t free_next;
  logic      commit_take;
  logic      commit_done;

  assign bus_take = bus_valid_q && bus_req_ready_i;
  assign bus_free = !bus_valid_q || bus_req_ready_i;
  assign copy_take = copy_valid_q && copy_ready_i;
  assign copy_free = !copy_valid_q || copy_ready_i;
  assign alloc_take = alloc_valid_q && alloc_ready_i;
  assign free_take = free_valid_q && free_ready_i;
  assign free_free = !free_valid_q || free_ready_i;
  assign cpl_take = cpl_valid_q && cpl_ready_i;
  assign fence_clear = !bus_valid_q && !copy_valid_q && (write_pending_q == '0)
                    && (copy_pending_q == '0);
  assign spacing_ok = spacing_q >= SpacingW'(LookupLatency);
  assign commit_take = (state_q == StCommitWait) && bus_take;

  // The table changes when the anchor write is performed, which only its answer tells us. Spacing,
  // the version and the stamps of deferred frees all count from that answer.
  assign commit_done = (state_q == StCommitAnswer) && rsp_write;

  always_comb begin
    bus_load = 1'b0;
    bus_next = commit_write;
    unique case (state_q)
      StRootRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_ROOT, '0, UpdRowW'(root_index));
      end
      StNodeRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_BANK, walk_q.node_ptr.stage,
                            UpdRowW'(walk_q.node_ptr.addr[UnitAddrW-1:4]));
      end
      StLeafRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_BANK, walk_q.leaf_ptr.stage,
                            UpdRowW'(walk_q.leaf_ptr.addr[UnitAddrW-1:4]));
      end
      StCollapseRead: begin
        bus_load = bus_free;
        bus_next = walk_q.collapse_child ? read_req(MEM_BANK, walk_q.leaf_ptr.stage,
                                                    UpdRowW'(walk_q.leaf_ptr.addr[UnitAddrW-1:4])) :
            read_req(MEM_RESULT, '0, UpdRowW'(walk_q.hop_index[ResultIdxW-1:3]));
      end
      StBuild: begin
        bus_load = (step_q != StepDone) && !build_copy && bus_free;
        bus_next = build_write;
      end
      StCommit: begin
        bus_load = fence_clear && spacing_ok;
      end
      default: begin
      end
    endcase
  end

  assign copy_load = (state_q == StBuild) && (step_q != StepDone) && build_copy && copy_free;

  always_comb begin
    free_load = 1'b0;
    free_next = finish_free;
    if (state_q == StFinish) begin
      free_load = finish_free_valid && free_free;
    end else if (state_q == StFailFree) begin
      free_load          = (free_index_q < log_count_q) && free_free;
      free_next          = log_q[free_index_q];
      free_next.deferred = 1'b0;
    end
  end

  // COMMAND START
  // A new command and a retry both start from a plan that changes nothing
  plan_t empty_plan;

  always_comb begin
    empty_plan             = plan_q;
    empty_plan.plan        = PlanNone;
    empty_plan.status      = ST_NOT_FOUND;
    empty_plan.anchor_root = 1'b0;
    empty_plan.ins.need    = 1'b0;
    empty_plan.conv.need   = 1'b0;
    empty_plan.rem.need    = 1'b0;
    empty_plan.chain_count = '0;
    empty_plan.fix_valid   = '0;
    empty_plan.path_free   = 1'b0;
    empty_plan.rem_slice   = 1'b0;
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= StIdle;
      started_q           <= 1'b0;
      retried_q           <= 1'b0;
      no_shrink_q         <= 1'b0;
      shrink_retried_q    <= 1'b0;
      shrink_wait_q       <= 1'b0;
      cmd_q               <= '0;
      walk_q              <= '0;
      parent_ptr_q        <= '0;
      plan_q              <= '0;
      facts_q             <= '0;
      parent_facts_q      <= '0;
      bottom_q            <= '0;
      split_level_q       <= '0;
      leaf_same_q         <= 1'b0;
      path_ptr_q          <= '0;
      path_single_q       <= '0;
      cur_pos_q           <= 8'd1;
      cur_byte_q          <= '0;
      parent_byte_q       <= '0;
      ins_ptr_q           <= '0;
      conv_ptr_q          <= '0;
      rem_ptr_q           <= '0;
      bottom_leaf_ptr_q   <= '0;
      bottom_result_ptr_q <= '0;
      log_q               <= '0;
      log_count_q         <= '0;
      last_stage_q        <= '0;
      step_q              <= StepDone;
      chain_index_q       <= '0;
      alloc_wait_q        <= 1'b0;
      free_slot_q         <= '0;
      free_level_q        <= '0;
      free_index_q        <= '0;
      cpl_done_q          <= 1'b0;
      write_pending_q     <= '0;
      copy_pending_q      <= '0;
      spacing_q           <= SpacingW'(LookupLatency);
      version_q           <= '0;
      bus_valid_q         <= 1'b0;
      copy_valid_q        <= 1'b0;
      alloc_valid_q       <= 1'b0;
      alloc_req_q         <= '0;
      free_valid_q        <= 1'b0;
      free_req_q          <= '0;
      cpl_valid_q         <= 1'b0;
      cpl_q               <= '0;
    end else begin
      started_q <= 1'b1;

      // Output handshakes
      if (bus_load) begin
        bus_valid_q <= 1'b1;
      end else if (bus_take) begin
        bus_valid_q <= 1'b0;
      end
      if (copy_load) begin
        copy_valid_q <= 1'b1;
      end else if (copy_take) begin
        copy_valid_q <= 1'b0;
      end
      if (alloc_take) begin
        alloc_valid_q <= 1'b0;
      end
      if (free_load) begin
        free_valid_q <= 1'b1;
        free_req_q   <= free_next;
      end else if (free_take) begin
        free_valid_q <= 1'b0;
      end
      if (cpl_take) begin
        cpl_valid_q <= 1'b0;
      end

      // Outstanding writes and copies
      write_pending_q <= write_pending_q + PendW'(bus_take && bus_req_q.write) - PendW'(rsp_write);
      copy_pending_q  <= copy_pending_q + PendW'(copy_take) - PendW'(copy_done_i);

      // Commit spacing and version
      if (commit_done) begin
        spacing_q <= SpacingW'(1);
        version_q <= version_q + 1'b1;
      end else if (!spacing_ok) begin
        spacing_q <= spacing_q + 1'b1;
      end

      // Plan
      if (dec_capture) begin
        state_q <= dec_state;
        plan_q  <= plan_d;
        walk_q  <= walk_d;
        if (dec_descend) begin
          parent_ptr_q <= walk_q.node_ptr;
        end
        if (state_q == StLeafDecode) begin
          bottom_q             <= split_bottom;
          bottom_q.leaf_need   <= split_bottom.leaf_need && (plan_d.plan == PlanSplit);
          bottom_q.result_need <= split_bottom.result_need && (plan_d.plan == PlanSplit);
        end
        if (dec_state == StAlloc) begin
          step_q              <= alloc_step_first;
          chain_index_q       <= '0;
          log_count_q         <= '0;
          bottom_leaf_ptr_q   <= '0;
          bottom_result_ptr_q <= '0;
        end
        if (dec_state == StFinish) begin
          free_slot_q      <= FreeSlotW'(FixedFrees);
          plan_q.path_free <= 1'b0;
          cpl_done_q       <= 1'b0;
        end
      end

      unique case (state_q)
        StIdle: begin
          if (cmd_valid_i && started_q) begin
            cmd_q            <= cmd_i;
            retried_q        <= 1'b0;
            no_shrink_q      <= 1'b0;
            shrink_retried_q <= 1'b0;
            plan_q           <= empty_plan;
            walk_q           <= '0;
            bottom_q         <= '0;
            log_count_q      <= '0;
            if (cmd_i.malformed) begin
              plan_q.status <= ST_MALFORMED;
              free_slot_q   <= FreeSlotW'(FixedFrees);
              cpl_done_q    <= 1'b0;
              state_q       <= StFinish;
            end else begin
              state_q <= StRootRead;
            end
          end
        end

        StRootRead: begin
          if (bus_load) begin
            state_q <= StRootWait;
          end
        end

        StNodeRead: begin
          if (bus_load) begin
            state_q <= StNodeWait;
          end
        end

        StNodeWait: begin
          // The walk level is settled here, so the node decode starts from registers
          cur_pos_q     <= cur_pos;
          cur_byte_q    <= cur_byte;
          parent_byte_q <= parent_byte;
          if (rsp_read) begin
            state_q <= StInfo;
          end
        end

        StInfo: begin
          facts_q                     <= node_facts;
          parent_facts_q              <= parent_facts;
          path_ptr_q[walk_q.level]    <= walk_q.node_ptr;
          path_single_q[walk_q.level] <= node_facts.single;
          state_q                     <= StDecode;
        end

        StLeafRead: begin
          if (bus_load) begin
            state_q <= StLeafWait;
          end
        end

        StLeafWait: begin
          if (rsp_read) begin
            state_q <= StLeafPrep;
          end
        end

        StCollapseRead: begin
          if (bus_load) begin
            state_q <= StCollapseWait;
          end
        end

        StCollapseWait: begin
          if (rsp_read) begin
            state_q <= StEmpty;
          end
        end

        StLeafPrep: begin
          split_level_q <= split_level;
          leaf_same_q   <= leaf_same;
          state_q       <= StLeafDecode;
        end

        StAlloc: begin
          if (step_q == StepDone) begin
            state_q       <= StBuild;
            step_q        <= build_step_first;
            chain_index_q <= LogIdxW'(1);
          end else if (!alloc_valid_q && !alloc_wait_q) begin
            alloc_valid_q <= 1'b1;
            alloc_req_q   <= alloc_next;
          end
          if (alloc_take) begin
            alloc_wait_q <= 1'b1;
          end
          if (alloc_rsp_valid_i) begin
            alloc_wait_q <= 1'b0;
            if (!alloc_rsp_i.ok) begin
              free_index_q <= '0;
              state_q      <= StFailFree;
            end else begin
              log_q[log_count_q] <= '{
                  mem: alloc_req_q.mem,
                  stage: alloc_rsp_i.stage,
                  addr: alloc_rsp_i.addr,
                  size: alloc_req_q.size,
                  deferred: 1'b0
              };
              log_count_q <= log_count_q + 1'b1;
              last_stage_q <= alloc_rsp_i.stage;
              unique case (step_q)
                StepChain: begin
                  if (chain_index_q == '0) begin
                    ins_ptr_q <= alloc_rsp_i;
                  end
                end
                StepBottomLeaf:   bottom_leaf_ptr_q <= alloc_rsp_i;
                StepBottomResult: bottom_result_ptr_q <= alloc_rsp_i;
                StepConv:         conv_ptr_q <= alloc_rsp_i;
                StepRem:          rem_ptr_q <= alloc_rsp_i;
                default: begin
                end
              endcase
              chain_index_q <= chain_index_q + 1'b1;
              step_q        <= alloc_step_next;
            end
          end
        end

        StBuild: begin
          if (step_q == StepDone) begin
            state_q <= StCommit;
          end else if (bus_load || copy_load) begin
            chain_index_q <= chain_index_q + 1'b1;
            step_q        <= build_step_next;
          end
        end

        StCommit: begin
          if (bus_load) begin
            state_q <= StCommitWait;
          end
        end

        StCommitWait: begin
          if (commit_take) begin
            state_q <= StCommitAnswer;
          end
        end

        StCommitAnswer: begin
          if (rsp_write) begin
            free_slot_q  <= '0;
            free_level_q <= plan_q.path_lo;
            cpl_done_q   <= 1'b0;
            state_q      <= StFinish;
          end
        end

        StFinish: begin
          if (!cpl_valid_q && !cpl_done_q) begin
            cpl_valid_q <= 1'b1;
            cpl_q       <= '{version: version_q, spare: '0, status: plan_q.status, tag: cmd_q.tag};
          end
          if (cpl_take) begin
            cpl_done_q <= 1'b1;
          end
          if (free_slot_q < FreeSlotW'(FixedFrees)) begin
            if (!finish_free_valid || free_load) begin
              free_slot_q <= free_slot_q + 1'b1;
            end
          end else if (free_load) begin
            free_level_q <= free_level_q + 1'b1;
          end
          if ((cpl_done_q || cpl_take) && (free_slot_q == FreeSlotW'(FixedFrees)) && !path_left
              && free_free) begin
            state_q <= StIdle;
          end
        end

        StFailFree: begin
          if (free_load) begin
            free_index_q <= free_index_q + 1'b1;
          end else if ((free_index_q >= log_count_q) && free_free) begin
            log_count_q <= '0;
            if ((plan_q.plan == PlanCollapse) && !shrink_retried_q) begin
              shrink_wait_q <= 1'b1;
              state_q       <= StFailIdle;
            end else if (plan_q.plan == PlanCollapse) begin
              // A collapse never causes no-memory, so walk again for the plain delete
              no_shrink_q <= 1'b1;
              plan_q      <= empty_plan;
              walk_q      <= '0;
              bottom_q    <= '0;
              state_q     <= StRootRead;
            end else if (retried_q) begin
              plan_q        <= empty_plan;
              plan_q.status <= ST_NO_MEMORY;
              free_slot_q   <= FreeSlotW'(FixedFrees);
              cpl_done_q    <= 1'b0;
              state_q       <= StFinish;
            end else begin
              state_q <= StFailIdle;
            end
          end
        end

        StFailIdle: begin
          // Walk once more after the reclamation queue has drained
          if (alloc_idle_i) begin
            retried_q        <= retried_q || !shrink_wait_q;
            shrink_retried_q <= shrink_retried_q || shrink_wait_q;
            shrink_wait_q    <= 1'b0;
            plan_q           <= empty_plan;
            walk_q           <= '0;
            bottom_q         <= '0;
            state_q          <= StRootRead;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // WIDE DATA
  always_ff @(posedge clk_i) begin
    if (bus_load) begin
      bus_req_q <= bus_next;
    end
    if (copy_load) begin
      copy_req_q <= build_copy_req;
    end
    if ((state_q == StNodeWait) && rsp_read) begin
      node_q <= (walk_q.node_ptr.code == CODE_BITMAP) ? rsp_data :
          RowW'(rsp_data[$bits(list_node_t)-1:0]);
    end
    if ((state_q == StLeafWait) && rsp_read) begin
      leaf_q <= (cmd_q.family == FAM_IPV6) ? rsp_data[LeafW-1:0] : LeafW'(rsp_data[UnitW-1:0]);
    end
    if (dec_capture && dec_descend) begin
      parent_q <= node_q;
    end
    if ((state_q == StDecode) && (plan_d.plan == PlanConvert)) begin
      conv_q <= RowW'(conv_node);
    end
    if (state_q == StLeafDecode) begin
      bottom_leaf_q <= split_leaf;
    end
    if ((state_q == StCollapseWait) && rsp_read) begin
      collapse_leaf_q <= collapse_leaf;
    end
  end

  // OUTPUTS
  assign cmd_ready_o     = (state_q == StIdle) && started_q;
  assign cpl_valid_o     = cpl_valid_q;
  assign cpl_o           = cpl_q;
  assign bus_req_valid_o = bus_valid_q;
  assign bus_req_o       = bus_req_q;
  assign alloc_valid_o   = alloc_valid_q;
  assign alloc_req_o     = alloc_req_q;
  assign free_valid_o    = free_valid_q;
  assign free_req_o      = free_req_q;
  assign copy_valid_o    = copy_valid_q;
  assign copy_req_o      = copy_req_q;
  assign version_o       = version_q;
  assign busy_o          = (state_q != StIdle) || cpl_valid_q || free_valid_q;
  assign commit_o        = commit_done;
  assign cpl_event_o     = cpl_take;
  assign stall_o         = bus_valid_q && !bus_req_ready_i;

  // Parts of the command used only by the units below
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.malformed, cmd_q.nh};

  // ASSERTIONS
  `PYS_ASSERT(bus_hold_a, (bus_req_valid_o && !bus_req_ready_i) |=> (bus_req_valid_o && $stable
                          (bus_req_o)), clk_i, rst_ni)
  `PYS_ASSERT(copy_hold_a, (copy_valid_o && !copy_ready_i) |=> (copy_valid_o && $stable(copy_req_o)
                           ), clk_i, rst_ni)
  `PYS_ASSERT(alloc_hold_a, (alloc_valid_o && !alloc_ready_i) |=> (alloc_valid_o && $stable
                            (alloc_req_o)), clk_i, rst_ni)
  `PYS_ASSERT(free_hold_a, (free_valid_o && !free_ready_i) |=> (free_valid_o && $stable(free_req_o)
                           ), clk_i, rst_ni)
  `PYS_ASSERT(cpl_hold_a, (cpl_valid_o && !cpl_ready_i) |=> (cpl_valid_o && $stable(cpl_o)), clk_i,
              rst_ni)
  `PYS_ASSERT(bus_source_a, bus_req_valid_o |-> (bus_req_o.src == UpdSrcEngine), clk_i, rst_ni)
  `PYS_ASSERT(commit_fenced_a, commit_take |-> ((write_pending_q == '0) && (copy_pending_q == '0)),
              clk_i, rst_ni)
  `PYS_ASSERT(commit_spacing_a, commit_take |-> spacing_ok, clk_i, rst_ni)
  `PYS_ASSERT(commit_alone_a,
              commit_o |-> ((write_pending_q == PendW'(1)) && (copy_pending_q == '0)), clk_i,
              rst_ni)
  `PYS_ASSERT(alloc_answer_expected_a, alloc_rsp_valid_i |-> (alloc_wait_q || alloc_take), clk_i,
              rst_ni)
  `PYS_ASSERT(alloc_range_a, alloc_valid_o |-> (alloc_req_o.stage_lo <= alloc_req_o.stage_hi),
              clk_i, rst_ni)
  `PYS_ASSERT(alloc_log_bound_a, log_count_q <= LogIdxW'(AllocLogDepth), clk_i, rst_ni)
  `PYS_ASSERT(write_answer_expected_a, rsp_write |-> (write_pending_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(copy_done_expected_a, copy_done_i |-> ((copy_pending_q != '0) || copy_take), clk_i,
              rst_ni)
  `PYS_ASSERT(
      read_answer_expected_a,
      rsp_read |-> ((state_q == StRootWait) || (state_q == StNodeWait) || (state_q == StLeafWait) || (state_q == StCollapseWait)),
      clk_i, rst_ni)
  `PYS_ASSERT(
      deferred_free_after_commit_a,
      (free_valid_o && free_req_o.deferred) |-> ((state_q == StFinish) || (state_q == StIdle)),
      clk_i, rst_ni)
  `PYS_ASSERT(no_command_in_flight_at_idle_a, (state_q == StIdle) |-> (write_pending_q == '0),
              clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `PYS_COVER(retry_c, (state_q == StFailIdle) && alloc_idle_i, clk_i, rst_ni)
  `PYS_COVER(convert_c, commit_o && (plan_q.plan == PlanConvert), clk_i, rst_ni)
  `PYS_COVER(split_c, commit_o && (plan_q.plan == PlanSplit), clk_i, rst_ni)
  `PYS_COVER(empty_path_c, commit_o && plan_q.path_free, clk_i, rst_ni)
  `PYS_COVER(collapse_c, commit_o && (plan_q.plan == PlanCollapse), clk_i, rst_ni)
  `PYS_COVER(collapse_refused_c, (state_q == StFailFree) && (plan_q.plan == PlanCollapse), clk_i,
             rst_ni)

endmodule
