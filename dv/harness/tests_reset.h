// Top-level tests of events and the scrubber across the soft datapath reset
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& reset_test_table();

}  // namespace blw
