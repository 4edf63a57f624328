// Bus and copy requests of the update engine, with the write fence, commit spacing and version.
`include "pys_lpm_assert.svh"

module pys_lpm_upd_access
  import pys_lpm_pkg::*;
  import pys_lpm_upd_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // ENGINE VIEW
  input upd_state_e                state_i,
  input step_e                     step_i,
  // Only the pointers of the walk record are read
  /* verilator lint_off UNUSEDSIGNAL */
  input walk_t                     walk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [RootIdxW-1:0] root_index_i,
  input logic                      build_copy_i,       // the build step is a copy
  input upd_req_t                  build_write_i,
  input copy_req_t                 build_copy_req_i,
  input upd_req_t                  commit_write_i,
  input logic                      move_read_valid_i,  // a node of a moving group is to be read
  input upd_req_t                  move_read_i,

  // UPDATE ACCESS BUS
  output logic     bus_req_valid_o,
  input  logic     bus_req_ready_i,
  output upd_req_t bus_req_o,
  input  logic     bus_rsp_valid_i,
  // Read data goes to the engine, only source and kind are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  upd_rsp_t bus_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // ARRAY COPIER
  output logic      copy_valid_o,
  input  logic      copy_ready_i,
  output copy_req_t copy_req_o,
  input  logic      copy_done_i,

  // SEQUENCING
  output logic                bus_load_o,     // a request is loaded this cycle
  output logic                copy_load_o,
  output logic                rsp_read_o,     // read answer for the engine
  output logic                rsp_write_o,    // write answer for the engine
  output logic                commit_take_o,  // the anchor write is taken
  output logic                commit_o,       // the anchor write has been performed
  output logic [VersionW-1:0] version_o,
  output logic                stall_o,
  output logic                copy_stray_o    // copy done with no copy outstanding, ignored
);

  localparam int unsigned PendW = 6;
  localparam int unsigned SpacingW = 6;

  // REGISTERS
  logic                     bus_valid_q;
  upd_req_t                 bus_req_q;
  logic                     copy_valid_q;
  copy_req_t                copy_req_q;
  logic      [   PendW-1:0] write_pending_q;
  logic      [   PendW-1:0] copy_pending_q;
  logic      [SpacingW-1:0] spacing_q;
  logic      [VersionW-1:0] version_q;

  // ANSWERS
  logic                     rsp_read;
  logic                     rsp_write;

  assign rsp_read  = bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcEngine) && !bus_rsp_i.write;
  assign rsp_write = bus_rsp_valid_i && (bus_rsp_i.src == UpdSrcEngine) && bus_rsp_i.write;

  // HANDSHAKES
  logic     bus_free;
  logic     bus_take;
  logic     copy_free;
  logic     copy_take;
  logic     fence_clear;
  logic     spacing_ok;
  logic     bus_load;
  upd_req_t bus_next;
  logic     copy_load;
  logic     commit_take;
  logic     commit_done;

  assign bus_take = bus_valid_q && bus_req_ready_i;
  assign bus_free = !bus_valid_q || bus_req_ready_i;
  assign copy_take = copy_valid_q && copy_ready_i;
  assign copy_free = !copy_valid_q || copy_ready_i;
  assign fence_clear = !bus_valid_q && !copy_valid_q && (write_pending_q == '0)
                    && (copy_pending_q == '0);
  assign spacing_ok = spacing_q >= SpacingW'(LookupLatency);
  assign commit_take = (state_i == StCommitWait) && bus_take;

  // The table changes when the anchor write is performed, which only its answer tells us. Spacing,
  // the version and the stamps of deferred frees all count from that answer.
  assign commit_done = (state_i == StCommitAnswer) && rsp_write;

  // REQUEST SELECT
  always_comb begin
    bus_load = 1'b0;
    bus_next = commit_write_i;
    unique case (state_i)
      StRootRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_ROOT, '0, UpdRowW'(root_index_i));
      end
      StNodeRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_BANK, walk_i.node_ptr.stage,
                            UpdRowW'(walk_i.node_ptr.addr[UnitAddrW-1:4]));
      end
      StLeafRead: begin
        bus_load = bus_free;
        bus_next = read_req(MEM_BANK, walk_i.leaf_ptr.stage,
                            UpdRowW'(walk_i.leaf_ptr.addr[UnitAddrW-1:4]));
      end
      StCollapseRead: begin
        bus_load = bus_free;
        bus_next = walk_i.collapse_child ? read_req(MEM_BANK, walk_i.leaf_ptr.stage,
                                                    UpdRowW'(walk_i.leaf_ptr.addr[UnitAddrW-1:4])) :
            read_req(MEM_RESULT, '0, UpdRowW'(walk_i.hop_index[ResultIdxW-1:3]));
      end
      StMoveRead: begin
        bus_load = move_read_valid_i && bus_free;
        bus_next = move_read_i;
      end
      StBuild: begin
        bus_load = (step_i != StepDone) && !build_copy_i && bus_free;
        bus_next = build_write_i;
      end
      StCommit: begin
        bus_load = fence_clear && spacing_ok;
      end
      default: begin
      end
    endcase
  end

  assign copy_load = (state_i == StBuild) && (step_i != StepDone) && build_copy_i && copy_free;

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_valid_q     <= 1'b0;
      copy_valid_q    <= 1'b0;
      write_pending_q <= '0;
      copy_pending_q  <= '0;
      spacing_q       <= SpacingW'(LookupLatency);
      version_q       <= '0;
    end else begin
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

      // Outstanding writes and copies
      write_pending_q <= write_pending_q + PendW'(bus_take && bus_req_q.write) - PendW'(rsp_write);
      copy_pending_q  <= copy_pending_q + PendW'(copy_take) - PendW'(copy_done_i && !copy_stray_o);

      // Commit spacing and version
      if (commit_done) begin
        spacing_q <= SpacingW'(1);
        version_q <= version_q + 1'b1;
      end else if (!spacing_ok) begin
        spacing_q <= spacing_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bus_load) begin
      bus_req_q <= bus_next;
    end
    if (copy_load) begin
      copy_req_q <= build_copy_req_i;
    end
  end

  // OUTPUTS
  assign bus_req_valid_o = bus_valid_q;
  assign bus_req_o       = bus_req_q;
  assign copy_valid_o    = copy_valid_q;
  assign copy_req_o      = copy_req_q;
  assign bus_load_o      = bus_load;
  assign copy_load_o     = copy_load;
  assign rsp_read_o      = rsp_read;
  assign rsp_write_o     = rsp_write;
  assign commit_take_o   = commit_take;
  assign commit_o        = commit_done;
  assign version_o       = version_q;
  assign stall_o         = bus_valid_q && !bus_req_ready_i;
  assign copy_stray_o    = copy_done_i && (copy_pending_q == '0) && !copy_take;

  // ASSERTIONS
  `PYS_ASSERT(bus_hold_a, (bus_req_valid_o && !bus_req_ready_i) |=> (bus_req_valid_o && $stable
                          (bus_req_o)), clk_i, rst_ni)
  `PYS_ASSERT(copy_hold_a, (copy_valid_o && !copy_ready_i) |=> (copy_valid_o && $stable(copy_req_o)
                           ), clk_i, rst_ni)
  `PYS_ASSERT(bus_source_a, bus_req_valid_o |-> (bus_req_o.src == UpdSrcEngine), clk_i, rst_ni)
  `PYS_ASSERT(commit_fenced_a, commit_take |-> ((write_pending_q == '0) && (copy_pending_q == '0)),
              clk_i, rst_ni)
  `PYS_ASSERT(commit_spacing_a, commit_take |-> spacing_ok, clk_i, rst_ni)
  `PYS_ASSERT(commit_alone_a,
              commit_o |-> ((write_pending_q == PendW'(1)) && (copy_pending_q == '0)), clk_i,
              rst_ni)
  `PYS_ASSERT(write_answer_expected_a, rsp_write |-> (write_pending_q != '0), clk_i, rst_ni)
  `PYS_ASSERT(
      read_answer_expected_a,
      rsp_read |-> (state_i inside {StRootWait, StNodeWait, StLeafWait, StCollapseWait, StMoveWait}),
      clk_i, rst_ni)
  `PYS_ASSERT(no_command_in_flight_at_idle_a, (state_i == StIdle) |-> (write_pending_q == '0),
              clk_i, rst_ni)

endmodule
