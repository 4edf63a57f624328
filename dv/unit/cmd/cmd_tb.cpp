#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpys_lpm_cmd_tb.h"
#include "verilated.h"

namespace {

// INTERFACE CONSTANTS
constexpr unsigned kOpInsert = 1;
constexpr unsigned kOpDelete = 2;
constexpr unsigned kIpv4MaxLen = 32;
constexpr unsigned kIpv6MaxLen = 128;
constexpr size_t kCmdQueueDepth = 4;
constexpr size_t kCplQueueDepth = 8;
constexpr unsigned kStatusCount = 6;

struct Beat {
  uint64_t data;
  bool last;
};

struct Cmd {
  bool malformed;
  unsigned op;
  unsigned family;
  unsigned vrf;
  unsigned len;
  unsigned nh;
  unsigned tag;
  uint64_t prefix_hi;  // key bits [127:64]
  uint64_t prefix_lo;  // key bits [63:0]
};

struct Cpl {
  uint32_t version;
  unsigned status;
  unsigned tag;
};

enum Kind {
  kWellIpv4,
  kWellIpv6,
  kBadOpcode,
  kLongIpv4,
  kLongIpv6,
  kEarlyLast,
  kMissingLast,
  kOneBeat,
  kKindCount
};

const char* const kKindName[kKindCount] = {
    "well-formed IPv4", "well-formed IPv6", "bad opcode",  "IPv4 length over 32",
    "IPv6 length over 128", "early TLAST", "missing TLAST", "one-beat command"};

int g_errors = 0;

#define CHECK(cond, ...)                                    \
  do {                                                      \
    if (!(cond)) {                                          \
      if (g_errors < 20) {                                  \
        std::printf("ERROR cycle %" PRIu64 ": ", g_cycle);  \
        std::printf(__VA_ARGS__);                           \
        std::printf("\n");                                  \
      }                                                     \
      g_errors++;                                           \
    }                                                       \
  } while (0)

uint64_t g_cycle = 0;

// REFERENCE DECODER
// Written from the Commands section of the interface, fed with the beats
// that the design accepted.
class RefDecoder {
 public:
  void reset() {
    beats_.clear();
    discarding_ = false;
  }

  bool mid_command() const { return discarding_ || !beats_.empty(); }

  bool accept(const Beat& beat, Cmd* out) {
    if (discarding_) {
      if (beat.last) {
        discarding_ = false;
        *out = decode(header_, 0, 0, true);
        return true;
      }
      return false;
    }
    beats_.push_back(beat.data);
    header_ = beats_[0];
    const unsigned family = (header_ >> 59) & 1;
    const size_t need = family ? 3 : 2;
    if (beat.last) {
      const bool early = beats_.size() < need;
      const uint64_t hi = early ? 0 : beats_[1];
      const uint64_t lo = (early || !family) ? 0 : beats_[2];
      *out = decode(header_, hi, lo, early);
      beats_.clear();
      return true;
    }
    if (beats_.size() == need) {
      discarding_ = true;
      beats_.clear();
    }
    return false;
  }

 private:
  static Cmd decode(uint64_t header, uint64_t hi, uint64_t lo, bool broken_frame) {
    Cmd cmd{};
    cmd.op = (header >> 60) & 0xF;
    cmd.family = (header >> 59) & 1;
    cmd.len = (header >> 48) & 0xFF;
    cmd.vrf = (header >> 36) & 0xFFF;
    cmd.tag = (header >> 20) & 0xFFFF;
    cmd.nh = header & 0xFFFFF;
    const bool bad_op = cmd.op != kOpInsert && cmd.op != kOpDelete;
    const bool bad_len = cmd.len > (cmd.family ? kIpv6MaxLen : kIpv4MaxLen);
    cmd.malformed = broken_frame || bad_op || bad_len;
    if (cmd.malformed) {
      return cmd;
    }
    if (!cmd.family) {
      hi &= 0xFFFFFFFF00000000ull;
      lo = 0;
    }
    // Keep the first len bits of the 128-bit key
    const unsigned hi_keep = cmd.len >= 64 ? 64 : cmd.len;
    const unsigned lo_keep = cmd.len >= 64 ? cmd.len - 64 : 0;
    cmd.prefix_hi = hi_keep == 0 ? 0 : hi & (~0ull << (64 - hi_keep));
    cmd.prefix_lo = lo_keep == 0 ? 0 : lo & (~0ull << (64 - lo_keep));
    return cmd;
  }

