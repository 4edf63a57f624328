// Lookup intake, root table read and root select.
`include "pys_lpm_assert.svh"

module pys_lpm_intake
  import pys_lpm_pkg::*;
  import pys_lpm_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     lkp_valid_i,
  input lkp_req_t lkp_req_i,

  output logic                root_rd_valid_o,
  output logic [RootIdxW-1:0] root_rd_index_o,
  input  logic [   RootW-1:0] root_rd_data_i,

  output logic        valid_o,
  output logic        read_o,   // stage 0 reads its bank
  output walk_state_t state_o
);

  localparam int unsigned Ipv4W = 32;

  logic                   intake_valid_q;
  lkp_req_t               intake_req_q;
  logic                   root_valid_q;
  family_e                root_family_q;
  logic        [TagW-1:0] root_tag_q;
  logic        [KeyW-1:0] root_key_q;
  logic                   out_valid_q;
  logic                   out_read_q;
  walk_state_t            out_state_q;

  lkp_req_t               intake_req_d;
  root_entry_t            root_entry;
  node_ptr_t              root_ptr;
  walk_state_t            out_state_d;
  logic                   out_read_d;

  // INTAKE
  always_comb begin
    intake_req_d = lkp_req_i;
    if (lkp_req_i.family == FAM_IPV4) begin
      intake_req_d.addr = {lkp_req_i.addr[KeyW-1-:Ipv4W], (KeyW - Ipv4W)'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
      root_valid_q   <= 1'b0;
    end else begin
      intake_valid_q <= lkp_valid_i;
      root_valid_q   <= intake_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    intake_req_q  <= intake_req_d;
    root_family_q <= intake_req_q.family;
    root_tag_q    <= intake_req_q.tag;
    root_key_q    <= intake_req_q.addr;
  end

  // ROOT READ
  assign root_rd_valid_o = intake_valid_q;
  assign root_rd_index_o = {intake_req_q.family, intake_req_q.vrf};

  // ROOT SELECT
  assign root_entry      = root_entry_t'(root_rd_data_i);
  assign root_ptr        = root_key_q[KeyW-1] ? root_entry.root1 : root_entry.root0;

  always_comb begin
    out_state_d.family     = root_family_q;
    out_state_d.tag        = root_tag_q;
    out_state_d.key        = root_key_q;
    out_state_d.next       = root_ptr;
    out_state_d.level      = '0;
    out_state_d.best.kind  = root_entry.def_valid ? BEST_DEFAULT : BEST_NONE;
    out_state_d.best.len   = '0;
    out_state_d.best.value = root_entry.def_nh;
  end

  assign out_read_d = root_valid_q && (root_ptr.code != CODE_NONE) && (root_ptr.stage == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_read_q  <= 1'b0;
    end else begin
      out_valid_q <= root_valid_q;
      out_read_q  <= out_read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_state_q <= out_state_d;
  end

  assign valid_o = out_valid_q;
  assign read_o  = out_read_q;
  assign state_o = out_state_q;

  // ASSERTIONS
  `PYS_ASSERT_KNOWN(lkp_valid_known_a, lkp_valid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(lkp_req_known_a, lkp_valid_i ? lkp_req_i : '0, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(root_rd_valid_known_a, root_rd_valid_o, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(root_data_known_a, root_valid_q ? root_rd_data_i : '0, clk_i, rst_ni)
  `PYS_ASSERT(root_ptr_stage_a,
              root_valid_q && (root_ptr.code != CODE_NONE) |-> 32'(root_ptr.stage) < NumStages,
              clk_i, rst_ni)
  `PYS_ASSERT(read_needs_lookup_a,
              out_read_q |-> out_valid_q && (out_state_q.next.code != CODE_NONE), clk_i, rst_ni)

endmodule
