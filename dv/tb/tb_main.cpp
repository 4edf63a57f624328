#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

namespace {

std::string plusarg(int argc, char** argv, const std::string& name) {
  std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; ++i)
    if (strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return "";
}

}  // namespace

int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  std::string name = plusarg(argc, argv, "test");
  std::string seed_text = plusarg(argc, argv, "seed");
  const pys::TestEntry* test = pys::find_test(name);
  if (!test) {
    printf("RESULT %s FAIL unknown test\n", name.c_str());
    return 2;
  }
  if (seed_text.empty()) {
    printf("RESULT %s FAIL no +seed given\n", name.c_str());
    return 2;
  }

  pys::TestContext context;
  context.name = name;
  context.seed = std::strtoull(seed_text.c_str(), nullptr, 0);
  context.cases = plusarg(argc, argv, "cases");
  std::string fill = plusarg(argc, argv, "fill_length");
  if (!fill.empty()) context.fill_length = std::strtoul(fill.c_str(), nullptr, 0);
  std::string commands = plusarg(argc, argv, "commands");
  if (!commands.empty()) context.commands = std::strtoul(commands.c_str(), nullptr, 0);
  std::string routes = plusarg(argc, argv, "routes");
  if (!routes.empty()) context.routes = std::strtoul(routes.c_str(), nullptr, 0);
  printf("TEST %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(context.seed));

  uint64_t errors = 0;
  if (!test->needs_design) {
    errors = test->model_run(context);
  } else {
    pys::Harness harness(argc, argv, context.seed, plusarg(argc, argv, "trace"));
    try {
      test->run(harness, context);
    } catch (const pys::TestAbort& abort) {
      printf("ABORT %s\n", abort.reason.c_str());
    }
    errors = harness.errors();
    const pys::Stats& stats = harness.stats;
    printf("STATS cycles %llu lookups %llu checked %llu commands %llu completions %llu audits %llu no-memory %llu "
           "unexpected-status %llu\n",
           static_cast<unsigned long long>(harness.cycle()), static_cast<unsigned long long>(stats.lookups_sent),
           static_cast<unsigned long long>(stats.results_checked), static_cast<unsigned long long>(stats.commands),
           static_cast<unsigned long long>(stats.completions), static_cast<unsigned long long>(stats.audits),
           static_cast<unsigned long long>(stats.no_memory), static_cast<unsigned long long>(stats.unexpected_statuses));
  }
  printf("RESULT %s %s errors %llu\n", name.c_str(), errors ? "FAIL" : "PASS", static_cast<unsigned long long>(errors));
  return errors ? 1 : 0;
}
