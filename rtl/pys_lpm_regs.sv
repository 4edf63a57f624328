// APB4 register block with status, counters, free memory marks and error reporting.
`include "pys_lpm_assert.svh"

module pys_lpm_regs
  import pys_lpm_pkg::*;
  import pys_lpm_reg_pkg::*;
(
  input logic clk_i,
  // Assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [  RegAddrW-1:0] paddr_i,
  input  logic [  RegDataW-1:0] pwdata_i,
  input  logic [RegDataW/8-1:0] pstrb_i,
  input  logic [           2:0] pprot_i,
  output logic [  RegDataW-1:0] prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,
  output logic                  irq_o,

  // LOOKUP RESULTS
  input logic        res_valid_i,
  input family_e     res_family_i,
  input lkp_status_e res_status_i,

  // COMPLETIONS
  input logic                   cpl_event_i,
  input cpl_status_e            cpl_status_i,
  input logic        [TagW-1:0] cpl_tag_i,

  // UPDATE ENGINE
  input logic                engine_busy_i,
  input logic                engine_error_i,
  input logic [VersionW-1:0] version_i,

  // QUEUES
  input logic [    StatusCmdLevelWidth-1:0] cmd_level_i,
  input logic [    StatusCplLevelWidth-1:0] cpl_level_i,
  input logic [StatusReclaimLevelWidth-1:0] reclaim_level_i,

  // ALLOCATOR
  input logic                                                      sweep_done_i,
  input logic                                                      alloc_idle_i,
  input logic                                                      alloc_error_i,
  input logic [             NumStages-1:0][BankFreeUnitsWidth-1:0] bank_free_units_i,
  input logic [ResultFreeEntriesWidth-1:0]                         result_free_entries_i,

  // MEMORIES
  input logic [NumStages+1:0] mem_stall_i  // banks, result memory, root table
);

  localparam int unsigned CounterW = 48;
  localparam int unsigned CounterHighW = CounterW - RegDataW;
  localparam int unsigned NumOutcomes = 3;  // miss, default, hit
  localparam int unsigned NumStatuses = 6;  // completion statuses with a counter
  localparam int unsigned CntLookup = 0;
  localparam int unsigned CntCommand = CntLookup + 2 * NumOutcomes;
  localparam int unsigned CntStall = CntCommand + NumStatuses;
  localparam int unsigned NumCounters = CntStall + 1;
  localparam int unsigned CounterIdxW = $clog2(NumCounters);

  localparam int unsigned ErrNoMemory = 0;
  localparam int unsigned ErrMalformed = 1;
  localparam int unsigned ErrEngine = 2;
  localparam int unsigned ErrAlloc = 3;
  localparam int unsigned NumErrors = 4;

  localparam int unsigned BankW = BankFreeUnitsWidth;
  localparam int unsigned ResultW = ResultFreeEntriesWidth;
  localparam int unsigned KindW = ErrFirstKindWidth;
  localparam int unsigned BankIdxW = $clog2(BankFreeCount);
  localparam int unsigned WordShift = $clog2(RegDataW / 8);

  // Counter words in the order of the counter index
  localparam logic [RegAddrW-1:0] CounterLowOffset[NumCounters] = '{
      CntLkpIpv4MissLoOffset,
      CntLkpIpv4DefaultLoOffset,
      CntLkpIpv4HitLoOffset,
      CntLkpIpv6MissLoOffset,
      CntLkpIpv6DefaultLoOffset,
      CntLkpIpv6HitLoOffset,
      CntCmdInsertedLoOffset,
      CntCmdReplacedLoOffset,
      CntCmdDeletedLoOffset,
      CntCmdNotFoundLoOffset,
      CntCmdNoMemoryLoOffset,
      CntCmdMalformedLoOffset,
      CntUpdStallLoOffset
  };
  localparam logic [RegAddrW-1:0] CounterHighOffset[NumCounters] = '{
      CntLkpIpv4MissHiOffset,
      CntLkpIpv4DefaultHiOffset,
      CntLkpIpv4HitHiOffset,
      CntLkpIpv6MissHiOffset,
      CntLkpIpv6DefaultHiOffset,
      CntLkpIpv6HitHiOffset,
      CntCmdInsertedHiOffset,
      CntCmdReplacedHiOffset,
      CntCmdDeletedHiOffset,
      CntCmdNotFoundHiOffset,
      CntCmdNoMemoryHiOffset,
      CntCmdMalformedHiOffset,
      CntUpdStallHiOffset
  };

  // Error bits in the order of the error index
  localparam int unsigned ErrStatusLsb[NumErrors] = '{
      ErrStatusNoMemoryLsb,
      ErrStatusMalformedLsb,
      ErrStatusEngineLsb,
      ErrStatusAllocLsb
  };
  localparam int unsigned IrqEnableLsb[NumErrors] = '{
      IrqEnableNoMemoryLsb,
      IrqEnableMalformedLsb,
      IrqEnableEngineLsb,
      IrqEnableAllocLsb
  };
  localparam int unsigned IrqStatusLsb[NumErrors] = '{
      IrqStatusNoMemoryLsb,
      IrqStatusMalformedLsb,
      IrqStatusEngineLsb,
      IrqStatusAllocLsb
  };
  localparam logic [KindW-1:0] ErrKind[NumErrors] = '{
      ErrFirstKindNoMemory,
      ErrFirstKindMalformed,
      ErrFirstKindEngine,
      ErrFirstKindAlloc
  };

  if (BankFreeCount != NumStages || BankLowCount != NumStages) begin : gen_bank_count_check
    $error("pys_lpm_regs needs one free count register per node bank");
  end
  if (BankFreeStride != RegDataW / 8 || BankLowStride != RegDataW / 8) begin : gen_stride_check
    $error("pys_lpm_regs needs bank registers on consecutive words");
  end
  if (CntLkpIpv4MissHiValueWidth != CounterHighW) begin : gen_counter_check
    $error("pys_lpm_regs counter high word does not match the counter width");
  end

  // INPUT REGISTERS
  // Every input is registered once, which keeps the unit outputs off the decode paths.
  logic                                                 res_valid_q;
  family_e                                              res_family_q;
  lkp_status_e                                          res_status_q;
  logic                                                 cpl_event_q;
  cpl_status_e                                          cpl_status_q;
  logic        [                   TagW-1:0]            cpl_tag_q;
  logic                                                 engine_busy_q;
  logic        [              NumStages+1:0]            mem_stall_q;
  logic                                                 engine_error_q;
  logic        [               VersionW-1:0]            version_q;
  logic        [    StatusCmdLevelWidth-1:0]            cmd_level_q;
  logic        [    StatusCplLevelWidth-1:0]            cpl_level_q;
  logic        [StatusReclaimLevelWidth-1:0]            reclaim_level_q;
  logic                                                 sweep_done_q;
  logic                                                 alloc_idle_q;
  logic                                                 alloc_error_q;
  logic        [              NumStages-1:0][BankW-1:0] bank_free_q;
  logic        [                ResultW-1:0]            result_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q     <= 1'b0;
      res_family_q    <= FAM_IPV4;
      res_status_q    <= LKP_MISS;
      cpl_event_q     <= 1'b0;
      cpl_status_q    <= ST_INSERTED;
      cpl_tag_q       <= '0;
      engine_busy_q   <= StatusEngineBusyReset;
      mem_stall_q     <= '0;
      engine_error_q  <= 1'b0;
      version_q       <= VersionValueReset;
      cmd_level_q     <= StatusCmdLevelReset;
      cpl_level_q     <= StatusCplLevelReset;
      reclaim_level_q <= StatusReclaimLevelReset;
      sweep_done_q    <= StatusSweepDoneReset;
      alloc_idle_q    <= StatusAllocIdleReset;
      alloc_error_q   <= 1'b0;
      bank_free_q     <= {NumStages{BankFreeUnitsReset}};
      result_free_q   <= ResultFreeEntriesReset;
    end else begin
      res_valid_q     <= res_valid_i;
      res_family_q    <= res_family_i;
      res_status_q    <= res_status_i;
      cpl_event_q     <= cpl_event_i;
      cpl_status_q    <= cpl_status_i;
      cpl_tag_q       <= cpl_tag_i;
      engine_busy_q   <= engine_busy_i;
      mem_stall_q     <= mem_stall_i;
      engine_error_q  <= engine_error_i;
      version_q       <= version_i;
      cmd_level_q     <= cmd_level_i;
      cpl_level_q     <= cpl_level_i;
      reclaim_level_q <= reclaim_level_i;
      sweep_done_q    <= sweep_done_i;
      alloc_idle_q    <= alloc_idle_i;
      alloc_error_q   <= alloc_error_i;
      bank_free_q     <= bank_free_units_i;
      result_free_q   <= result_free_entries_i;
    end
  end

  // COUNTERS
  logic [NumCounters-1:0]               count_event;
  logic [NumCounters-1:0][CounterW-1:0] count_value;

  always_comb begin
    count_event = '0;
    for (int unsigned outcome = 0; outcome < NumOutcomes; outcome++) begin
      count_event[CntLookup + outcome] =
          res_valid_q && (res_family_q == FAM_IPV4) && (res_status_q == lkp_status_e'(outcome));
      count_event[CntLookup + NumOutcomes + outcome] =
          res_valid_q && (res_family_q == FAM_IPV6) && (res_status_q == lkp_status_e'(outcome));
    end
    for (int unsigned status = 0; status < NumStatuses; status++) begin
      count_event[CntCommand+status] = cpl_event_q && (cpl_status_q == cpl_status_e'(status));
    end
    count_event[CntStall] = |mem_stall_q;
  end

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    pys_lpm_regs_counter #(
      .Width(CounterW)
    ) u_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (count_event[c]),
      .value_o(count_value[c])
    );
  end

  // APB DECODE
  // A transfer is decoded in its setup cycle and answered from registers in the next one.
  // A transfer whose setup fell in reset gets one wait state instead.
  logic                   ready_q;
  logic                   error_q;
  logic [   RegDataW-1:0] rdata_q;
  logic                   prepare;
  logic                   write_take;
  logic                   aligned;
  logic                   hit_status;
  logic                   hit_version;
  logic                   hit_err_status;
  logic                   hit_irq_enable;
  logic                   hit_irq_status;
  logic                   hit_err_first;
  logic                   hit_err_last;
  logic                   hit_result_free;
  logic                   hit_result_low;
  logic                   hit_bank_free;
  logic                   hit_bank_low;
  logic [   BankIdxW-1:0] bank_index;
  logic [   RegAddrW-1:0] bank_free_rel;
  logic [   RegAddrW-1:0] bank_low_rel;
  logic [NumCounters-1:0] hit_counter_low;
  logic [NumCounters-1:0] hit_counter_high;
  logic [CounterIdxW-1:0] counter_index;
  logic                   mapped;
  logic                   writable;

  assign prepare = psel_i && !ready_q;
  assign aligned = (paddr_i[WordShift-1:0] == '0);

  assign hit_status = aligned && (paddr_i == StatusOffset);
  assign hit_version = aligned && (paddr_i == VersionOffset);
  assign hit_err_status = aligned && (paddr_i == ErrStatusOffset);
  assign hit_irq_enable = aligned && (paddr_i == IrqEnableOffset);
  assign hit_irq_status = aligned && (paddr_i == IrqStatusOffset);
  assign hit_err_first = aligned && (paddr_i == ErrFirstOffset);
  assign hit_err_last = aligned && (paddr_i == ErrLastOffset);
  assign hit_result_free = aligned && (paddr_i == ResultFreeOffset);
  assign hit_result_low = aligned && (paddr_i == ResultLowOffset);

  assign bank_free_rel = paddr_i - BankFreeOffset;
  assign bank_low_rel = paddr_i - BankLowOffset;
  assign hit_bank_free = aligned && (paddr_i >= BankFreeOffset)
                         && (bank_free_rel < RegAddrW'(NumStages << WordShift));
  assign hit_bank_low  = aligned && (paddr_i >= BankLowOffset)
                         && (bank_low_rel < RegAddrW'(NumStages << WordShift));
  assign bank_index    = hit_bank_low ? BankIdxW'(bank_low_rel >> WordShift)
                                      : BankIdxW'(bank_free_rel >> WordShift);

  always_comb begin
    counter_index = '0;
    for (int unsigned c = 0; c < NumCounters; c++) begin
      hit_counter_low[c]  = aligned && (paddr_i == CounterLowOffset[c]);
      hit_counter_high[c] = aligned && (paddr_i == CounterHighOffset[c]);
      if (hit_counter_low[c] || hit_counter_high[c]) begin
        counter_index = CounterIdxW'(c);
      end
    end
  end

  assign writable = hit_err_status || hit_irq_enable || hit_err_first || hit_err_last
                    || hit_result_low || hit_bank_low;
  assign mapped = writable || hit_status || hit_version || hit_irq_status || hit_result_free
                  || hit_bank_free || (|hit_counter_low) || (|hit_counter_high);

  assign write_take = ready_q && psel_i && penable_i && pwrite_i && !error_q;

  // WRITE DATA
  logic [RegDataW-1:0] write_mask;
  logic [RegDataW-1:0] write_ones;

  always_comb begin
    for (int unsigned b = 0; b < RegDataW / 8; b++) begin
      write_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign write_ones = pwdata_i & write_mask;

  // ERRORS AND INTERRUPT
  logic [NumErrors-1:0] err_status_q;
  logic [NumErrors-1:0] err_status_d;
  logic [NumErrors-1:0] irq_enable_q;
  logic [NumErrors-1:0] irq_enable_d;
  logic [NumErrors-1:0] err_event;
  logic [NumErrors-1:0] err_clear;
  logic [NumErrors-1:0] enable_write;
  logic                 irq_q;

  assign err_event[ErrNoMemory]  = cpl_event_q && (cpl_status_q == ST_NO_MEMORY);
  assign err_event[ErrMalformed] = cpl_event_q && (cpl_status_q == ST_MALFORMED);
  assign err_event[ErrEngine]    = engine_error_q;
  assign err_event[ErrAlloc]     = alloc_error_q;

  always_comb begin
    for (int unsigned e = 0; e < NumErrors; e++) begin
      err_clear[e]    = write_take && hit_err_status && write_ones[ErrStatusLsb[e]];
      enable_write[e] = pwdata_i[IrqEnableLsb[e]];
    end
  end

  // A new error wins over a clear in the same cycle, so no error is lost.
  assign err_status_d = (err_status_q & ~err_clear) | err_event;

  always_comb begin
    irq_enable_d = irq_enable_q;
    for (int unsigned e = 0; e < NumErrors; e++) begin
      if (write_take && hit_irq_enable && write_mask[IrqEnableLsb[e]]) begin
        irq_enable_d[e] = enable_write[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(err_status_d & irq_enable_d);
    end
  end

  // ERROR RECORDS
  logic             any_error;
  logic [KindW-1:0] event_kind;
  logic [ TagW-1:0] event_tag;
  logic             first_valid_q;
  logic [KindW-1:0] first_kind_q;
  logic [ TagW-1:0] first_tag_q;
  logic             last_valid_q;
  logic [KindW-1:0] last_kind_q;
  logic [ TagW-1:0] last_tag_q;
  logic             first_clear;
  logic             last_clear;

  // The lowest error index wins when several arrive together.
  always_comb begin
    event_kind = ErrFirstKindNone;
    for (int e = NumErrors - 1; e >= 0; e--) begin
      if (err_event[e]) begin
        event_kind = ErrKind[e];
      end
    end
  end

  assign any_error   = |err_event;
  assign event_tag   = (err_event[ErrNoMemory] || err_event[ErrMalformed]) ? cpl_tag_q : '0;
  assign first_clear = write_take && hit_err_first && write_ones[ErrFirstValidLsb];
  assign last_clear  = write_take && hit_err_last && write_ones[ErrLastValidLsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= ErrFirstValidReset;
      first_kind_q  <= ErrFirstKindReset;
      first_tag_q   <= ErrFirstTagReset;
      last_valid_q  <= ErrLastValidReset;
      last_kind_q   <= ErrLastKindReset;
      last_tag_q    <= ErrLastTagReset;
    end else begin
      if (any_error && (!first_valid_q || first_clear)) begin
        first_valid_q <= 1'b1;
        first_kind_q  <= event_kind;
        first_tag_q   <= event_tag;
      end else if (first_clear) begin
        first_valid_q <= 1'b0;
        first_kind_q  <= ErrFirstKindNone;
        first_tag_q   <= '0;
      end
      if (any_error) begin
        last_valid_q <= 1'b1;
        last_kind_q  <= event_kind;
        last_tag_q   <= event_tag;
      end else if (last_clear) begin
        last_valid_q <= 1'b0;
        last_kind_q  <= ErrFirstKindNone;
        last_tag_q   <= '0;
      end
    end
  end

  // LOW-WATER MARKS
  logic [NumStages-1:0][BankW-1:0] bank_low_q;
  logic [  ResultW-1:0]            result_low_q;
  logic [NumStages-1:0]            bank_rearm;
  logic                            result_rearm;

  always_comb begin
    for (int unsigned b = 0; b < NumStages; b++) begin
      bank_rearm[b] = write_take && hit_bank_low && (bank_index == BankIdxW'(b));
    end
  end

  assign result_rearm = write_take && hit_result_low;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_low_q   <= {NumStages{BankLowUnitsReset}};
      result_low_q <= ResultLowEntriesReset;
    end else begin
      for (int unsigned b = 0; b < NumStages; b++) begin
        if (bank_rearm[b] || (bank_free_q[b] < bank_low_q[b])) begin
          bank_low_q[b] <= bank_free_q[b];
        end
      end
      if (result_rearm || (result_free_q < result_low_q)) begin
        result_low_q <= result_free_q;
      end
    end
  end

  // READ DATA
  logic [   RegDataW-1:0]                   read_word;
  logic [   RegDataW-1:0]                   status_word;
  logic [   RegDataW-1:0]                   err_status_word;
  logic [   RegDataW-1:0]                   irq_enable_word;
  logic [   RegDataW-1:0]                   irq_status_word;
  logic [   RegDataW-1:0]                   err_first_word;
  logic [   RegDataW-1:0]                   err_last_word;
  logic [NumCounters-1:0][CounterHighW-1:0] snapshot_q;

  always_comb begin
    status_word                                                 = '0;
    status_word[StatusEngineBusyLsb]                            = engine_busy_q;
    status_word[StatusSweepDoneLsb]                             = sweep_done_q;
    status_word[StatusAllocIdleLsb]                             = alloc_idle_q;
    status_word[StatusCmdLevelLsb+:StatusCmdLevelWidth]         = cmd_level_q;
    status_word[StatusCplLevelLsb+:StatusCplLevelWidth]         = cpl_level_q;
    status_word[StatusReclaimLevelLsb+:StatusReclaimLevelWidth] = reclaim_level_q;

    err_status_word                                             = '0;
    irq_enable_word                                             = '0;
    irq_status_word                                             = '0;
    for (int unsigned e = 0; e < NumErrors; e++) begin
      err_status_word[ErrStatusLsb[e]] = err_status_q[e];
      irq_enable_word[IrqEnableLsb[e]] = irq_enable_q[e];
      irq_status_word[IrqStatusLsb[e]] = err_status_q[e] && irq_enable_q[e];
    end

    err_first_word                                     = '0;
    err_first_word[ErrFirstValidLsb]                   = first_valid_q;
    err_first_word[ErrFirstKindLsb+:ErrFirstKindWidth] = first_kind_q;
    err_first_word[ErrFirstTagLsb+:ErrFirstTagWidth]   = first_tag_q;

    err_last_word                                      = '0;
    err_last_word[ErrLastValidLsb]                     = last_valid_q;
    err_last_word[ErrLastKindLsb+:ErrLastKindWidth]    = last_kind_q;
    err_last_word[ErrLastTagLsb+:ErrLastTagWidth]      = last_tag_q;
  end

  always_comb begin
    read_word = '0;
    if (hit_status) begin
      read_word = status_word;
    end
    if (hit_version) begin
      read_word[VersionValueLsb+:VersionValueWidth] = version_q;
    end
    if (hit_err_status) begin
      read_word = err_status_word;
    end
    if (hit_irq_enable) begin
      read_word = irq_enable_word;
    end
    if (hit_irq_status) begin
      read_word = irq_status_word;
    end
    if (hit_err_first) begin
      read_word = err_first_word;
    end
    if (hit_err_last) begin
      read_word = err_last_word;
    end
    if (hit_bank_free) begin
      read_word[BankFreeUnitsLsb+:BankW] = bank_free_q[bank_index];
    end
    if (hit_bank_low) begin
      read_word[BankLowUnitsLsb+:BankW] = bank_low_q[bank_index];
    end
    if (hit_result_free) begin
      read_word[ResultFreeEntriesLsb+:ResultW] = result_free_q;
    end
    if (hit_result_low) begin
      read_word[ResultLowEntriesLsb+:ResultW] = result_low_q;
    end
    if (|hit_counter_low) begin
      read_word = count_value[counter_index][RegDataW-1:0];
    end
    if (|hit_counter_high) begin
      read_word[CntLkpIpv4MissHiValueLsb+:CounterHighW] = snapshot_q[counter_index];
    end
  end

  // APB RESPONSE
  // A low counter word read latches the high bits of the same counter from the same cycle, and
  // its high word returns them, so a counter that carries between the two reads stays consistent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      error_q    <= 1'b0;
      rdata_q    <= '0;
      snapshot_q <= '0;
    end else begin
      ready_q <= prepare;
      if (prepare) begin
        error_q <= !mapped || (pwrite_i && !writable);
        rdata_q <= (mapped && !pwrite_i) ? read_word : '0;
        if (!pwrite_i && (|hit_counter_low)) begin
          snapshot_q[counter_index] <= count_value[counter_index][CounterW-1:RegDataW];
        end
      end
    end
  end

  assign prdata_o  = rdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = ready_q && error_q;
  assign irq_o     = irq_q;

  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // ASSERTIONS
  // An access phase follows a setup phase, or an access phase that was not ready.
  `PYS_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i, clk_i, rst_ni)
  `PYS_ASSERT(apb_setup_first_a, psel_i && penable_i |-> $past(psel_i && !penable_i) || $past
                                 (psel_i && penable_i && !pready_o), clk_i, rst_ni)
  `PYS_ASSERT(apb_request_held_a, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(apb_select_known_a, psel_i, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(apb_enable_known_a, psel_i ? penable_i : 1'b0, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(apb_request_known_a, psel_i ? {pwrite_i, paddr_i} : '0, clk_i, rst_ni)
  `PYS_ASSERT(ready_in_access_a, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `PYS_ASSERT(error_with_ready_a, pslverr_o |-> pready_o, clk_i, rst_ni)
  `PYS_ASSERT(error_read_zero_a, pslverr_o |-> (prdata_o == '0), clk_i, rst_ni)

  `PYS_ASSERT(res_status_legal_a,
              res_valid_i |-> (res_status_i inside {LKP_MISS, LKP_DEFAULT, LKP_HIT}), clk_i, rst_ni)
  `PYS_ASSERT(cpl_status_legal_a, cpl_event_i |-> (cpl_status_i <= ST_INTERNAL), clk_i, rst_ni)
  `PYS_ASSERT(result_free_bound_a, result_free_entries_i <= ResultW'(ResultEntries), clk_i, rst_ni)
  for (genvar b = 0; b < NumStages; b++) begin : gen_bank_bound
    `PYS_ASSERT(bank_free_bound_a, bank_free_units_i[b] <= BankW'(BankUnits), clk_i, rst_ni)
  end
  `PYS_ASSERT(irq_follows_errors_a, irq_o == |(err_status_q & irq_enable_q), clk_i, rst_ni)
  `PYS_ASSERT(sticky_error_a, |(err_status_q & ~$past(err_status_q)) |-> $past(|err_event), clk_i,
              rst_ni)
  `PYS_ASSERT_KNOWN(event_known_a, {res_valid_i, cpl_event_i, mem_stall_i, engine_error_i,
                                    alloc_error_i}, clk_i, rst_ni)
  `PYS_ASSERT_KNOWN(outputs_known_a, {pready_o, pslverr_o, irq_o}, clk_i, rst_ni)
  `PYS_COVER(snapshot_read_c, ready_q && !pwrite_i && (|hit_counter_high), clk_i, rst_ni)
  `PYS_COVER(error_meets_clear_c, |(err_event & err_clear), clk_i, rst_ni)

endmodule
