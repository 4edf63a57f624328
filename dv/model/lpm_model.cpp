#include "lpm_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace pys {

// NAMES AND TEXT
const char* cpl_status_name(uint32_t status) {
  static const char* names[] = {"inserted",  "replaced",  "deleted",        "not-found",
                                "no-memory", "malformed", "internal-error"};
  return status <= kInternalError ? names[status] : "bad-status";
}

const char* lookup_status_name(uint32_t status) {
  static const char* names[] = {"miss", "default", "hit", "bad-status"};
  return names[status & 3];
}

std::string key_string(uint32_t family, u128 key) {
  char text[64];
  if (family == kIpv4) {
    uint32_t word = static_cast<uint32_t>(key >> 96);
    snprintf(text, sizeof text, "%u.%u.%u.%u", word >> 24, (word >> 16) & 255, (word >> 8) & 255, word & 255);
    return text;
  }
  std::string out;
  for (int group = 0; group < 8; ++group) {
    snprintf(text, sizeof text, "%x", static_cast<unsigned>(key >> (112 - 16 * group)) & 0xffff);
    if (group) out += ':';
    out += text;
  }
  return out;
}

std::string route_string(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length) {
  return std::string(family == kIpv6 ? "ipv6" : "ipv4") + " vrf " + std::to_string(vrf) + " " +
         key_string(family, prefix) + "/" + std::to_string(length);
}

// Dotted quad for IPv4, full or "::" compressed groups for IPv6
bool parse_key(const std::string& text, uint32_t family, u128& key) {
  key = 0;
  if (family == kIpv4) {
    unsigned part[4];
    char tail;
    if (sscanf(text.c_str(), "%u.%u.%u.%u%c", &part[0], &part[1], &part[2], &part[3], &tail) != 4) return false;
    uint32_t word = 0;
    for (unsigned value : part) {
      if (value > 255) return false;
      word = (word << 8) | value;
    }
    key = static_cast<u128>(word) << 96;
    return true;
  }

  std::vector<std::string> head, tail;
  size_t gap = text.find("::");
  auto split = [](const std::string& part, std::vector<std::string>& out) {
    if (part.empty()) return;
    std::stringstream stream(part);
    std::string group;
    while (std::getline(stream, group, ':')) out.push_back(group);
  };
  if (gap == std::string::npos) {
    split(text, head);
    if (head.size() != 8) return false;
  } else {
    split(text.substr(0, gap), head);
    split(text.substr(gap + 2), tail);
    if (head.size() + tail.size() > 7) return false;
  }
  std::vector<std::string> groups = head;
  size_t fill = 8 - head.size() - tail.size();
  for (size_t i = 0; i < fill; ++i) groups.push_back("0");
  groups.insert(groups.end(), tail.begin(), tail.end());
  for (const std::string& group : groups) {
    if (group.empty() || group.size() > 4) return false;
    char* end = nullptr;
    unsigned long value = strtoul(group.c_str(), &end, 16);
    if (*end) return false;
    key = (key << 16) | value;
  }
  return true;
}

std::string LookupResult::str() const {
  return std::string(lookup_status_name(status)) + " next_hop " + std::to_string(next_hop) + " length " +
         std::to_string(length);
}

std::string Command::str() const {
  std::string out = malformed ? "malformed " : "";
  out += opcode == kOpInsert ? "insert " : opcode == kOpDelete ? "delete " : "opcode " + std::to_string(opcode) + " ";
  out += route_string(family, vrf, prefix, length);
  if (opcode == kOpInsert) out += " next_hop " + std::to_string(next_hop);
  return out + " tag " + std::to_string(tag);
}

std::string Completion::str() const {
  return std::string(cpl_status_name(status)) + " version " + std::to_string(version) + " tag " +
         std::to_string(tag);
}

bool Route::operator<(const Route& other) const {
  if (family != other.family) return family < other.family;
  if (vrf != other.vrf) return vrf < other.vrf;
  if (length != other.length) return length < other.length;
  if (prefix != other.prefix) return prefix < other.prefix;
  return next_hop < other.next_hop;
}

