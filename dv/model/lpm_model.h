#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace pys {

using u128 = unsigned __int128;

// PORT ENCODINGS
enum Family : uint32_t { kIpv4 = 0, kIpv6 = 1 };

enum LookupStatus : uint32_t { kMiss = 0, kDefault = 1, kHit = 2 };

enum CplStatus : uint32_t {
  kInserted = 0,
  kReplaced = 1,
  kDeleted = 2,
  kNotFound = 3,
  kNoMemory = 4,
  kMalformed = 5,
  kInternalError = 6  // engine abandoned the command, never expected
};

constexpr uint32_t kCplStatusCodes = 8;  // every value of the 3-bit field

enum Opcode : uint32_t { kOpInsert = 1, kOpDelete = 2 };

const char* cpl_status_name(uint32_t status);
const char* lookup_status_name(uint32_t status);

inline uint32_t family_width(uint32_t family) { return family == kIpv6 ? 128 : 32; }

// Bit i of a key counted from the most significant end
inline uint32_t key_bit(u128 key, uint32_t i) { return static_cast<uint32_t>(key >> (127 - i)) & 1; }

inline u128 prefix_mask(uint32_t length) {
  if (length == 0) return 0;
  if (length >= 128) return ~u128(0);
  return ~u128(0) << (128 - length);
}

std::string key_string(uint32_t family, u128 key);
std::string route_string(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length);
bool parse_key(const std::string& text, uint32_t family, u128& key);

struct LookupResult {
  uint32_t status = kMiss;
  uint32_t next_hop = 0;
  uint32_t length = 0;
  bool operator==(const LookupResult& other) const {
    return status == other.status && next_hop == other.next_hop && length == other.length;
  }
  std::string str() const;
};

// One command as the block decodes it, framing errors included
struct Command {
  bool malformed = false;
  uint32_t opcode = kOpInsert;
  uint32_t family = kIpv4;
  uint32_t length = 0;
  uint32_t vrf = 0;
  uint32_t tag = 0;
  uint32_t next_hop = 0;
  u128 prefix = 0;
  std::string str() const;
};

struct Completion {
  uint32_t version = 0;
  uint32_t status = 0;
  uint32_t tag = 0;
  bool operator==(const Completion& other) const {
    return version == other.version && status == other.status && tag == other.tag;
  }
  std::string str() const;
};

struct Route {
  uint32_t family = kIpv4;
  uint32_t vrf = 0;
  u128 prefix = 0;
  uint32_t length = 0;
  uint32_t next_hop = 0;
  bool operator<(const Route& other) const;
  bool operator==(const Route& other) const;
  std::string str() const;
};

struct Beat {
  uint64_t data = 0;
  bool last = false;
};

// COMMAND ENCODING
uint64_t command_header(uint32_t opcode, uint32_t family, uint32_t length, uint32_t vrf, uint32_t tag,
                        uint32_t next_hop);
std::vector<Beat> encode_command(uint32_t opcode, uint32_t family, uint32_t vrf, u128 prefix, uint32_t length,
                                 uint32_t next_hop, uint32_t tag);
Completion decode_completion(uint64_t data);

// Turns accepted command beats into commands the way the interface frames them
class CommandFramer {
 public:
  // Returns true and fills command when a beat ends a command
  bool push(const Beat& beat, Command& command);
  void reset();
  bool idle() const { return beats_ == 0 && !discarding_; }

 private:
  uint64_t header_ = 0;
  uint64_t payload_[2] = {0, 0};
  uint32_t beats_ = 0;
  bool discarding_ = false;
};

// Binary trie per table, each node keeping the history of its route over the committed versions
class RouteModel {
 public:
  RouteModel();

  // Applies a command and predicts its completion
  Completion apply(const Command& command);

  // Withdraws the last committed version, for an insert that the block refused with no-memory
  bool undo_last();

  uint32_t version() const { return version_; }
  LookupResult lookup(uint32_t family, uint32_t vrf, u128 address, uint32_t version) const;
  LookupResult lookup(uint32_t family, uint32_t vrf, u128 address) const {
    return lookup(family, vrf, address, version_);
  }
  bool find(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, uint32_t version,
            uint32_t& next_hop) const;

  // Every route present at a version, sorted
  std::vector<Route> routes(uint32_t version) const;
  std::vector<Route> routes() const { return routes(version_); }
  size_t route_count() const { return live_routes_; }

  void reset();

 private:
  struct Entry {
    uint32_t version;
    bool present;
    uint32_t next_hop;
  };
  struct Node {
    int32_t child[2] = {-1, -1};
    std::vector<Entry> history;
  };

  static const Entry* state_at(const Node& node, uint32_t version);
  int32_t table_root(uint32_t family, uint32_t vrf, bool create);
  int32_t descend(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, bool create);
  void collect(int32_t index, uint32_t family, uint32_t vrf, u128 path, uint32_t depth, uint32_t version,
               std::vector<Route>& out) const;

  std::vector<Node> nodes_;
  std::unordered_map<uint32_t, int32_t> roots_;  // key {family, vrf}
  struct Commit {
    int32_t node;
    int32_t route_delta;
  };
  std::vector<Commit> commits_;  // one per version
  uint32_t version_ = 0;
  size_t live_routes_ = 0;
};

}  // namespace pys
