// Unit test top for the command intake and the completion queue.
module pys_lpm_cmd_tb
  import pys_lpm_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 enable_i,

  // COMMAND INTAKE
  input  logic                 s_axis_cmd_tvalid_i,
  output logic                 s_axis_cmd_tready_o,
  input  logic [AxisW-1:0]     s_axis_cmd_tdata_i,
  input  logic                 s_axis_cmd_tlast_i,
  output logic                 cmd_valid_o,
  input  logic                 cmd_ready_i,
  output logic                 cmd_malformed_o,
  output logic [3:0]           cmd_op_o,
  output logic                 cmd_family_o,
  output logic [VrfW-1:0]      cmd_vrf_o,
  output logic [KeyW-1:0]      cmd_prefix_o,
  output logic [LenW-1:0]      cmd_len_o,
  output logic [NextHopW-1:0]  cmd_nh_o,
  output logic [TagW-1:0]      cmd_tag_o,
  output logic [2:0]           cmd_level_o,

  // COMPLETION QUEUE
  input  logic                 cpl_valid_i,
  output logic                 cpl_ready_o,
  input  logic [VersionW-1:0]  cpl_version_i,
  input  logic [2:0]           cpl_status_i,
  input  logic [TagW-1:0]      cpl_tag_i,
  output logic                 m_axis_cpl_tvalid_o,
  input  logic                 m_axis_cpl_tready_i,
  output logic [AxisW-1:0]     m_axis_cpl_tdata_o,
  output logic                 m_axis_cpl_tlast_o,
  output logic [3:0]           cpl_level_o
);

  cmd_t cmd;
  cpl_t cpl;

  pys_lpm_cmd_in u_cmd_in (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enable_i           (enable_i),
    .s_axis_cmd_tvalid_i(s_axis_cmd_tvalid_i),
    .s_axis_cmd_tready_o(s_axis_cmd_tready_o),
    .s_axis_cmd_tdata_i (s_axis_cmd_tdata_i),
    .s_axis_cmd_tlast_i (s_axis_cmd_tlast_i),
    .cmd_valid_o        (cmd_valid_o),
    .cmd_ready_i        (cmd_ready_i),
    .cmd_o              (cmd),
    .level_o            (cmd_level_o)
  );

  assign cmd_malformed_o = cmd.malformed;
  assign cmd_op_o = cmd.op;
  assign cmd_family_o = cmd.family;
  assign cmd_vrf_o = cmd.vrf;
  assign cmd_prefix_o = cmd.prefix;
  assign cmd_len_o = cmd.len;
  assign cmd_nh_o = cmd.nh;
  assign cmd_tag_o = cmd.tag;

  always_comb begin
    cpl = '0;
    cpl.version = cpl_version_i;
    cpl.status = cpl_status_e'(cpl_status_i);
    cpl.tag = cpl_tag_i;
  end

  pys_lpm_cpl_out u_cpl_out (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cpl_valid_i        (cpl_valid_i),
    .cpl_ready_o        (cpl_ready_o),
    .cpl_i              (cpl),
    .m_axis_cpl_tvalid_o(m_axis_cpl_tvalid_o),
    .m_axis_cpl_tready_i(m_axis_cpl_tready_i),
    .m_axis_cpl_tdata_o (m_axis_cpl_tdata_o),
    .m_axis_cpl_tlast_o (m_axis_cpl_tlast_o),
    .level_o            (cpl_level_o)
  );

endmodule
