// Top-level tests of the host port
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& host_test_table();

}  // namespace blw
