// Turns a route case file into stimulus and expected values for the netlist testbench.
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "lpm_model.h"

using namespace pys;

namespace {

struct Lookup {
  uint32_t family;
  uint32_t vrf;
  u128 address;
};

void write_hex128(FILE* out, u128 value) {
  fprintf(out, "%016llx%016llx", static_cast<unsigned long long>(value >> 64),
          static_cast<unsigned long long>(value));
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    fprintf(stderr, "usage: %s case-file vector-file\n", argv[0]);
    return 2;
  }
  std::ifstream input(argv[1]);
  if (!input) {
    fprintf(stderr, "cannot open %s\n", argv[1]);
    return 1;
  }
  FILE* out = fopen(argv[2], "w");
  if (!out) {
    fprintf(stderr, "cannot write %s\n", argv[2]);
    return 1;
  }

  RouteModel model;
  std::vector<Command> commands;
  std::vector<Lookup> lookups;
  uint32_t command_tag = 0x100;
  uint32_t lookup_tag = 0;
  size_t command_count = 0;
  size_t lookup_count = 0;

  // Completions are listed ahead of their beats, so the testbench knows them before they can arrive
  auto flush_commands = [&]() {
    if (commands.empty()) return;
    for (const Command& command : commands) {
      Completion completion = model.apply(command);
      fprintf(out, "cpl %08x%08x\n", completion.version,
              (completion.status & 7) << 16 | (completion.tag & 0xffff));
    }
    for (const Command& command : commands) {
      for (const Beat& beat : encode_command(command.opcode, command.family, command.vrf, command.prefix,
                                             command.length, command.next_hop, command.tag))
        fprintf(out, "beat %d %016llx\n", beat.last ? 1 : 0, static_cast<unsigned long long>(beat.data));
    }
    fprintf(out, "sync %08x\n", model.version());
    command_count += commands.size();
    commands.clear();
  };

  auto flush_lookups = [&]() {
    if (lookups.empty()) return;
    for (const Lookup& lookup : lookups) {
      LookupResult result = model.lookup(lookup.family, lookup.vrf, lookup.address);
      fprintf(out, "lookup %d %03x ", lookup.family, lookup.vrf);
      write_hex128(out, lookup.address);
      fprintf(out, " %04x %05x %02x %d\n", lookup_tag, result.next_hop, result.length, result.status);
      lookup_tag = (lookup_tag + 1) & 0xffff;
    }
    fprintf(out, "drain\n");
    lookup_count += lookups.size();
    lookups.clear();
  };

  std::string line;
  int number = 0;
  while (std::getline(input, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string verb, family_text, target, rest;
    uint32_t vrf = 0, next_hop = 0;
    fields >> verb >> family_text >> vrf >> target;
    if (verb == "route") fields >> next_hop;
    uint32_t family = family_text == "ipv6" ? kIpv6 : kIpv4;
    bool bad = fields.fail() || (fields >> rest) || (family_text != "ipv4" && family_text != "ipv6") || vrf > 4095;

    // LOOKUPS
    if (!bad && verb == "lookup") {
      u128 address = 0;
      if (parse_key(target, family, address)) {
        flush_commands();
        lookups.push_back({family, vrf, address});
        continue;
      }
      bad = true;
    }

    // COMMANDS
    size_t slash = target.find('/');
    u128 prefix = 0;
    if (!bad && (verb == "route" || verb == "delete") && slash != std::string::npos &&
        parse_key(target.substr(0, slash), family, prefix)) {
      flush_lookups();
      Command command;
      command.opcode = verb == "route" ? kOpInsert : kOpDelete;
      command.family = family;
      command.vrf = vrf;
      command.length = std::stoul(target.substr(slash + 1));
      command.prefix = prefix;
      if (command.length > family_width(family)) {
        fprintf(stderr, "%s line %d has a prefix longer than its family: %s\n", argv[1], number, line.c_str());
        return 1;
      }
      command.next_hop = next_hop;
      command.tag = command_tag++;
      commands.push_back(command);
      continue;
    }
    fprintf(stderr, "%s line %d not understood: %s\n", argv[1], number, line.c_str());
    return 1;
  }
  flush_commands();
  flush_lookups();
  fprintf(out, "end\n");
  fclose(out);
  printf("%zu commands and %zu lookups written to %s\n", command_count, lookup_count, argv[2]);
  return 0;
}
