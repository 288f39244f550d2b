// Top-level tests of the binaural link, two blocks in one run
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& binaural_test_table();

}  // namespace blw
