#pragma once

// RESERVE RESTORE
// Every grant to a delete with reserve_ok is marked as taken from the reserve, so each delete that
// copies an array must copy it back into the old block after its commit. The bench checks the order
// of the copy, the anchor write and the frees, and the audits check the table and every block.
static bool test_reserve_restore(Bench& bench) {
  bench.knobs.reserve_grants = true;
  random_load(bench, 0.4);
  const int vrf = 9;

  // A list node under 10/8 with five /16 prefixes (a result array of five) and six /24 leaves
  const char* prefixes[] = {"10.0.0.0", "10.1.0.0", "10.2.0.0", "10.3.0.0", "10.4.0.0"};
  const char* leaves[] = {"10.5.1.0", "10.6.1.0", "10.7.1.0", "10.8.1.0", "10.9.1.0", "10.10.1.0"};
  for (int k = 0; k < 5; k++) {
    if (!expect(bench, v4(1, vrf, prefixes[k], 16, 100 + k), kInserted)) return false;
  }
  for (int k = 0; k < 6; k++) {
    if (!expect(bench, v4(1, vrf, leaves[k], 24, 200 + k), kInserted)) return false;
  }
  if (!bench.settle()) return false;

  // Middle of an odd result array, middle of the leaf array, then middle of an even result array
  uint64_t before = bench.restores;
  if (!expect(bench, v4(2, vrf, "10.2.0.0", 16), kDeleted)) return false;
  if (!expect_lookup(bench, 0, vrf, parse_v4("10.3.9.9"), 2, 16, 103)) return false;
  if (!expect(bench, v4(2, vrf, "10.7.1.0", 24), kDeleted)) return false;
  if (!expect_lookup(bench, 0, vrf, parse_v4("10.8.1.7"), 2, 24, 203)) return false;
  if (!expect(bench, v4(2, vrf, "10.1.0.0", 16), kDeleted)) return false;
  if (!expect_lookup(bench, 0, vrf, parse_v4("10.4.0.1"), 2, 16, 104)) return false;
  if (!expect_lookup(bench, 0, vrf, parse_v4("10.2.0.1"), 0, 0, 0)) return false;
  if (bench.restores - before != 3) {
    bench.fail("%llu of three middle removals were copied back", (unsigned long long)(bench.restores - before));
    return false;
  }

  // Random traffic of both families, with the end slices and the shrinks that take no reserve
  std::vector<Cluster> clusters = make_clusters(bench);
  for (int index = 0; index < 1000; index++) {
    if (index % 100 == 0) random_load(bench, 0.6);
    if (!bench.exec(random_command(bench, clusters, 0.45))) return false;
  }
  std::printf("deletes copied back out of the reserve: %llu\n", (unsigned long long)bench.restores);
  if (bench.restores - before < 8) {
    bench.fail("random traffic copied only %llu arrays back", (unsigned long long)(bench.restores - before));
    return false;
  }
  for (const Cluster& cluster : clusters) {
    if (!delete_all(bench, cluster.family, cluster.vrf)) return false;
  }
  if (!delete_all(bench, 0, vrf)) return false;
  return expect_empty(bench);
}
