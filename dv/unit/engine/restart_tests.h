#pragma once

// RESTARTS AND CONVERSION MOVES
// Leaves count free runs of size units in a bank, each aligned to its size and apart from the next
static void keep_runs(Bench& bench, int stage, uint32_t size, int count) {
  std::vector<uint32_t> starts;
  for (const auto& run : bench.alloc.runs[stage]) {
    uint64_t at = (uint64_t(run.first) + size - 1) / size * size;
    while (int(starts.size()) < count && at + size <= uint64_t(run.first) + run.second) {
      starts.push_back(uint32_t(at));
      at += 2 * size;
    }
  }
  occupy(bench, stage);
  for (uint32_t start : starts) bench.alloc.release(stage, start, size);
}

static std::set<int> leaf_array_stages(Bench& bench, int family, int vrf) {
  TrieDecoder decoder(bench.memory);
  decoder.decode(family, vrf);
  std::set<int> stages;
  for (const Block& block : decoder.blocks) {
    if (block.memory != kMemResultIndex && block.what.find("leaf array") != std::string::npos) stages.insert(block.memory);
  }
  return stages;
}

// Index of the last bank request of a command that matches, or -1
static int last_request(Bench& bench, int command, const std::function<bool(const RequestLog&)>& match) {
  int found = -1;
  for (size_t k = 0; k < bench.requests.size(); k++) {
    const RequestLog& request = bench.requests[k];
    if (request.command == command && request.mem == kMemBank && match(request)) found = int(k);
  }
  return found;
}

static void vacate_all(Bench& bench) {
  for (int stage = 1; stage < kStages; stage++) vacate(bench, stage);
}

// Review case F6. A level-0 bitmap node holds 17 leaves and a list in quarter 0, four leaves and a
// list in quarters 1 and 2, and four leaves in quarter 3. Both of its banks are full, bank x keeps
// one free run of 32 units and bank y two runs of 8, and every other bank is full. A split in the
// middle of quarter 0 moves both groups. The internal group (8, 4 and 4 units) takes bank x first,
// which then cannot hold the leaf group's three other arrays, so the leaf group's refusal must lead
// the restart. The leaf group (16 and three times 4 units) then fills bank x and the internal group
// goes to bank y.
static bool test_move_lead_restart(Bench& bench) {
  random_load(bench, 0.3);
  char text[32];
  auto add = [&](int octet, int second, uint32_t next_hop) {
    std::snprintf(text, sizeof text, "%d.%d.0.0", octet, second);
    return expect(bench, v4(1, 84, text, 16, next_hop), kInserted);
  };
  std::vector<int> leaves;
  for (int octet = 10; octet <= 26; octet++) leaves.push_back(octet);
  for (int octet : {33, 34, 35, 36, 65, 66, 67, 68, 100, 101, 102, 103}) leaves.push_back(octet);
  for (int octet : leaves) {
    if (!add(octet, 0, uint32_t(octet))) return false;
  }
  for (int octet : {30, 40, 70}) {
    if (!add(octet, 1, uint32_t(1000 + octet)) || !add(octet, 2, uint32_t(2000 + octet))) return false;
  }
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 0, 84, kCodeList);
  int leaf = first_array_stage(bench, 0, 84, kCodeLeaf);
  std::vector<int> open;
  for (int stage = 1; stage < kStages && open.size() < 2; stage++) {
    if (stage != internal && stage != leaf) open.push_back(stage);
  }
  if (internal < 1 || leaf < 1 || open.size() < 2) {
    bench.fail("the set-up did not place the node's groups as intended");
    return false;
  }
  int x = open[0];
  int y = open[1];
  std::printf("node arrays in bank %d, leaf arrays in bank %d, banks %d and %d left open\n", internal, leaf, x, y);
  for (int stage = 1; stage < kStages; stage++) {
    if (stage != x && stage != y) occupy(bench, stage);
  }
  keep_runs(bench, x, 32, 1);
  keep_runs(bench, y, 8, 2);

  if (!expect(bench, v4(1, 84, "18.1.0.0", 16, 181), kInserted)) return false;
  int command = bench.records.back().index;
  print_requests(bench, command);
  if (!expect_lookup(bench, 0, 84, parse_v4("18.1.2.3"), 2, 16, 181)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("18.0.2.3"), 2, 16, 18)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("30.2.3.4"), 2, 16, 2030)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("40.1.3.4"), 2, 16, 1040)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("70.2.3.4"), 2, 16, 2070)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("103.0.1.1"), 2, 16, 103)) return false;
  if (!expect_lookup(bench, 0, 84, parse_v4("34.0.1.1"), 2, 16, 34)) return false;
  int moved_leaf = first_array_stage(bench, 0, 84, kCodeLeaf);
  int moved_internal = first_array_stage(bench, 0, 84, kCodeList);
  std::printf("leaf group moved to bank %d, internal group to bank %d\n", moved_leaf, moved_internal);
  if (moved_leaf != x || moved_internal != y) {
    bench.fail("the groups ended in banks %d and %d, expected the leaf group in %d and the internal group in %d", moved_leaf, moved_internal,
               x, y);
    return false;
  }
  int leaf_room = last_request(bench, command, [](const RequestLog& r) { return r.place.policy == kPlaceRoom && r.size == 16; });
  int internal_room = last_request(bench, command, [](const RequestLog& r) { return r.place.policy == kPlaceRoom && r.size == 8; });
  if (leaf_room < 0 || internal_room < 0 || leaf_room > internal_room) {
    bench.fail("the last attempt did not ask for the leaf group's refused array before the internal group's");
    return false;
  }
  vacate_all(bench);
  if (!delete_all(bench, 0, 84)) return false;
  return expect_no_reservation(bench);
}

