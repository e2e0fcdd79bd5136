// Array bank probe streams

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> bank_probe_tests();

}  // namespace bzd
