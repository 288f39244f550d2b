// Top-level tests of the acoustic path
#pragma once

#include <vector>

#include "tests.h"

namespace blw {

const std::vector<TestEntry>& acoustic_test_table();

}  // namespace blw
