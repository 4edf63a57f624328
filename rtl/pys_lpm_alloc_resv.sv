// Reserved units and spare headroom of every node bank.
`include "pys_lpm_assert.svh"

module pys_lpm_alloc_resv
  import pys_lpm_pkg::*;
#(
  localparam int unsigned CountW = ResultPairW + 1,
  localparam int unsigned ReservedW = 20,
  localparam int unsigned SpareW = 18
) (
  input logic clk_i,
  input logic rst_ni,

  // GRANTS AND FREES
  input logic              grant_i,        // a bank answer with ok set
  input logic [StageW-1:0] grant_stage_i,
  input logic [ ResvW-1:0] grant_resv_i,
  input logic              free_i,         // a bank free taken by the reclamation queue
  input logic [StageW-1:0] free_stage_i,
  input logic [ ResvW-1:0] free_resv_i,

  input logic [NumStages-1:0][CountW-1:0] usable_count_i,

  output logic [NumStages-1:0][ReservedW-1:0] reserved_o,
  output logic [NumStages-1:0][   SpareW-1:0] spare_o,     // signed
  output logic                                underflow_o
);

  localparam int unsigned UsableW = BankMaxOrder + 1;
  localparam int unsigned SumW = ReservedW + 1;
  localparam logic [UsableW-1:0] ReserveUnits = UsableW'(1024);
  localparam logic [ReservedW-1:0] ReservationMax = ReservedW'(65535);

  logic [NumStages-1:0][ReservedW-1:0] reserved_q;
  logic [NumStages-1:0][ReservedW-1:0] reserved_d;
  logic [NumStages-1:0][   SpareW-1:0] spare_q;
  logic [NumStages-1:0][   SpareW-1:0] spare_d;
  logic [NumStages-1:0][     SumW-1:0] raised;
  logic [NumStages-1:0][    ResvW-1:0] lowered;
  logic [NumStages-1:0]                below_zero;

  // RESERVED COUNTS
  // A grant and a free of the same bank in one cycle are netted, the grant first.
  always_comb begin
    for (int unsigned b = 0; b < NumStages; b++) begin
      raised[b] = SumW'(reserved_q[b]);
      if (grant_i && grant_stage_i == StageW'(b)) begin
        raised[b] = raised[b] + SumW'(grant_resv_i);
      end
      lowered[b]    = (free_i && free_stage_i == StageW'(b)) ? free_resv_i : '0;
      below_zero[b] = raised[b] < SumW'(lowered[b]);
      reserved_d[b] = below_zero[b] ? '0 : ReservedW'(raised[b] - SumW'(lowered[b]));
    end
  end

  // SPARE
  logic [NumStages-1:0][  UsableW-1:0] usable;
  logic [NumStages-1:0][ReservedW-1:0] reservation;

  always_comb begin
    for (int unsigned b = 0; b < NumStages; b++) begin
      usable[b] = '0;
      if (usable_count_i[b][UsableW-1:0] > ReserveUnits) begin
        usable[b] = usable_count_i[b][UsableW-1:0] - ReserveUnits;
      end
      reservation[b] = (reserved_q[b] > ReservationMax) ? ReservationMax : reserved_q[b];
      spare_d[b]     = SpareW'(usable[b]) - SpareW'(reservation[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      spare_q    <= '0;
    end else begin
      reserved_q <= reserved_d;
      spare_q    <= spare_d;
    end
  end

  assign reserved_o  = reserved_q;
  assign spare_o     = spare_q;
  assign underflow_o = |below_zero;

  // Bank counts stop at 32,768
  logic unused_count_bits;
  always_comb begin
    unused_count_bits = 1'b0;
    for (int unsigned b = 0; b < NumStages; b++) begin
      unused_count_bits ^= ^usable_count_i[b][CountW-1:UsableW];
    end
  end

  // ASSERTIONS
  localparam logic signed [SpareW-1:0] SpareLow = -SpareW'(ReservationMax);
  localparam logic signed [SpareW-1:0] SpareHigh = SpareW'(BankUnits) - SpareW'(ReserveUnits);

  logic counts_in_bank;
  logic spares_in_range;
  logic no_wrap;

  always_comb begin
    counts_in_bank  = 1'b1;
    spares_in_range = 1'b1;
    no_wrap         = 1'b1;
    for (int unsigned b = 0; b < NumStages; b++) begin
      counts_in_bank &= (32'(usable_count_i[b]) <= BankUnits);
      spares_in_range &= ($signed(spare_q[b]) >= SpareLow) && ($signed(spare_q[b]) <= SpareHigh);
      no_wrap &= !raised[b][SumW-1];
    end
  end

  `PYS_ASSERT(grant_in_range_a, grant_i |-> 32'(grant_stage_i) < NumStages, clk_i, rst_ni)
  `PYS_ASSERT(free_in_range_a, free_i |-> 32'(free_stage_i) < NumStages, clk_i, rst_ni)
  `PYS_ASSERT(underflow_on_free_a, underflow_o |-> free_i, clk_i, rst_ni)
  `PYS_ASSERT(underflow_leaves_zero_a, underflow_o |=> reserved_q[$past(free_stage_i)] == '0,
              clk_i, rst_ni)
  `PYS_ASSERT(no_wrap_a, no_wrap, clk_i, rst_ni)
  `PYS_ASSERT(usable_within_bank_a, counts_in_bank, clk_i, rst_ni)
  `PYS_ASSERT(spare_range_a, spares_in_range, clk_i, rst_ni)
  `PYS_COVER(underflow_c, underflow_o, clk_i, rst_ni)
  `PYS_COVER(negative_spare_c, spare_q[0][SpareW-1], clk_i, rst_ni)

endmodule
