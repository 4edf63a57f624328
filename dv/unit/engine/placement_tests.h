#pragma once

// PLACEMENT
// Leaves free only keep units of a bank, aligned to keep, so that the bank holds small arrays but
// has no usable headroom and admits nothing that is not covered
static void squeeze(Bench& bench, int stage, uint32_t keep) {
  int64_t start = -1;
  for (const auto& run : bench.alloc.runs[stage]) {
    uint64_t aligned = (uint64_t(run.first) + keep - 1) / keep * keep;
    if (aligned + keep <= uint64_t(run.first) + run.second) {
      start = int64_t(aligned);
      break;
    }
  }
  occupy(bench, stage);
  if (start >= 0) bench.alloc.release(stage, uint32_t(start), keep);
}

static const RequestLog* find_request(Bench& bench, int command, const std::function<bool(const RequestLog&)>& match, size_t* at = nullptr) {
  for (size_t k = at ? *at : 0; k < bench.requests.size(); k++) {
    const RequestLog& request = bench.requests[k];
    if (request.command != command || request.mem != kMemBank || !match(request)) continue;
    if (at) *at = k + 1;
    return &request;
  }
  return nullptr;
}

static std::string request_text(const RequestLog& request) {
  char text[160];
  std::snprintf(text, sizeof text, "stages %d to %d pref %d mask %05x policy %d size %u resv %u covered %d -> stage %d admitted %d",
                request.place.stage_lo, request.place.stage_hi, request.place.stage_pref, request.place.mask, request.place.policy, request.size,
                request.place.resv, int(request.place.covered), request.stage, int(request.admitted));
  return text;
}

static void print_requests(Bench& bench, int command) {
  for (const RequestLog& request : bench.requests)
    if (request.command == command && request.mem == kMemBank) std::printf("  request %s\n", request_text(request).c_str());
}

static bool immediate_free_of(Bench& bench, int command, int stage, uint32_t size, uint32_t resv) {
  for (const FreeLog& free : bench.frees) {
    if (free.command == command && !free.deferred && free.mem == kMemBank && free.stage == stage && free.size == size && free.resv == resv) return true;
  }
  return false;
}

static bool expect_no_reservation(Bench& bench) {
  if (!bench.settle()) return false;
  for (int stage = 0; stage < kStages; stage++) {
    if (bench.alloc.reserved[stage] != 0) {
      bench.fail("stage %d still reserves %lld units with every table empty", stage, (long long)bench.alloc.reserved[stage]);
      return false;
    }
  }
  return true;
}

// An IPv6 split puts a chain of lists below a level-0 node in bank 0. Banks 1 and 2 can hold the
// level-1 list but have no spare, so its first request is granted there without admission. The
// block goes back at once and the list is asked for again over the level's whole range.
static bool test_first_array_retry(Bench& bench) {
  random_load(bench, 0.3);
  for (int stage = 1; stage <= 2; stage++) bench.alloc.fill(stage, 1024);
  if (!expect(bench, v6(1, 80, "2001:db8::", 32, 1), kInserted)) return false;
  if (!expect(bench, v6(1, 80, "2001:db9::", 32, 2), kInserted)) return false;
  int command = bench.records.back().index;
  print_requests(bench, command);

  const RequestLog* root = find_request(bench, command, [](const RequestLog& r) { return r.place.stage_lo == 0; });
  if (!root || root->place.resv != kRootListResv || root->place.policy != kPlaceEarly || root->stage != 0) {
    bench.fail("the standalone level-0 list was not asked for early in bank 0 with a reservation of %d units", kRootListResv);
    return false;
  }
  size_t at = 0;
  const RequestLog* first = find_request(
      bench, command, [](const RequestLog& r) { return r.place.stage_lo == 1 && r.place.policy == kPlaceEarly; }, &at);
  if (!first || first->place.stage_hi != 2 || first->place.stage_pref != 1 || first->place.resv != first->size || first->admitted ||
      first->stage < 1 || first->stage > 2) {
    bench.fail("the level-1 list was not first asked for in stages 1 to 2, reserving its size, and granted without admission");
    return false;
  }
  const RequestLog* room = find_request(bench, command, [](const RequestLog&) { return true; }, &at);
  if (!room || room->place.policy != kPlaceRoom || room->place.stage_lo != 1 || room->place.stage_hi != 5 || room->place.resv != room->size ||
      !room->admitted || room->stage < 3) {
    bench.fail("the level-1 list was not asked for again with PLACE_ROOM over stages 1 to 5 and placed in an admitting bank");
    return false;
  }
  if (!immediate_free_of(bench, command, first->stage, first->size, first->place.resv)) {
    bench.fail("the unadmitted block in stage %d was not given back at once with its reservation", first->stage);
    return false;
  }
  if (!expect_lookup(bench, 1, 80, parse_v6("2001:db9::1"), 2, 32, 2)) return false;
  if (!expect_lookup(bench, 1, 80, parse_v6("2001:db8::1"), 2, 32, 1)) return false;
  if (!delete_all(bench, 1, 80)) return false;
  return expect_no_reservation(bench);
}

