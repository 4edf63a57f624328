#pragma once

#include <cstdint>
#include <string>

#include "harness.h"

namespace pys {

struct TestContext {
  std::string name;
  uint64_t seed = 0;
  std::string cases;  // folder of route tables
  uint32_t fill_length = 48;
};

struct TestEntry {
  const char* name;
  bool needs_design;
  void (*run)(Harness& harness, TestContext& context);
  uint64_t (*model_run)(TestContext& context);
};

const TestEntry* find_test(const std::string& name);

}  // namespace pys