bool Route::operator==(const Route& other) const {
  return family == other.family && vrf == other.vrf && prefix == other.prefix && length == other.length &&
         next_hop == other.next_hop;
}

std::string Route::str() const {
  return route_string(family, vrf, prefix, length) + " next_hop " + std::to_string(next_hop);
}

// COMMAND ENCODING
uint64_t command_header(uint32_t opcode, uint32_t family, uint32_t length, uint32_t vrf, uint32_t tag,
                        uint32_t next_hop) {
  return (uint64_t(opcode & 15) << 60) | (uint64_t(family & 1) << 59) | (uint64_t(length & 255) << 48) |
         (uint64_t(vrf & 0xfff) << 36) | (uint64_t(tag & 0xffff) << 20) | (next_hop & 0xfffff);
}

std::vector<Beat> encode_command(uint32_t opcode, uint32_t family, uint32_t vrf, u128 prefix, uint32_t length,
                                 uint32_t next_hop, uint32_t tag) {
  std::vector<Beat> beats;
  beats.push_back({command_header(opcode, family, length, vrf, tag, next_hop), false});
  beats.push_back({static_cast<uint64_t>(prefix >> 64), family == kIpv4});
  if (family == kIpv6) beats.push_back({static_cast<uint64_t>(prefix), true});
  return beats;
}

Completion decode_completion(uint64_t data) {
  Completion completion;
  completion.version = static_cast<uint32_t>(data >> 32);
  completion.status = static_cast<uint32_t>(data >> 16) & 7;
  completion.tag = static_cast<uint32_t>(data) & 0xffff;
  return completion;
}

// FRAMING
void CommandFramer::reset() {
  beats_ = 0;
  discarding_ = false;
}

bool CommandFramer::push(const Beat& beat, Command& command) {
  if (discarding_) {
    discarding_ = !beat.last;
    return false;
  }

  if (beats_ == 0)
    header_ = beat.data;
  else
    payload_[beats_ - 1] = beat.data;
  ++beats_;

  uint32_t family = static_cast<uint32_t>(header_ >> 59) & 1;
  uint32_t expected = family == kIpv6 ? 3 : 2;
  bool early_last = beat.last && beats_ < expected;
  bool missing_last = !beat.last && beats_ == expected;
  if (!early_last && beats_ < expected) return false;

  command = Command();
  command.opcode = static_cast<uint32_t>(header_ >> 60) & 15;
  command.family = family;
  command.length = static_cast<uint32_t>(header_ >> 48) & 255;
  command.vrf = static_cast<uint32_t>(header_ >> 36) & 0xfff;
  command.tag = static_cast<uint32_t>(header_ >> 20) & 0xffff;
  command.next_hop = static_cast<uint32_t>(header_) & 0xfffff;
  if (!early_last) {
    if (family == kIpv4)
      command.prefix = static_cast<u128>(payload_[0] >> 32) << 96;
    else
      command.prefix = (static_cast<u128>(payload_[0]) << 64) | payload_[1];
  }
  command.malformed = early_last || missing_last ||
                      (command.opcode != kOpInsert && command.opcode != kOpDelete) ||
                      command.length > family_width(family);
  if (!command.malformed) command.prefix &= prefix_mask(command.length);

  beats_ = 0;
  discarding_ = missing_last;
  return true;
}

// ROUTE MODEL
RouteModel::RouteModel() { reset(); }

void RouteModel::reset() {
  nodes_.clear();
  roots_.clear();
  commits_.clear();
  version_ = 0;
  live_routes_ = 0;
}

const RouteModel::Entry* RouteModel::state_at(const Node& node, uint32_t version) {
  for (auto entry = node.history.rbegin(); entry != node.history.rend(); ++entry)
    if (entry->version <= version) return &*entry;
  return nullptr;
}

int32_t RouteModel::table_root(uint32_t family, uint32_t vrf, bool create) {
  uint32_t key = (family << 12) | vrf;
  auto found = roots_.find(key);
  if (found != roots_.end()) return found->second;
  if (!create) return -1;
  nodes_.emplace_back();
  int32_t index = static_cast<int32_t>(nodes_.size() - 1);
  roots_[key] = index;
  return index;
}