// An IPv4 leaf array is copied in its own bank, which can hold the copy but admits nothing. The
// grant goes back and the leaf group moves. When no other bank of the window can hold the group, the
// copy is made in its own bank after all, asked for as covered.
static bool test_unadmitted_move(Bench& bench) {
  random_load(bench, 0.3);
  if (!expect(bench, v4(1, 81, "10.0.0.0", 8, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 81, "10.2.3.0", 24, 2), kInserted)) return false;
  if (!bench.settle()) return false;
  int leaf = first_array_stage(bench, 0, 81, kCodeLeaf);
  if (leaf < 1) {
    bench.fail("the set-up did not place the leaf array");
    return false;
  }
  squeeze(bench, leaf, 256);
  if (!expect(bench, v4(1, 81, "12.5.0.0", 16, 3), kInserted)) return false;
  int command = bench.records.back().index;
  print_requests(bench, command);
  size_t at = 0;
  const RequestLog* copy = find_request(
      bench, command, [leaf](const RequestLog& r) { return r.place.stage_lo == leaf && r.place.stage_hi == leaf; }, &at);
  if (!copy || copy->place.covered || copy->admitted || copy->stage != leaf) {
    bench.fail("the leaf array copy was not granted in its own bank %d without admission", leaf);
    return false;
  }
  const RequestLog* move = find_request(bench, command, [](const RequestLog&) { return true; }, &at);
  if (!move || move->place.policy != kPlaceRoom || !((move->place.mask >> leaf) & 1) || move->stage == leaf) {
    bench.fail("the leaf group did not move with PLACE_ROOM and its own bank %d masked", leaf);
    return false;
  }
  if (!immediate_free_of(bench, command, leaf, copy->size, 0)) {
    bench.fail("the unadmitted copy in stage %d was not given back at once", leaf);
    return false;
  }
  int moved = first_array_stage(bench, 0, 81, kCodeLeaf);
  std::printf("leaf array moved from bank %d to bank %d\n", leaf, moved);
  if (moved == leaf) {
    bench.fail("the leaf group stayed in bank %d, which did not admit its copy", leaf);
    return false;
  }
  if (!expect_lookup(bench, 0, 81, parse_v4("12.5.1.1"), 2, 16, 3)) return false;
  if (!expect_lookup(bench, 0, 81, parse_v4("10.2.3.4"), 2, 24, 2)) return false;

  // Every other bank after the node is full, so the copy stays in the squeezed bank
  vacate(bench, leaf);
  squeeze(bench, moved, 256);
  for (int stage = 1; stage < kStages; stage++)
    if (stage != moved) occupy(bench, stage);
  if (!expect(bench, v4(1, 81, "14.6.0.0", 16, 4), kInserted)) return false;
  command = bench.records.back().index;
  print_requests(bench, command);
  const RequestLog* own = nullptr;
  for (const RequestLog& request : bench.requests) {
    if (request.command == command && request.mem == kMemBank && request.place.stage_lo == moved && request.place.stage_hi == moved &&
        request.place.covered && request.stage == moved)
      own = &request;
  }
  if (!own) {
    bench.fail("the leaf array copy was not made in its own bank %d as a covered request", moved);
    return false;
  }
  if (!expect_lookup(bench, 0, 81, parse_v4("14.6.1.1"), 2, 16, 4)) return false;
  for (int stage = 1; stage < kStages; stage++) vacate(bench, stage);
  if (!delete_all(bench, 0, 81)) return false;
  return expect_no_reservation(bench);
}

