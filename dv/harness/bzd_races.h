// Race and storm tests

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bzd_env.h"

namespace bzd {

struct RaceTest {
  const char* name;
  std::function<bool(uint64_t)> run;
};

std::vector<RaceTest> race_tests();
std::vector<RaceTest> murphi_tests();

// Named cover points of one directed run, each of which must be reached
class Covers {
 public:
  void want(const std::string& name) { counts_.emplace(name, 0); }
  void hit(const std::string& name) { ++counts_[name]; }
  void check(Env& env) const;

 private:
  std::map<std::string, uint64_t> counts_;
};

// Shared steps of the directed race cases
Knobs race_knobs();
bool start_race(Env& env);
bool finish_race(Env& env, const Covers& covers, const std::string& what, uint64_t limit = 60000);
void expect_state(Env& env, int core, Addr addr, LineState want, const char* what);
void expect_memory(Env& env, Addr addr, const char* what);
void reload(Env& env, int core, Addr addr);
void lock_free_ways(Env& env, int set, int first_core, uint32_t upper, int keep = 0);
void make_block_owner(Env& env, int owner, int helper, Addr addr);

}  // namespace bzd