  std::vector<uint64_t> beats_;
  uint64_t header_ = 0;
  bool discarding_ = false;
};

// COMMAND GENERATOR
class CmdSource {
 public:
  explicit CmdSource(std::mt19937_64* rng) : rng_(*rng) {}

  void drop() {
    pending_.clear();
    kinds_.clear();
    valid_ = false;
  }

  // Called after each clock edge with whether the presented beat was taken
  void step(bool taken, double valid_prob, bool allow_new) {
    if (taken) {
      valid_ = false;
    }
    if (valid_) {
      return;
    }
    if (pending_.empty()) {
      if (!allow_new) {
        return;
      }
      generate();
    }
    if (uniform() < valid_prob) {
      beat_ = pending_.front();
      pending_.pop_front();
      valid_ = true;
    }
  }

  // Presents the next beat at once, for the first cycle after reset
  void force_valid() {
    if (valid_) {
      return;
    }
    if (pending_.empty()) {
      generate();
    }
    beat_ = pending_.front();
    pending_.pop_front();
    valid_ = true;
  }

  bool valid() const { return valid_; }
  const Beat& beat() const { return beat_; }

  // Kind and intended malformed flag of each command in flight, in order
  std::deque<std::pair<Kind, bool>>& kinds() { return kinds_; }

  uint64_t host_bits_cleared = 0;

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  unsigned below(unsigned n) { return static_cast<unsigned>(rng_() % n); }

  unsigned pick_len(unsigned max_len) {
    switch (below(6)) {
      case 0: return 0;
      case 1: return max_len;
      case 2: return max_len - 1;
      case 3: return 8 * (1 + below(max_len / 8)) - below(2);
      default: return below(max_len + 1);
    }
  }

  uint64_t header(unsigned op, unsigned family, unsigned len) {
    uint64_t h = 0;
    h |= static_cast<uint64_t>(op & 0xF) << 60;
    h |= static_cast<uint64_t>(family & 1) << 59;
    h |= static_cast<uint64_t>(below(8)) << 56;  // reserved, ignored
    h |= static_cast<uint64_t>(len & 0xFF) << 48;
    h |= (rng_() & 0xFFF) << 36;
    h |= (rng_() & 0xFFFF) << 20;
    h |= rng_() & 0xFFFFF;
    return h;
  }

  void push(uint64_t data, bool last) { pending_.push_back(Beat{data, last}); }

