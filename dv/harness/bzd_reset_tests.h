// Reset and compression tests

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> reset_tests();
std::vector<RaceTest> compress_tests();

}  // namespace bzd
