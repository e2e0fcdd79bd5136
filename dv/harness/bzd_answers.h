// Early answer tests

#pragma once

#include <vector>

#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> answer_tests();

}  // namespace bzd