  void generate() {
    const unsigned pick = below(16);
    Kind kind;
    if (pick < 4) {
      kind = kWellIpv4;
    } else if (pick < 8) {
      kind = kWellIpv6;
    } else {
      kind = static_cast<Kind>(kBadOpcode + below(kKindCount - kBadOpcode));
    }
    unsigned family = below(2);
    unsigned op = below(2) ? kOpInsert : kOpDelete;
    unsigned len = 0;
    switch (kind) {
      case kWellIpv4: family = 0; len = pick_len(kIpv4MaxLen); break;
      case kWellIpv6: family = 1; len = pick_len(kIpv6MaxLen); break;
      case kBadOpcode: {
        static const unsigned bad_ops[] = {0, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
        op = bad_ops[below(14)];
        len = below(family ? kIpv6MaxLen + 1 : kIpv4MaxLen + 1);
        break;
      }
      case kLongIpv4:
        family = 0;
        len = below(4) ? kIpv4MaxLen + 1 : kIpv4MaxLen + 1 + below(255 - kIpv4MaxLen);
        break;
      case kLongIpv6:
        family = 1;
        len = below(4) ? kIpv6MaxLen + 1 : kIpv6MaxLen + 1 + below(255 - kIpv6MaxLen);
        break;
      default: len = below(family ? kIpv6MaxLen + 1 : kIpv4MaxLen + 1); break;
    }
    const uint64_t head = header(op, family, len);
    const uint64_t hi = rng_();
    const uint64_t lo = rng_();
    const unsigned beats = family ? 3 : 2;

    switch (kind) {
      case kWellIpv4:
      case kWellIpv6:
      case kBadOpcode:
      case kLongIpv4:
      case kLongIpv6:
        push(head, false);
        push(hi, beats == 2);
        if (beats == 3) {
          push(lo, true);
        }
        break;
      case kEarlyLast:
        // IPv6 with TLAST on the first prefix beat
        push(head | (1ull << 59), false);
        push(hi, true);
        break;
      case kMissingLast: {
        push(head, false);
        push(hi, false);
        if (beats == 3) {
          push(lo, false);
        }
        const unsigned junk = below(5);
        for (unsigned i = 0; i < junk; i++) {
          push(rng_(), false);
        }
        push(rng_(), true);
        break;
      }
      case kOneBeat:
        push(head, true);
        break;
      default:
        break;
    }

    const bool well = kind == kWellIpv4 || kind == kWellIpv6;
    if (well && len < (family ? 128u : 32u)) {
      host_bits_cleared++;
    }
    kinds_.push_back({kind, !well});
  }

  std::mt19937_64& rng_;
  std::deque<Beat> pending_;
  std::deque<std::pair<Kind, bool>> kinds_;
  Beat beat_{0, false};
  bool valid_ = false;
};

uint64_t wide_word(const VlWide<4>& w, int half) {
  return (static_cast<uint64_t>(w[2 * half + 1]) << 32) | w[2 * half];
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = 1;
  uint64_t cycles = 200000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 0);
    } else if (std::strncmp(argv[i], "+cycles=", 8) == 0) {
      cycles = std::strtoull(argv[i] + 8, nullptr, 0);
    }
  }

  auto top = std::make_unique<Vpys_lpm_cmd_tb>(context.get());
  std::mt19937_64 rng(seed);
  auto uniform = [&rng]() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); };
  auto below = [&rng](uint64_t n) { return rng() % n; };

  RefDecoder decoder;
  CmdSource source(&rng);
  std::deque<Cmd> expected_cmds;
  std::deque<Cpl> expected_cpls;

  // COVERAGE COUNTERS
  uint64_t kind_seen[kKindCount] = {};
  uint64_t cmd_queue_full = 0;
  uint64_t cpl_queue_full = 0;
  uint64_t cmd_stalls = 0;
  uint64_t cpl_stalls = 0;
  uint64_t resets = 0;
  uint64_t resets_mid_command = 0;
  uint64_t fresh_after_reset = 0;
  uint64_t enable_wait_cycles = 0;
  uint64_t cmds_checked = 0;
  uint64_t cpls_checked = 0;

  // STIMULUS STATE
  double cmd_valid_prob = 0.8;
  double cmd_ready_prob = 0.8;
  double cpl_valid_prob = 0.8;
  double cpl_ready_prob = 0.8;
  uint64_t reset_left = 0;
  uint64_t next_reset = 3000 + below(5000);
  uint64_t enable_delay = 0;
  bool first_after_reset = false;
  bool check_fresh = false;
  bool enable = true;

  bool cpl_valid = false;
  Cpl cpl_pending{};

  // Initial reset with random state in every flop. The reset input starts
  // high so that the flops see a falling edge.
  top->clk_i = 0;
  top->rst_ni = 1;
  top->enable_i = 0;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  reset_left = 3;

  for (g_cycle = 0; g_cycle < cycles + 2000 && g_errors < 20; g_cycle++) {
    const bool draining = g_cycle >= cycles;

    // RESET SCHEDULE
    if (!draining && reset_left == 0 && g_cycle == next_reset) {
      resets++;
      if (decoder.mid_command()) {
        resets_mid_command++;
      }
      reset_left = 1 + below(4);
      next_reset = g_cycle + reset_left + 2000 + below(8000);
      top->rst_ni = 0;
      decoder.reset();
      source.drop();
      expected_cmds.clear();
      expected_cpls.clear();
      cpl_valid = false;
    }
    const bool in_reset = reset_left > 0;

    // DRIVE
    if (in_reset) {
      top->rst_ni = 0;
      // Sweep done may read either way in reset, and must not open the port
      enable = below(2);
    } else {
      top->rst_ni = 1;
    }
    if (first_after_reset) {
      // A fresh command and completion in the first cycle
      source.force_valid();
      check_fresh = true;
      cpl_pending = Cpl{static_cast<uint32_t>(rng()), static_cast<unsigned>(below(kStatusCount)),
                        static_cast<unsigned>(below(0x10000))};
      cpl_valid = true;
      enable_delay = below(2) ? 0 : 1 + below(64);
      enable = enable_delay == 0;
    } else if (!in_reset && !enable) {
      if (enable_delay > 0) {
        enable_delay--;
      }
      enable = enable_delay == 0;
    }
    top->enable_i = enable;

    top->s_axis_cmd_tvalid_i = in_reset ? 0 : source.valid();
    top->s_axis_cmd_tdata_i = source.valid() ? source.beat().data : rng();
    top->s_axis_cmd_tlast_i = source.valid() ? source.beat().last : 0;
    top->cmd_ready_i = uniform() < (draining ? 1.0 : cmd_ready_prob);

    top->cpl_valid_i = in_reset ? 0 : cpl_valid;
    top->cpl_version_i = cpl_pending.version;
    top->cpl_status_i = cpl_pending.status;
    top->cpl_tag_i = cpl_pending.tag;
    top->m_axis_cpl_tready_i = uniform() < (draining ? 1.0 : cpl_ready_prob);

    top->clk_i = 0;
    top->eval();

    // CHECK OUTPUTS
    if (in_reset) {
      CHECK(!top->s_axis_cmd_tready_o, "tready high in reset");
      CHECK(!top->cmd_valid_o, "cmd_valid high in reset");
      CHECK(!top->cpl_ready_o, "cpl_ready high in reset");
      CHECK(!top->m_axis_cpl_tvalid_o, "completion tvalid high in reset");
    } else {
      const bool room = expected_cmds.size() < kCmdQueueDepth;
      const bool want_tready = enable && room && !first_after_reset;
      CHECK(top->s_axis_cmd_tready_o == want_tready, "tready %d, expected %d (enable %d, queued %zu)",
            top->s_axis_cmd_tready_o, want_tready, enable, expected_cmds.size());
      CHECK(top->cmd_level_o == expected_cmds.size(), "command level %d, expected %zu", top->cmd_level_o,
            expected_cmds.size());
      CHECK(top->cmd_valid_o == !expected_cmds.empty(), "cmd_valid %d with %zu queued", top->cmd_valid_o,
            expected_cmds.size());
      if (!enable) {
        enable_wait_cycles++;
      }

      const bool cpl_room = expected_cpls.size() < kCplQueueDepth && !first_after_reset;
      CHECK(top->cpl_ready_o == cpl_room, "cpl_ready %d, expected %d", top->cpl_ready_o, cpl_room);
      CHECK(top->cpl_level_o == expected_cpls.size(), "completion level %d, expected %zu", top->cpl_level_o,
            expected_cpls.size());
      CHECK(top->m_axis_cpl_tvalid_o == !expected_cpls.empty(), "completion tvalid %d with %zu queued",
            top->m_axis_cpl_tvalid_o, expected_cpls.size());
      CHECK(top->m_axis_cpl_tlast_o == 1, "completion tlast low");
    }

    // SAMPLE HANDSHAKES
    const bool beat_taken = top->s_axis_cmd_tvalid_i && top->s_axis_cmd_tready_o;
    const bool cmd_taken = top->cmd_valid_o && top->cmd_ready_i;
    const bool cpl_taken = top->cpl_valid_i && top->cpl_ready_o;
    const bool out_taken = top->m_axis_cpl_tvalid_o && top->m_axis_cpl_tready_i;

    if (cmd_taken && !expected_cmds.empty()) {
      const Cmd& want = expected_cmds.front();
      const uint64_t hi = wide_word(top->cmd_prefix_o, 1);
      const uint64_t lo = wide_word(top->cmd_prefix_o, 0);
      const bool match = top->cmd_malformed_o == want.malformed && top->cmd_op_o == want.op &&
                         top->cmd_family_o == want.family && top->cmd_vrf_o == want.vrf &&
                         top->cmd_len_o == want.len && top->cmd_nh_o == want.nh && top->cmd_tag_o == want.tag &&
                         hi == want.prefix_hi && lo == want.prefix_lo;
      CHECK(match,
            "command mismatch: got malformed %d op %d family %d vrf %03x len %d nh %05x tag %04x prefix "
            "%016" PRIx64 "%016" PRIx64 ", expected malformed %d op %d family %d vrf %03x len %d nh %05x tag "
            "%04x prefix %016" PRIx64 "%016" PRIx64,
            top->cmd_malformed_o, top->cmd_op_o, top->cmd_family_o, top->cmd_vrf_o, top->cmd_len_o, top->cmd_nh_o,
            top->cmd_tag_o, hi, lo, want.malformed, want.op, want.family, want.vrf, want.len, want.nh, want.tag,
            want.prefix_hi, want.prefix_lo);
      expected_cmds.pop_front();
      cmds_checked++;
    }
    if (top->cmd_valid_o && !top->cmd_ready_i) {
      cmd_stalls++;
    }
    if (top->cmd_level_o == kCmdQueueDepth) {
      cmd_queue_full++;
    }

    if (beat_taken) {
      Cmd cmd;
      if (decoder.accept(source.beat(), &cmd)) {
        auto& kinds = source.kinds();
        CHECK(!kinds.empty(), "command completed with none in flight");
        if (!kinds.empty()) {
          CHECK(kinds.front().second == cmd.malformed, "reference decoder calls a %s command %s",
                kKindName[kinds.front().first], cmd.malformed ? "malformed" : "well-formed");
          kind_seen[kinds.front().first]++;
          kinds.pop_front();
        }
        expected_cmds.push_back(cmd);
        if (check_fresh) {
          fresh_after_reset++;
          check_fresh = false;
        }
      }
    }

    if (out_taken && !expected_cpls.empty()) {
      const Cpl& want = expected_cpls.front();
      const uint64_t beat = (static_cast<uint64_t>(want.version) << 32) |
                            (static_cast<uint64_t>(want.status) << 16) | want.tag;
      CHECK(top->m_axis_cpl_tdata_o == beat, "completion %016" PRIx64 ", expected %016" PRIx64,
            static_cast<uint64_t>(top->m_axis_cpl_tdata_o), beat);
      expected_cpls.pop_front();
      cpls_checked++;
    }
    if (top->m_axis_cpl_tvalid_o && !top->m_axis_cpl_tready_i) {
      cpl_stalls++;
    }
    if (top->cpl_level_o == kCplQueueDepth) {
      cpl_queue_full++;
    }
    if (cpl_taken) {
      expected_cpls.push_back(cpl_pending);
    }

    const uint64_t held_tdata = top->m_axis_cpl_tdata_o;
    const bool held_tvalid = top->m_axis_cpl_tvalid_o && !top->m_axis_cpl_tready_i && !in_reset;

    top->clk_i = 1;
    top->eval();

    // Completion beat must hold while not taken
    if (held_tvalid && reset_left == 0) {
      top->clk_i = 0;
      top->eval();
      CHECK(top->m_axis_cpl_tvalid_o && top->m_axis_cpl_tdata_o == held_tdata, "completion beat changed while held");
    }

    // ADVANCE STIMULUS
    first_after_reset = false;
    if (in_reset) {
      reset_left--;
      first_after_reset = reset_left == 0;
    }
    if (!draining && g_cycle % 1500 == 0) {
      static const double probs[] = {0.0, 0.2, 0.5, 0.9, 1.0};
      cmd_valid_prob = probs[1 + below(4)];
      cmd_ready_prob = probs[below(5)];
      cpl_valid_prob = probs[1 + below(4)];
      cpl_ready_prob = probs[below(5)];
    }
    if (!in_reset) {
      // While draining, the command in flight is finished and no new one starts
      source.step(beat_taken, draining ? 1.0 : cmd_valid_prob, !draining);
      if (cpl_taken) {
        cpl_valid = false;
      }
      if (!draining && !cpl_valid && uniform() < cpl_valid_prob) {
        cpl_pending = Cpl{static_cast<uint32_t>(rng()), static_cast<unsigned>(below(kStatusCount)),
                          static_cast<unsigned>(below(0x10000))};
        cpl_valid = true;
      }
    }
  }

  // DRAINED
  CHECK(expected_cmds.empty(), "%zu commands never left the queue", expected_cmds.size());
  CHECK(expected_cpls.empty(), "%zu completions never left the queue", expected_cpls.size());
  CHECK(source.kinds().empty(), "%zu commands never completed", source.kinds().size());

  // COVERAGE
  std::printf("seed %" PRIu64 ": %" PRIu64 " cycles, %" PRIu64 " commands, %" PRIu64 " completions checked\n", seed,
              g_cycle, cmds_checked, cpls_checked);
  for (int k = 0; k < kKindCount; k++) {
    std::printf("  %-22s %" PRIu64 "\n", kKindName[k], kind_seen[k]);
    CHECK(kind_seen[k] > 0, "no %s command was checked", kKindName[k]);
  }
  std::printf("  host bits cleared      %" PRIu64 "\n", source.host_bits_cleared);
  std::printf("  command queue full     %" PRIu64 " cycles\n", cmd_queue_full);
  std::printf("  completion queue full  %" PRIu64 " cycles\n", cpl_queue_full);
  std::printf("  command backpressure   %" PRIu64 " cycles\n", cmd_stalls);
  std::printf("  completion backpressure %" PRIu64 " cycles\n", cpl_stalls);
  std::printf("  resets                 %" PRIu64 " (%" PRIu64 " mid-command)\n", resets, resets_mid_command);
  std::printf("  fresh command after reset %" PRIu64 "\n", fresh_after_reset);
  std::printf("  waiting for enable     %" PRIu64 " cycles\n", enable_wait_cycles);
  CHECK(source.host_bits_cleared > 0, "no host-bit clearing exercised");
  CHECK(cmd_queue_full > 0, "command queue never full");
  CHECK(cpl_queue_full > 0, "completion queue never full");
  CHECK(cmd_stalls > 0 && cpl_stalls > 0, "no backpressure");
  CHECK(resets_mid_command > 0, "no reset in mid-command");
  CHECK(fresh_after_reset > 0, "no command checked after a reset");
  CHECK(enable_wait_cycles > 0, "tready never checked against a low enable");

  top->final();
  const bool assertion_failed = context->gotError();
  if (assertion_failed) {
    std::printf("ERROR: an assertion failed\n");
  }
  if (g_errors > 0 || assertion_failed) {
    std::printf("FAIL seed %" PRIu64 " (%d errors)\n", seed, g_errors);
    return 1;
  }
  std::printf("PASS seed %" PRIu64 "\n", seed);
  return 0;
}