// IPv6 tables with level-0 lists, list and bitmap arrays, conversions and removals. The bench checks
// that every free carries its allocation's share of the reservation, and here that the reservations
// of every bank return to zero.
static bool test_frees_resv(Bench& bench) {
  random_load(bench, 0.3);
  char text[64];
  for (int k = 0; k < 20; k++) {
    std::snprintf(text, sizeof text, "2001:db8:%x::", k * 7);
    if (!expect(bench, v6(1, 82, text, 48, uint32_t(100 + k)), kInserted)) return false;
  }
  for (int k = 0; k < 6; k++) {
    std::snprintf(text, sizeof text, "2001:db8:1c:%x::", k);
    if (!expect(bench, v6(1, 82, text, 64, uint32_t(200 + k)), kInserted)) return false;
  }
  if (!expect(bench, v4(1, 82, "10.1.0.0", 16, 1), kInserted)) return false;
  if (!expect(bench, v4(1, 82, "10.2.0.0", 16, 2), kInserted)) return false;
  if (!bench.settle()) return false;
  int reserved = 0;
  for (int stage = 0; stage < kStages; stage++) reserved += int(bench.alloc.reserved[stage]);
  std::printf("%d units reserved with both tables loaded\n", reserved);
  if (!delete_all(bench, 1, 82)) return false;
  if (!delete_all(bench, 0, 82)) return false;
  bool level0 = false;
  bool array = false;
  for (const FreeLog& free : bench.frees) {
    level0 |= free.deferred && free.resv == uint32_t(kRootListResv) && free.size == 4;
    array |= free.deferred && free.resv != 0 && free.resv == free.size;
  }
  if (!level0 || !array) {
    bench.fail("no free of a level-0 list (%d) or of an IPv6 node array (%d) carried its reservation", int(level0), int(array));
    return false;
  }
  return expect_no_reservation(bench);
}

// A split below a level-0 list whose banks are both full needs its internal group and its leaf group
// moved in one command
static bool test_split_both_move(Bench& bench) {
  random_load(bench, 0.3);
  for (const char* prefix : {"10.1.0.0", "10.2.0.0", "11.1.0.0", "12.1.0.0", "13.1.0.0"}) {
    if (!expect(bench, v4(1, 83, prefix, 16, 1), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  int leaf = first_array_stage(bench, 0, 83, kCodeLeaf);
  int internal = first_array_stage(bench, 0, 83, kCodeList);
  if (leaf < 1 || internal < 1 || leaf == internal) {
    bench.fail("the set-up did not place the arrays as intended");
    return false;
  }
  occupy(bench, leaf);
  occupy(bench, internal);
  if (!expect(bench, v4(1, 83, "12.2.0.0", 16, 122), kInserted)) return false;
  if (!expect_lookup(bench, 0, 83, parse_v4("12.2.3.4"), 2, 16, 122)) return false;
  if (!expect_lookup(bench, 0, 83, parse_v4("12.1.3.4"), 2, 16, 1)) return false;
  int moved_leaf = first_array_stage(bench, 0, 83, kCodeLeaf);
  int moved_internal = first_array_stage(bench, 0, 83, kCodeList);
  std::printf("leaf group moved from bank %d to %d, internal group from bank %d to %d\n", leaf, moved_leaf, internal, moved_internal);
  if (moved_leaf == leaf || moved_internal == internal) {
    bench.fail("a group stayed in its full bank");
    return false;
  }
  vacate(bench, leaf);
  vacate(bench, internal);
  if (!delete_all(bench, 0, 83)) return false;
  return expect_no_reservation(bench);
}
