// Directory ECC tests

#pragma once

#include <functional>
#include <vector>

#include "bzd_env.h"
#include "bzd_races.h"

namespace bzd {

std::vector<RaceTest> ecc_tests();

// Steps that random traffic runs every cycle and after its drain, to inject errors into quiet sets
struct EccRandomHooks {
  std::function<void(Env&)> each_cycle;
  std::function<void(Env&)> at_end;
};
EccRandomHooks ecc_random_hooks();

}  // namespace bzd
