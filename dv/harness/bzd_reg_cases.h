// Register and rejected-message tests

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> register_tests();

}  // namespace bzd
