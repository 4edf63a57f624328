// Command intake: frames and decodes AXI4-Stream commands into a queue.
`include "pys_lpm_assert.svh"

module pys_lpm_cmd_in
  import pys_lpm_pkg::*;
#(
  parameter  int unsigned QueueDepth  = 4,
  localparam int unsigned QueueLevelW = $clog2(QueueDepth) + 1
) (
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic enable_i, // allocator sweep done

  // COMMAND STREAM
  input  logic             s_axis_cmd_tvalid_i,
  output logic             s_axis_cmd_tready_o,
  input  logic [AxisW-1:0] s_axis_cmd_tdata_i,
  input  logic             s_axis_cmd_tlast_i,

  // DECODED COMMANDS
  output logic cmd_valid_o,
  input  logic cmd_ready_i,
  output cmd_t cmd_o,

  output logic [QueueLevelW-1:0] level_o
);

  localparam int unsigned CmdW = $bits(cmd_t);
  localparam logic [LenW-1:0] Ipv4MaxLen = LenW'(32);
  localparam logic [LenW-1:0] Ipv6MaxLen = LenW'(128);
  localparam int unsigned Ipv4W = 32;

  typedef enum logic [1:0] {
    FRAME_HEADER,
    FRAME_PREFIX_HI,
    FRAME_PREFIX_LO,
    FRAME_DISCARD
  } frame_e;

  // Ones in the first len bits of a key, counted from the top
  function automatic logic [KeyW-1:0] prefix_mask(input logic [LenW-1:0] len);
    logic [KeyW-1:0] mask;
    for (int unsigned i = 0; i < KeyW; i++) begin
      mask[KeyW-1-i] = 32'(len) > i;
    end
    return mask;
  endfunction

  frame_e                  frame_q;
  frame_e                  frame_d;
  cmd_header_t             header_q;
  logic        [AxisW-1:0] prefix_hi_q;

  cmd_header_t             beat_header;
  cmd_header_t             header;
  logic                    queue_ready;
  logic                    beat;
  logic                    push;
  logic                    framed;
  logic                    op_ok;
  logic                    len_ok;
  logic                    malformed;
  logic        [ KeyW-1:0] raw_prefix;
  logic        [ KeyW-1:0] host_mask;
  cmd_t                    cmd;
  logic        [ CmdW-1:0] cmd_bits;
  logic                    unused_spare;

  // BEAT ACCEPT
  assign s_axis_cmd_tready_o = enable_i & queue_ready;
  assign beat                = s_axis_cmd_tvalid_i & s_axis_cmd_tready_o;
  assign push                = beat & s_axis_cmd_tlast_i;
  assign beat_header         = cmd_header_t'(s_axis_cmd_tdata_i);

  // FRAMING
  always_comb begin
    frame_d = frame_q;
    if (beat) begin
      unique case (frame_q)
        FRAME_HEADER: begin
          frame_d = s_axis_cmd_tlast_i ? FRAME_HEADER : FRAME_PREFIX_HI;
        end
        FRAME_PREFIX_HI: begin
          if (s_axis_cmd_tlast_i) begin
            frame_d = FRAME_HEADER;
          end else if (header_q.family == FAM_IPV6) begin
            frame_d = FRAME_PREFIX_LO;
          end else begin
            frame_d = FRAME_DISCARD;
          end
        end
        FRAME_PREFIX_LO, FRAME_DISCARD: begin
          frame_d = s_axis_cmd_tlast_i ? FRAME_HEADER : FRAME_DISCARD;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= FRAME_HEADER;
    end else begin
      frame_q <= frame_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && frame_q == FRAME_HEADER) begin
      header_q <= beat_header;
    end
    if (beat && frame_q == FRAME_PREFIX_HI) begin
      prefix_hi_q <= s_axis_cmd_tdata_i;
    end
  end

  // DECODE
  // A command pushes on its TLAST beat. Only a push from the last prefix
  // beat of its family is framed, and only then is header_q the header.
  assign framed = (frame_q == FRAME_PREFIX_HI && header_q.family == FAM_IPV4)
               || (frame_q == FRAME_PREFIX_LO);
  assign op_ok = header_q.op == OP_INSERT || header_q.op == OP_DELETE;
  assign len_ok = header_q.len <= ((header_q.family == FAM_IPV6) ? Ipv6MaxLen : Ipv4MaxLen);
  assign malformed = !(framed && op_ok && len_ok);
  assign header = (frame_q == FRAME_HEADER) ? beat_header : header_q;
  assign unused_spare = ^header.spare;

  assign raw_prefix = (header_q.family == FAM_IPV6)
                    ? {prefix_hi_q, s_axis_cmd_tdata_i}
                    : {s_axis_cmd_tdata_i[AxisW-1 -: Ipv4W], {(KeyW - Ipv4W){1'b0}}};

  assign host_mask = prefix_mask(header_q.len);

  always_comb begin
    cmd.malformed = malformed;
    cmd.op        = header.op;
    cmd.family    = header.family;
    cmd.vrf       = header.vrf;
    cmd.prefix    = malformed ? '0 : (raw_prefix & host_mask);
    cmd.len       = header.len;
    cmd.nh        = header.nh;
    cmd.tag       = header.tag;
  end

  // QUEUE
  pys_lpm_fifo #(
    .Width(CmdW),
    .Depth(QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push),
    .push_ready_o(queue_ready),
    .push_data_i (cmd),
    .pop_valid_o (cmd_valid_o),
    .pop_ready_i (cmd_ready_i),
    .pop_data_o  (cmd_bits),
    .level_o     (level_o)
  );

  assign cmd_o = cmd_t'(cmd_bits);

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CountW = 32;

  typedef struct packed {
    cmd_op_e             op;
    family_e             family;
    logic [VrfW-1:0]     vrf;
    logic [LenW-1:0]     len;
    logic [NextHopW-1:0] nh;
    logic [TagW-1:0]     tag;
  } record_fields_t;

  record_fields_t              beat_fields;
  record_fields_t              frame_fields;
  record_fields_t              record_fields;
  record_fields_t              first_fields_q;  // first beat of the open frame
  record_fields_t              tracked_fields_q;
  logic                        stream_beat;
  logic                        last_beat;
  logic                        record_pop;
  logic                        first_beat_q;
  logic           [CountW-1:0] last_count_q;
  logic           [CountW-1:0] pop_count_q;
  logic                        tracking_q;
  logic           [CountW-1:0] tracked_last_q;  // TLAST count of the tracked record
  logic                        tracked_pop;

  assign stream_beat  = s_axis_cmd_tvalid_i && s_axis_cmd_tready_o;
  assign last_beat    = stream_beat && s_axis_cmd_tlast_i;
  assign record_pop   = cmd_valid_o && cmd_ready_i;
  assign frame_fields = first_beat_q ? beat_fields : first_fields_q;
  assign tracked_pop  = tracking_q && record_pop && pop_count_q == tracked_last_q;

  always_comb begin
    beat_fields.op       = beat_header.op;
    beat_fields.family   = beat_header.family;
    beat_fields.vrf      = beat_header.vrf;
    beat_fields.len      = beat_header.len;
    beat_fields.nh       = beat_header.nh;
    beat_fields.tag      = beat_header.tag;
    record_fields.op     = cmd_o.op;
    record_fields.family = cmd_o.family;
    record_fields.vrf    = cmd_o.vrf;
    record_fields.len    = cmd_o.len;
    record_fields.nh     = cmd_o.nh;
    record_fields.tag    = cmd_o.tag;
  end

  // Track the next record as soon as the previous tracked one has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_q     <= 1'b1;
      first_fields_q   <= '0;
      last_count_q     <= '0;
      pop_count_q      <= '0;
      tracking_q       <= 1'b0;
      tracked_last_q   <= '0;
      tracked_fields_q <= '0;
    end else begin
      if (stream_beat) begin
        first_beat_q   <= s_axis_cmd_tlast_i;
        first_fields_q <= frame_fields;
      end
      if (last_beat) begin
        last_count_q <= last_count_q + 1'b1;
      end
      if (record_pop) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (last_beat && (!tracking_q || tracked_pop)) begin
        tracking_q       <= 1'b1;
        tracked_last_q   <= last_count_q;
        tracked_fields_q <= frame_fields;
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
      end
    end
  end
`endif

  // ASSERTIONS
  `PYS_ASSUME(tvalid_held_m, s_axis_cmd_tvalid_i && !s_axis_cmd_tready_o |=> s_axis_cmd_tvalid_i,
              clk_i, rst_ni)
  `PYS_ASSUME(tdata_held_m, s_axis_cmd_tvalid_i && !s_axis_cmd_tready_o |=> $stable
                            (s_axis_cmd_tdata_i) && $stable(s_axis_cmd_tlast_i), clk_i, rst_ni)
  `PYS_ASSERT(tready_needs_enable_a, s_axis_cmd_tready_o |-> enable_i, clk_i, rst_ni)
  `PYS_ASSERT(one_record_per_last_a, CountW'(level_o) == last_count_q - pop_count_q, clk_i, rst_ni)
  `PYS_ASSERT(tracked_in_order_a, tracked_pop |-> record_fields == tracked_fields_q, clk_i, rst_ni)
  `PYS_ASSERT(cmd_held_a, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o), clk_i,
              rst_ni)
  `PYS_ASSERT(cmd_op_legal_a,
              cmd_valid_o && !cmd_o.malformed |-> cmd_o.op inside {OP_INSERT, OP_DELETE}, clk_i,
              rst_ni)
  `PYS_ASSERT(
      cmd_len_legal_a,
      cmd_valid_o && !cmd_o.malformed |-> cmd_o.len <= ((cmd_o.family == FAM_IPV6) ? Ipv6MaxLen : Ipv4MaxLen),
      clk_i, rst_ni)
  `PYS_ASSERT(host_bits_clear_a, cmd_valid_o |-> (cmd_o.prefix & ~prefix_mask(cmd_o.len)) == '0,
              clk_i, rst_ni)
  `PYS_ASSERT(malformed_prefix_zero_a, cmd_valid_o && cmd_o.malformed |-> cmd_o.prefix == '0,
              clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(tvalid_known_a, s_axis_cmd_tvalid_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(tlast_known_a, s_axis_cmd_tvalid_i ? s_axis_cmd_tlast_i : 1'b0, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(enable_known_a, enable_i, clk_i, rst_ni)
  `PYS_COVER(queue_full_c, level_o == QueueLevelW'(QueueDepth), clk_i, rst_ni)
  `PYS_COVER(discard_c, frame_q == FRAME_DISCARD && push, clk_i, rst_ni)

endmodule
