// INTERNAL ERRORS
// Included by engine_tb.cpp after its helpers. Needs +internal_error_allowed, which main adds for this test.

static const int kErrorVrf = 77;

// Runs one command with the fault in place and expects exactly one error_o pulse and the given status
static bool expect_internal_error(Bench& bench, const Command& command, int status, const char* what) {
  unsigned before = bench.error_pulses;
  bool audit_each_command = bench.audit_each_command;
  bench.audit_each_command = false;  // the table is corrupt on purpose until the command ends
  bench.error_expected = true;
  bench.expect_override = status;
  bool ok = expect(bench, command, status);
  bench.expect_override = -1;
  bench.audit_each_command = audit_each_command;
  for (int step = 0; step < 4; step++) bench.tick();
  bench.error_expected = false;
  bench.poke = nullptr;
  if (!ok) return false;
  if (bench.error_pulses - before != 1) {
    bench.fail("%s: error_o raised in %u cycles, expected one", what, bench.error_pulses - before);
    return false;
  }
  const CommandRecord& record = bench.records.back();
  if (status == kInternal && record.allocation_requests) {
    bench.fail("%s: the abandoned command made %d allocation requests", what, record.allocation_requests);
    return false;
  }
  return true;
}

// Drives one stray input while the engine is idle and expects exactly one error_o pulse
static bool stray_while_idle(Bench& bench, const std::function<void(Vpys_lpm_upd_engine&)>& fault, const char* what) {
  if (!bench.settle()) return false;
  unsigned before = bench.error_pulses;
  bool sent = false;
  bench.error_expected = true;
  bench.poke = [&](Vpys_lpm_upd_engine& top) {
    if (!sent) fault(top);
    sent = true;
  };
  for (int step = 0; step < 6; step++) bench.tick();
  bench.poke = nullptr;
  bench.error_expected = false;
  if (bench.error_pulses - before != 1) {
    bench.fail("%s: error_o raised in %u cycles, expected one", what, bench.error_pulses - before);
    return false;
  }
  return true;
}

// Root pointer 0 of the IPv4 table of kErrorVrf, as code, stage and unit
struct RootPointer {
  int code;
  int stage;
  uint32_t addr;
};

static RootPointer root_pointer(Bench& bench) {
  u128 entry = bench.memory.root_read(kErrorVrf);
  return {int(entry >> 41) & 3, int(entry >> 36) & 31, uint32_t(entry >> 21) & 0x7fff};
}

static void set_field(uint64_t& unit, int low, int width, uint64_t value) {
  uint64_t mask = ((uint64_t(1) << width) - 1) << low;
  unit = (unit & ~mask) | ((value << low) & mask);
}

static bool test_internal_errors(Bench& bench) {
  random_load(bench, 0.3);
  const int index = kErrorVrf;  // IPv4, so the family bit of the root index is clear

  // A standalone leaf under root pointer 0
  if (!expect(bench, v4(1, kErrorVrf, "10.1.0.0", 16, 11), kInserted)) return false;
  if (!bench.settle()) return false;
  RootPointer leaf = root_pointer(bench);
  if (leaf.code != 1) {
    bench.fail("setup expected a standalone leaf under root pointer 0, found code %d", leaf.code);
    return false;
  }

  // Leaf pointer to stage 25
  u128 saved_root = bench.memory.root[index];
  bench.memory.root[index] = (saved_root & ~(u128(31) << 36)) | (u128(25) << 36);
  if (!expect_internal_error(bench, v4(1, kErrorVrf, "10.2.0.0", 16, 12), kInternal, "leaf pointer to stage 25")) return false;
  bench.memory.root[index] = saved_root;

  // Stored IPv4 leaf of length 40
  uint64_t saved_unit = bench.memory.bank[leaf.stage][leaf.addr];
  set_field(bench.memory.bank[leaf.stage][leaf.addr], 26, 6, 40);
  if (!expect_internal_error(bench, v4(1, kErrorVrf, "10.2.0.0", 16, 12), kInternal, "leaf of length 40")) return false;
  bench.memory.bank[leaf.stage][leaf.addr] = saved_unit;
  if (!bench.settle()) return false;

  // A split turns the leaf into a chain of list nodes
  if (!expect(bench, v4(1, kErrorVrf, "10.2.0.0", 16, 12), kInserted)) return false;
  if (!bench.settle()) return false;
  RootPointer node = root_pointer(bench);
  if (node.code != 2) {
    bench.fail("setup expected a list node under root pointer 0, found code %d", node.code);
    return false;
  }

  // List node with every entry cleared (bits 68 to 243 of its four units)
  uint64_t saved_node[4];
  for (int k = 0; k < 4; k++) saved_node[k] = bench.memory.bank[node.stage][node.addr + k];
  set_field(bench.memory.bank[node.stage][node.addr + 1], 4, 60, 0);
  bench.memory.bank[node.stage][node.addr + 2] = 0;
  set_field(bench.memory.bank[node.stage][node.addr + 3], 0, 52, 0);
  if (!expect_internal_error(bench, v4(1, kErrorVrf, "10.3.0.0", 16, 13), kInternal, "list node with no entries")) return false;
  for (int k = 0; k < 4; k++) bench.memory.bank[node.stage][node.addr + k] = saved_node[k];
  if (!bench.settle()) return false;

  // Allocation answer while the request is held and not taken. The answer names stage 0
  // unit 0, which the bench reports if the engine builds there.
  bool sent = false;
  bench.poke = [&sent](Vpys_lpm_upd_engine& top) {
    if (!sent && top.alloc_valid_o) {
      top.alloc_ready_i = 0;
      top.alloc_rsp_valid_i = 1;
      top.alloc_rsp_i = 1u << 24;
      sent = true;
    }
  };
  if (!expect_internal_error(bench, v4(1, kErrorVrf, "10.3.0.0", 16, 13), kInserted, "allocation answer before the take")) return false;
  if (!sent) {
    bench.fail("the insert of 10.3.0.0/16 made no allocation request, so no stray answer was sent");
    return false;
  }

  // Copy done while the engine is idle, then an insert that must copy and fence
  if (!stray_while_idle(bench, [](Vpys_lpm_upd_engine& top) { top.copy_done_i = 1; }, "copy done while idle")) return false;
  if (!expect(bench, v4(1, kErrorVrf, "10.4.0.0", 16, 14), kInserted)) return false;
  if (bench.records.back().copies.empty()) {
    bench.fail("the insert of 10.4.0.0/16 requested no copy, so the fence after a stray done was not exercised");
    return false;
  }

  // Allocation answer while the engine is idle, then a delete
  if (!stray_while_idle(bench, [](Vpys_lpm_upd_engine& top) {
        top.alloc_rsp_valid_i = 1;
        top.alloc_rsp_i = 1u << 24;
      }, "allocation answer while idle")) {
    return false;
  }
  if (!expect(bench, v4(2, kErrorVrf, "10.4.0.0", 16), kDeleted)) return false;

  return delete_all(bench, 0, kErrorVrf) && expect_empty(bench);
}
