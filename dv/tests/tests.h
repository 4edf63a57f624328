#pragma once

#include <cstddef>
#include <cstdint>
#include <string>

#include "harness.h"

namespace pys {

struct TestContext {
  std::string name;
  uint64_t seed = 0;
  std::string cases;  // folder of route tables
  uint32_t fill_length = 48;
  uint32_t commands = 0;  // +commands=, 0 keeps the test's own count
  uint32_t routes = 0;    // +routes=, 0 keeps the test's own table size
};

struct TestEntry {
  const char* name;
  bool needs_design;
  void (*run)(Harness& harness, TestContext& context);
  uint64_t (*model_run)(TestContext& context);
};

const TestEntry* find_test(const std::string& name);

// Test files other than tests.cpp add their tables with a static TestRegistration
void register_tests(const TestEntry* entries, size_t count);

struct TestRegistration {
  template <size_t N>
  explicit TestRegistration(const TestEntry (&entries)[N]) {
    register_tests(entries, N);
  }
};

}  // namespace pys