int32_t RouteModel::descend(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, bool create) {
  int32_t index = table_root(family, vrf, create);
  for (uint32_t depth = 0; index >= 0 && depth < length; ++depth) {
    uint32_t bit = key_bit(prefix, depth);
    int32_t next = nodes_[index].child[bit];
    if (next < 0 && create) {
      nodes_.emplace_back();
      next = static_cast<int32_t>(nodes_.size() - 1);
      nodes_[index].child[bit] = next;
    }
    index = next;
  }
  return index;
}

Completion RouteModel::apply(const Command& command) {
  Completion completion;
  completion.tag = command.tag;
  completion.version = version_;
  if (command.malformed) {
    completion.status = kMalformed;
    return completion;
  }

  u128 prefix = command.prefix & prefix_mask(command.length);
  if (command.opcode == kOpInsert) {
    int32_t index = descend(command.family, command.vrf, prefix, command.length, true);
    const Entry* state = state_at(nodes_[index], version_);
    bool present = state && state->present;
    completion.status = present ? kReplaced : kInserted;
    nodes_[index].history.push_back({version_ + 1, true, command.next_hop});
    commits_.push_back({index, present ? 0 : 1});
    live_routes_ += present ? 0 : 1;
  } else {
    int32_t index = descend(command.family, command.vrf, prefix, command.length, false);
    const Entry* state = index >= 0 ? state_at(nodes_[index], version_) : nullptr;
    if (!state || !state->present) {
      completion.status = kNotFound;
      return completion;
    }
    completion.status = kDeleted;
    nodes_[index].history.push_back({version_ + 1, false, 0});
    commits_.push_back({index, -1});
    --live_routes_;
  }
  completion.version = ++version_;
  return completion;
}

bool RouteModel::undo_last() {
  if (commits_.empty()) return false;
  Commit commit = commits_.back();
  commits_.pop_back();
  nodes_[commit.node].history.pop_back();
  live_routes_ -= commit.route_delta;
  --version_;
  return true;
}

LookupResult RouteModel::lookup(uint32_t family, uint32_t vrf, u128 address, uint32_t version) const {
  LookupResult result;
  auto found = roots_.find((family << 12) | vrf);
  if (found == roots_.end()) return result;

  uint32_t width = family_width(family);
  int32_t index = found->second;
  for (uint32_t depth = 0; index >= 0; ++depth) {
    const Entry* state = state_at(nodes_[index], version);
    if (state && state->present) {
      result.status = depth == 0 ? kDefault : kHit;
      result.next_hop = state->next_hop;
      result.length = depth;
    }
    if (depth == width) break;
    index = nodes_[index].child[key_bit(address, depth)];
  }
  return result;
}

bool RouteModel::find(uint32_t family, uint32_t vrf, u128 prefix, uint32_t length, uint32_t version,
                      uint32_t& next_hop) const {
  auto found = roots_.find((family << 12) | vrf);
  if (found == roots_.end()) return false;
  int32_t index = found->second;
  for (uint32_t depth = 0; index >= 0 && depth < length; ++depth) index = nodes_[index].child[key_bit(prefix, depth)];
  if (index < 0) return false;
  const Entry* state = state_at(nodes_[index], version);
  if (!state || !state->present) return false;
  next_hop = state->next_hop;
  return true;
}

void RouteModel::collect(int32_t index, uint32_t family, uint32_t vrf, u128 path, uint32_t depth,
                         uint32_t version, std::vector<Route>& out) const {
  const Node& node = nodes_[index];
  const Entry* state = state_at(node, version);
  if (state && state->present) out.push_back({family, vrf, path, depth, state->next_hop});
  for (uint32_t bit = 0; bit < 2; ++bit) {
    if (node.child[bit] < 0) continue;
    u128 next = path | (static_cast<u128>(bit) << (127 - depth));
    collect(node.child[bit], family, vrf, next, depth + 1, version, out);
  }
}

std::vector<Route> RouteModel::routes(uint32_t version) const {
  std::vector<Route> out;
  for (const auto& root : roots_) collect(root.second, root.first >> 12, root.first & 0xfff, 0, 0, version, out);
  std::sort(out.begin(), out.end());
  return out;
}

}  // namespace pys
