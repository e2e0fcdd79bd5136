// Race and storm tests

#pragma once

#include <cstdint>
#include <functional>
#include <vector>

namespace bzd {

struct RaceTest {
  const char* name;
  std::function<bool(uint64_t)> run;
};

std::vector<RaceTest> race_tests();

}  // namespace bzd
