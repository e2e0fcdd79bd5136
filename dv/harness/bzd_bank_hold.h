// Write-buffer hold streams

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> bank_hold_tests();

}  // namespace bzd
