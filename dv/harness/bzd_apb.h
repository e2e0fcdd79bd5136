// APB sequencing tests

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> apb_tests();

}  // namespace bzd
