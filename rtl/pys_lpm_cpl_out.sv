// Completion queue driving the AXI4-Stream completion port.
`include "pys_lpm_assert.svh"

module pys_lpm_cpl_out
  import pys_lpm_pkg::*;
#(
  parameter  int unsigned QueueDepth  = 8,
  localparam int unsigned QueueLevelW = $clog2(QueueDepth) + 1
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // COMPLETIONS FROM THE ENGINE
  input  logic cpl_valid_i,
  output logic cpl_ready_o,
  input  cpl_t cpl_i,

  // COMPLETION STREAM
  output logic             m_axis_cpl_tvalid_o,
  input  logic             m_axis_cpl_tready_i,
  output logic [AxisW-1:0] m_axis_cpl_tdata_o,
  output logic             m_axis_cpl_tlast_o,

  output logic [QueueLevelW-1:0] level_o
);

  if (AxisW != unsigned'($bits(cpl_t))) begin : gen_width_check
    $error("pys_lpm_cpl_out expects cpl_t to fill one beat");
  end

  // Reserved bits are not stored and leave as zero
  typedef struct packed {
    logic [VersionW-1:0] version;
    cpl_status_e         status;
    logic [TagW-1:0]     tag;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  entry_t              push_entry;
  logic   [EntryW-1:0] pop_bits;
  entry_t              pop_entry;
  cpl_t                cpl_out;
  logic                unused_spare;

  assign push_entry.version = cpl_i.version;
  assign push_entry.status  = cpl_i.status;
  assign push_entry.tag     = cpl_i.tag;
  assign unused_spare       = ^cpl_i.spare;

  // QUEUE
  pys_lpm_fifo #(
    .Width(EntryW),
    .Depth(QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(cpl_valid_i),
    .push_ready_o(cpl_ready_o),
    .push_data_i (push_entry),
    .pop_valid_o (m_axis_cpl_tvalid_o),
    .pop_ready_i (m_axis_cpl_tready_i),
    .pop_data_o  (pop_bits),
    .level_o     (level_o)
  );

  // BEAT
  assign pop_entry = entry_t'(pop_bits);

  always_comb begin
    cpl_out         = '0;
    cpl_out.version = pop_entry.version;
    cpl_out.status  = pop_entry.status;
    cpl_out.tag     = pop_entry.tag;
  end

  assign m_axis_cpl_tdata_o = cpl_out;
  assign m_axis_cpl_tlast_o = 1'b1;

  // ASSERTIONS
  `PYS_ASSUME(cpl_held_m, cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(cpl_i), clk_i,
              rst_ni)
  `PYS_ASSERT(cpl_status_legal_a, cpl_valid_i |-> cpl_i.status <= ST_INTERNAL, clk_i, rst_ni)
  `PYS_ASSERT(cpl_spare_zero_a, cpl_valid_i |-> cpl_i.spare == '0, clk_i, rst_ni)
  `PYS_ASSERT(tvalid_held_a, m_axis_cpl_tvalid_o && !m_axis_cpl_tready_i |=> m_axis_cpl_tvalid_o,
              clk_i, rst_ni)
  `PYS_ASSERT(tdata_held_a, m_axis_cpl_tvalid_o && !m_axis_cpl_tready_i |=> $stable
                            (m_axis_cpl_tdata_o), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(tready_known_a, m_axis_cpl_tready_i, clk_i, rst_ni)
  `PYS_COVER(queue_full_c, level_o == QueueLevelW'(QueueDepth), clk_i, rst_ni)
  `PYS_COVER(backpressure_c, m_axis_cpl_tvalid_o && !m_axis_cpl_tready_i, clk_i, rst_ni)

endmodule
