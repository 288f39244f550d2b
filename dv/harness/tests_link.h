// Top-level tests of host commands around the link state
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& link_test_table();

}  // namespace blw
