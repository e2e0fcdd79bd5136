// Race cover points of random traffic

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bzd_env.h"

namespace bzd {

enum RaceCase : int {
  RACE_VICTIM_SHARER = 0,
  RACE_PUTM_BACKINV,
  RACE_PUT_FORWARD,
  RACE_MERGE_LOCKED,
  RACE_FOLD_LOOKUP,
  RACE_FOLD_AFTER_INV,
  RACE_DEMOTION_PUT,
  RACE_UPGRADE_INV,
  RACE_ALTERNATING,
  RACE_LOCKED_SET,
  RACE_FULL_REGION16,
  kNumRaceCases,
};

const char* race_case_name(int race);

// Why a mode can never reach a race case, or nullptr when it can
const char* race_impossible(int race, const Mode& mode);

// Counts every race case from the decision trace, snoop out and the model's transient state. It chains the
// decision and snoop hooks that the test set before attach().
class RaceCover {
 public:
  void attach(Env& env);
  void require(int race) { required_.insert(race); }
  uint64_t count(int race) const { return counts_[static_cast<size_t>(race)]; }

  // Prints every count and fails the run for a required case that was never reached
  void check(Env& env) const;

 private:
  void decision(const Decision& d);
  void snoop(const Message& msg);
  bool recent(const std::map<std::pair<int, Addr>, uint64_t>& sent, int core, Addr addr) const;

  Env* env_ = nullptr;
  std::array<uint64_t, kNumRaceCases> counts_{};
  std::set<int> required_;
  uint64_t folds_lost_ = 0;

  std::map<Addr, int> region_victims_;
  std::map<std::pair<int, Addr>, uint64_t> backinvs_;
  std::map<std::pair<int, Addr>, uint64_t> forwards_;
  std::map<std::pair<int, Addr>, uint64_t> invs_;
  std::map<Addr, uint64_t> demotions_;
  std::map<Addr, uint64_t> evicted_blocks_;
  std::set<Addr> owned_after_inv_;
  std::vector<std::pair<uint64_t, Addr>> folds_;
  std::map<Addr, std::pair<int, int>> region_writers_;
};

}  // namespace bzd