// An IPv6 level-0 list P holds three lists, the middle one full. Its conversion gets P's new bitmap
// array in P's internal bank, which keeps 16 free units, and then P's list array, which loses the
// list, is refused there. The command gives back its blocks and P's internal group moves to the
// one bank of its window with room for both arrays.
static bool test_convert_removal_move(Bench& bench) {
  random_load(bench, 0.3);
  char text[32];
  for (int group : {0x20, 0x40}) {
    for (int second = 1; second <= 2; second++) {
      std::snprintf(text, sizeof text, "%x%02x::", group, second);
      if (!expect(bench, v6(1, 85, text, 16, uint32_t(group * 256 + second)), kInserted)) return false;
    }
  }
  for (int second = 1; second <= 16; second++) {
    std::snprintf(text, sizeof text, "30%02x::", second);
    if (!expect(bench, v6(1, 85, text, 16, uint32_t(0x3000 + second)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  int internal = first_array_stage(bench, 1, 85, kCodeList);
  int x = internal == 1 ? 2 : 1;
  if (internal < 1 || internal > 4) {
    bench.fail("the set-up did not place P's list array as intended");
    return false;
  }
  std::printf("P's list array in bank %d, bank %d left open\n", internal, x);
  for (int stage = 1; stage < kStages; stage++) {
    if (stage != internal && stage != x) occupy(bench, stage);
  }
  keep_runs(bench, internal, 16, 1);
  keep_runs(bench, x, 32, 1);

  if (!expect(bench, v6(1, 85, "3011::", 16, 0x3011), kInserted)) return false;
  int command = bench.records.back().index;
  print_requests(bench, command);
  int refused = last_request(bench, command, [internal](const RequestLog& r) {
    return r.place.stage_lo == internal && r.place.stage_hi == internal && r.size == 8 && r.stage < 0;
  });
  int room = last_request(bench, command, [internal](const RequestLog& r) {
    return r.place.policy == kPlaceRoom && r.size == 16 && ((r.place.mask >> internal) & 1);
  });
  if (refused < 0 || room < refused) {
    bench.fail("the bitmap array was not asked for over the window after P's list array was refused in bank %d", internal);
    return false;
  }
  if (!expect_lookup(bench, 1, 85, parse_v6("3011::1"), 2, 16, 0x3011)) return false;
  if (!expect_lookup(bench, 1, 85, parse_v6("3005::1"), 2, 16, 0x3005)) return false;
  if (!expect_lookup(bench, 1, 85, parse_v6("2002::1"), 2, 16, 0x2002)) return false;
  if (!expect_lookup(bench, 1, 85, parse_v6("4001::1"), 2, 16, 0x4001)) return false;
  int moved = first_array_stage(bench, 1, 85, kCodeList);
  std::printf("P's internal group moved from bank %d to bank %d\n", internal, moved);
  if (moved != x) {
    bench.fail("P's internal group is in bank %d, expected bank %d", moved, x);
    return false;
  }
  vacate_all(bench);
  if (!delete_all(bench, 1, 85)) return false;
  return expect_no_reservation(bench);
}

// An IPv4 level-1 list L with 16 leaves in four quarters of its key byte converts on a 17th leaf.
// L's leaf bank is full, so B's leaf array of quarter 0 is refused there and B's leaf group moves,
// the arrays of the other three quarters as slices of L's leaf array.
static bool test_convert_leaf_move(Bench& bench) {
  random_load(bench, 0.3);
  char text[32];
  if (!expect(bench, v4(1, 86, "20.1.0.0", 16, 201), kInserted)) return false;
  if (!expect(bench, v4(1, 86, "20.2.0.0", 16, 202), kInserted)) return false;
  std::vector<int> seconds = {1, 2, 3, 4, 5, 33, 34, 35, 36, 37, 65, 66, 67, 68, 69, 100};
  for (int second : seconds) {
    std::snprintf(text, sizeof text, "10.%d.1.0", second);
    if (!expect(bench, v4(1, 86, text, 24, uint32_t(100 + second)), kInserted)) return false;
  }
  if (!bench.settle()) return false;
  std::set<int> before = leaf_array_stages(bench, 0, 86);
  if (before.size() != 1) {
    bench.fail("the set-up did not place L's leaves in one leaf array");
    return false;
  }
  int leaf = *before.begin();
  occupy(bench, leaf);

  if (!expect(bench, v4(1, 86, "10.6.1.0", 24, 106), kInserted)) return false;
  int command = bench.records.back().index;
  print_requests(bench, command);
  for (int second : {6, 1, 5, 34, 69, 100}) {
    std::snprintf(text, sizeof text, "10.%d.1.77", second);
    if (!expect_lookup(bench, 0, 86, parse_v4(text), 2, 24, uint32_t(100 + second))) return false;
  }
  if (!expect_lookup(bench, 0, 86, parse_v4("20.2.3.4"), 2, 16, 202)) return false;
  std::set<int> after = leaf_array_stages(bench, 0, 86);
  std::printf("B's leaf arrays moved from bank %d to bank %d\n", leaf, after.empty() ? -1 : *after.begin());
  if (after.size() != 1 || *after.begin() == leaf) {
    bench.fail("B's leaf arrays are not all in one new bank");
    return false;
  }
  int room = last_request(bench, command, [leaf](const RequestLog& r) { return r.place.policy == kPlaceRoom && ((r.place.mask >> leaf) & 1); });
  if (room < 0) {
    bench.fail("B's leaf array was not asked for with PLACE_ROOM and bank %d masked", leaf);
    return false;
  }
  vacate(bench, leaf);
  if (!delete_all(bench, 0, 86)) return false;
  return expect_no_reservation(bench);
}
