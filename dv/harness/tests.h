// Top-level test table
#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

namespace blw {

struct TestEntry {
  const char* name;
  int (*body)(Harness&);
  uint64_t watchdog_cycles;
};

const std::vector<TestEntry>& test_table();
const std::vector<TestEntry>& feature_test_table();

// hand-worked values of the specification against the reference model
int test_reference_selftest(Harness& h);

}  // namespace blw
