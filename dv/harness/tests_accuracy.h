// Accuracy of envelopes and levels against the double-precision chain
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& accuracy_test_table();

}  // namespace blw
