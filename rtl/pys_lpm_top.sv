// Route lookup block: lookup pipeline, node memories, update engine and registers.
`include "pys_lpm_assert.svh"

module pys_lpm_top
  import pys_lpm_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // LOOKUP
  input  logic                 lkp_valid_i,
  input  logic                 lkp_family_i,
  input  logic [VrfW-1:0]      lkp_vrf_i,
  input  logic [KeyW-1:0]      lkp_addr_i,
  input  logic [TagW-1:0]      lkp_tag_i,

  // RESULT
  output logic                 res_valid_o,
  output logic [TagW-1:0]      res_tag_o,
  output logic [NextHopW-1:0]  res_next_hop_o,
  output logic [LenW-1:0]      res_length_o,
  output logic [1:0]           res_status_o,

  // COMMANDS
  input  logic                 s_axis_cmd_tvalid_i,
  output logic                 s_axis_cmd_tready_o,
  input  logic [AxisW-1:0]     s_axis_cmd_tdata_i,
  input  logic                 s_axis_cmd_tlast_i,

  // COMPLETIONS
  output logic                 m_axis_cpl_tvalid_o,
  input  logic                 m_axis_cpl_tready_i,
  output logic [AxisW-1:0]     m_axis_cpl_tdata_o,
  output logic                 m_axis_cpl_tlast_o,

  // APB4
  input  logic                 psel_i,
  input  logic                 penable_i,
  input  logic                 pwrite_i,
  input  logic [11:0]          paddr_i,
  input  logic [31:0]          pwdata_i,
  input  logic [3:0]           pstrb_i,
  input  logic [2:0]           pprot_i,
  output logic [31:0]          prdata_o,
  output logic                 pready_o,
  output logic                 pslverr_o,
  output logic                 irq_o,

  // STATUS
  output logic [VersionW-1:0]  table_version_o
);

endmodule
