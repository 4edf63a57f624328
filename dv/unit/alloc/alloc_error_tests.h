// INTERNAL ERRORS
// Included by alloc_tb.cpp after its testbench, which it uses as is.

static void allow_internal_error(Bench& tb, bool allowed) {
  svSetScope(g_alloc_scope);
  pys_lpm_alloc_allow_error(allowed);
  tb.error_expected = allowed;
}

// Offers a free that the allocator must drop. Only error_o may change, and only
// the given number of update port accesses may be made.
static void bad_free(Bench& tb, const char* what, const FreeReq& request, unsigned pulses, unsigned accesses) {
  g_test = std::string("internal_errors: ") + what;
  std::vector<unsigned> free_before(kMems);
  for (unsigned m = 0; m < kMems; m++) {
    free_before[m] = tb.dut_free(m);
  }
  unsigned pulses_before = tb.error_pulses;
  uint64_t accesses_before = tb.bus_accesses;

  allow_internal_error(tb, true);
  FreeReq f = request;
  f.unchecked = true;
  tb.free_queue.push_back(f);
  tb.drain();
  tb.run(8);
  allow_internal_error(tb, false);

  if (tb.error_pulses - pulses_before != pulses) {
    fail("error_o was raised in %u cycles, expected %u", tb.error_pulses - pulses_before, pulses);
  }
  if (tb.bus_accesses - accesses_before != accesses) {
    fail("%" PRIu64 " update port accesses, expected %u", tb.bus_accesses - accesses_before, accesses);
  }
  for (unsigned m = 0; m < kMems; m++) {
    if (tb.dut_free(m) != free_before[m]) {
      fail("free count of memory %u moved from %u to %u", m, free_before[m], tb.dut_free(m));
    }
  }
  tb.audit(what);
}

static FreeReq make_free(unsigned mem, unsigned stage, unsigned addr, unsigned size, bool deferred) {
  FreeReq f;
  f.mem = mem;
  f.stage = stage;
  f.addr = addr;
  f.size = size;
  f.deferred = deferred;
  return f;
}

static void test_internal_errors(Bench& tb) {
  g_test = "internal_errors";
  tb.drain();
  tb.audit("before internal errors");

  // Frees outside their memory
  bad_free(tb, "bank above stage 19", make_free(kMemBank, 20, 0, 4, false), 1, 0);
  bad_free(tb, "deferred free of bank 31", make_free(kMemBank, 31, 64, 16, true), 1, 0);
  bad_free(tb, "bank free past the last unit", make_free(kMemBank, 3, kBankUnits - 2, 4, false), 1, 0);
  bad_free(tb, "result free at an odd entry", make_free(kMemResult, 0, 5, 2, false), 1, 0);
  bad_free(tb, "result free past the last entry", make_free(kMemResult, 0, 2 * kResultPairs - 2, 4, true), 1, 0);
  bad_free(tb, "memory code 3", make_free(3, 0, 0, 4, false), 1, 0);

  // Legal frees that are ignored without an error
  bad_free(tb, "size zero in bank 25", make_free(kMemBank, 25, 0, 0, false), 0, 0);
  bad_free(tb, "root table free", make_free(kMemRoot, 0, 7, 1, true), 0, 0);

  // Second frees in a bank. A is a block of four at a, cut into single units.
  g_test = "internal_errors: bank setup";
  const unsigned bank = 9;
  AllocRsp whole = tb.alloc(kMemBank, bank, bank, 0, 4);
  if (!whole.ok || whole.stage != bank || whole.addr % 4 != 0) {
    fail("setup expected an aligned block of four in bank %u, got %u/%u/%u", bank, whole.ok, whole.stage, whole.addr);
    return;
  }
  unsigned a = whole.addr;

  // a+3 is pushed alone, because a+2 is live, so its own head bit catches the second free
  tb.free_range(bank, a + 3, 1, false);
  bad_free(tb, "second free of a listed block", make_free(kMemBank, bank, a + 3, 1, false), 1, 0);

  // a+2 merges with a+3, so a+3 now lies inside a free block of order 1 that its buddy heads
  tb.free_range(bank, a + 2, 1, false);
  bad_free(tb, "second free inside a merged block", make_free(kMemBank, bank, a + 3, 1, false), 1, 1);
  bad_free(tb, "second free at the start of a merged block", make_free(kMemBank, bank, a + 2, 1, true), 1, 0);

  g_test = "internal_errors: bank cleanup";
  tb.free_range(bank, a, 2, false);
  tb.audit("after bank second frees");

  // Second free in the result memory, on pairs p and p+1
  g_test = "internal_errors: result setup";
  AllocRsp pairs = tb.alloc(kMemResult, 0, 0, 0, 4);
  if (!pairs.ok || pairs.addr % 4 != 0) {
    fail("setup expected an aligned array of four entries, got %u/%u", pairs.ok, pairs.addr);
    return;
  }
  unsigned p = pairs.addr / 2;
  tb.free_range(kResult, p + 1, 1, false);
  bad_free(tb, "second free of a result pair", make_free(kMemResult, 0, 2 * (p + 1), 2, true), 1, 0);

  g_test = "internal_errors: result cleanup";
  tb.free_range(kResult, p, 1, false);
  tb.audit("after result second free");
}

// A free whose reservation is larger than its bank's count. The free is
// performed, the count stops at zero and error_o rises once.
static void test_reservation_underflow(Bench& tb) {
  g_test = "internal_errors: reservation below zero";
  const unsigned bank = 15;
  AllocRsp block = tb.request(bank_request(bank, bank, bank, kPlaceEarly, 8, 100, true));
  if (!block.ok || block.stage != bank) {
    fail("setup expected a block of eight in bank %u, got %u/%u", bank, block.ok, block.stage);
    return;
  }
  unsigned pulses_before = tb.error_pulses;
  unsigned underflows_before = tb.underflows;
  allow_internal_error(tb, true);
  FreeReq f = make_free(kMemBank, bank, block.addr, 8, true);
  f.resv = 500;
  tb.free_queue.push_back(f);
  tb.drain();
  tb.run(8);
  allow_internal_error(tb, false);
  tb.remove_live(bank, block.addr, 8);
  if (tb.error_pulses - pulses_before != 1 || tb.underflows - underflows_before != 1) {
    fail("error_o was raised in %u cycles for %u underflows, expected one", tb.error_pulses - pulses_before,
         tb.underflows - underflows_before);
  }
  tb.audit("after a reservation below zero");
}
