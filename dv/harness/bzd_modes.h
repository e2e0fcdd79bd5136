// Mode change, hostile traffic and error log tests

#pragma once

#include <cstdint>
#include <vector>

#include "bzd_env.h"
#include "bzd_races.h"

namespace bzd {

// One hostile operation of a random mix, from the given core near the given block
bool hostile_operation(Env& env, int core, Addr addr, const std::vector<Mode>& modes);

// Cover points that a mode cannot reach
bool cover_possible(int cover, const Mode& mode);

std::vector<RaceTest> mode_tests();

}  // namespace bzd
