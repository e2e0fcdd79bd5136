// Brazos-DIR top-level tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <numeric>
#include <string>

#include "bzd_answers.h"
#include "bzd_bank_hold.h"
#include "bzd_cover.h"
#include "bzd_ecc.h"
#include "bzd_env.h"
#include "bzd_modes.h"
#include "bzd_races.h"
#include "bzd_reg_cases.h"
#include "bzd_regs.h"
#include "bzd_reset_tests.h"
#include "verilated.h"

using namespace bzd;

namespace {

// Fixed latencies and free ports for directed scenarios
Knobs directed_knobs() {
  Knobs knobs;
  knobs.mesh_jitter = 0;
  knobs.mesh_hop = 0;
  knobs.mesh_base = 4;
  knobs.llc_latency_min = 6;
  knobs.llc_latency_max = 6;
  knobs.cache_lines = 1000;
  knobs.cache_outstanding = 1000;
  return knobs;
}

bool start(Env& env) {
  env.reset();
  return env.wait_ready() && env.apply_start_mode();
}

bool finish(Env& env, const char* what) {
  env.drain();
  env.report_delays();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  return ok;
}

std::string mode_summary(const Mode& mode) {
  return "mode: region of " + std::to_string(1 << mode.rlog) + " blocks, hashed " + std::to_string(mode.hash) +
         ", lazy merge " + std::to_string(mode.lazy);
}

void print_covers(const Env& env) {
  std::printf("cover points:");
  for (int cover = 0; cover < kNumCovers; ++cover) {
    std::printf("%s %s %llu", cover ? "," : "", cover_name(cover), (unsigned long long)env.model.cover(cover));
  }
  std::printf("\n");
}

// Random traffic

struct RandomPlan {
  int sets = 10;
  int regions_per_set = 12;
  int operations = 4000;
  double issue_rate = 0.006;
  double private_share = 0.6;
  bool hostile = true;
  bool backpressure = true;
  bool require_covers = true;
  bool chase_folds = false;
  bool lock_bursts = false;
  bool staged_folds = false;
  std::vector<int> races;
  std::function<void(Env&)> each_cycle;
  std::function<void(Env&)> at_end;
};

// Cycles between bursts of misses that lock every way of one set, and how long each holds its CompAck
constexpr uint64_t kLockBurstPeriod = 2000;
constexpr int kLockBurstHold = 200;

// A request for a foldable block sent one to four cycles behind a miss into its full set
struct Chase {
  uint64_t cycle;
  Addr addr;
};

// A core whose messages to the home are slowed for a while, to hold back a CompAck. A hold with a line ends once
// the core has filled it, since its CompAck has then left with the added latency.
struct Held {
  uint64_t until;
  int core;
  int extra;
  Addr line = 0;
  bool until_filled = false;
};

// Cycles between the starts of staged folds, of which three can run at once, and how much later their held CompAcks
// arrive
constexpr uint64_t kStagedFoldPeriod = 500;
constexpr int kStagedFolds = 3;
constexpr int kStagedFoldHold = 250;

// Cycles that a staged fold waits for one step before it gives up
constexpr uint64_t kStagedStepLimit = 3000;

// Cycles from the owner's load to the miss when the fold target must be free. Requests for the set pass request
// in in the order sent, so the owner's tracker has retired by the miss, while the other ways are still locked.
constexpr uint64_t kFreeTargetGap = 150;

// Builds, in a set that no other traffic uses, a block entry EM{owner} left by Invs to two sharers, one of them
// left by a PutE that crossed the demotion's FwdGetS. It then locks every other way but one and lets the owner's
// region entry for the block's region take the last one. A miss
// into the full set must then fold the block, since the block entry is the least recently used way. Every other
// staged fold sends the miss right behind the owner's load and holds back its CompAck, so the fold target is
// locked and the block is evicted instead. The cores involved send nothing else until the miss is decided.
class StagedFold {
 public:
  explicit StagedFold(Env& env) : env_(env) {}

  bool idle() const { return step_ == Step::Idle; }
  bool reserves(int core) const {
    return std::find(cores_.begin(), cores_.end(), core) != cores_.end();
  }

  // Starts in an unused set, with the fold target locked or free
  int start(int set, bool target_locked, const std::vector<StagedFold>& others);

  // Advances one cycle and returns the operations that it issued
  int advance(std::vector<Held>& held, std::vector<Chase>& chases, const std::vector<StagedFold>& others);

  // Outcomes over every staged fold
  struct Tally {
    int started = 0;
    int folded = 0;
    int evicted = 0;
    int other = 0;
    int abandoned = 0;
  };
  static Tally tally;

 private:
  enum class Step { Idle, SecondSharer, FirstPut, OwnerStore, Owned, OwnerTarget, Miss, SecondMiss, Outcome };

  int pick_core(const std::vector<StagedFold>& others) const;
  void next(Step step) {
    step_ = step;
    since_ = env_.cycle();
  }
  void finish();

  Env& env_;
  Step step_ = Step::Idle;
  uint64_t since_ = 0;
  int set_ = 0;
  int owner_ = -1;
  int first_ = -1;
  int second_ = -1;
  bool target_locked_ = false;
  Addr block_ = 0;
  Addr base_ = 0;
  Addr miss_ = 0;
  std::vector<int> cores_;
};

StagedFold::Tally StagedFold::tally;

int StagedFold::pick_core(const std::vector<StagedFold>& others) const {
  for (int attempt = 0; attempt < 64; ++attempt) {
    int core = env_.random(0, kCores - 1);
    if (env_.caches[core]->outstanding() || env_.knobs.extra_to_home[core] >= kLockBurstHold) continue;
    if (reserves(core)) continue;
    bool taken = false;
    for (const StagedFold& other : others) taken |= other.reserves(core);
    if (!taken) return core;
  }
  return -1;
}

void StagedFold::finish() {
  step_ = Step::Idle;
  cores_.clear();
}

int StagedFold::start(int set, bool target_locked, const std::vector<StagedFold>& others) {
  set_ = set;
  target_locked_ = target_locked;
  cores_.clear();
  for (int index = 0; index < 3; ++index) {
    int core = pick_core(others);
    if (core < 0) {
      cores_.clear();
      return 0;
    }
    cores_.push_back(core);
  }
  owner_ = cores_[0];
  first_ = cores_[1];
  second_ = cores_[2];

  // Two blocks of one region, one to share and one for the owner's region entry
  int region_blocks = 1 << env_.model.mode().rlog;
  int block = env_.random(0, region_blocks - 1);
  int base = (block + env_.random(1, region_blocks - 1)) % region_blocks;
  block_ = env_.address(set_, 0x600, block);
  base_ = env_.address(set_, 0x600, base);
  miss_ = env_.address(set_, 0x610, 0);
  if (!env_.caches[first_]->load(block_, 2)) {
    cores_.clear();
    return 0;
  }
  ++tally.started;
  next(Step::SecondSharer);
  return 1;
}

int StagedFold::advance(std::vector<Held>& held, std::vector<Chase>& chases, const std::vector<StagedFold>& others) {
  const RefModel& model = env_.model;
  uint64_t now = env_.cycle();
  if (step_ == Step::Idle) return 0;
  if (now - since_ > kStagedStepLimit) {
    std::printf("  staged fold in set %d abandoned at step %d\n", set_, static_cast<int>(step_));
    ++tally.abandoned;
    finish();
    return 0;
  }
  BlockRecord record = model.record(block_);
  switch (step_) {
    // Second sharer, the first one's PutE and the owner's GetM, one cycle apart, so that request in takes them in
    // this order. The PutE crosses the FwdGetS of the demotion and leaves the first core a sharer.
    case Step::SecondSharer:
      if (env_.caches[first_]->busy(block_) || env_.caches[first_]->state(block_) != LineState::E) return 0;
      if (!env_.caches[second_]->load(block_, 2)) return 0;
      next(Step::FirstPut);
      return 1;
    case Step::FirstPut:
      if (!env_.caches[first_]->evict(block_, 2)) return 0;
      next(Step::OwnerStore);
      return 1;
    case Step::OwnerStore:
      if (!env_.caches[owner_]->store(block_, 2)) return 0;
      next(Step::Owned);
      return 1;

    // Fill every way but one with misses whose CompAcks are held back
    case Step::Owned: {
      if (env_.caches[owner_]->busy(block_) || model.block_locked(block_)) return 0;
      if (record.state != DirState::EM || record.owner != owner_) {
        std::printf("  staged fold in set %d abandoned, the block is %s after the owner's store\n", set_,
                    record.str().c_str());
        ++tally.abandoned;
        finish();
        return 0;
      }
      int missing = kWays - 1 - model.set_occupancy(set_);
      size_t kept = cores_.size();
      std::vector<int> fills;
      for (int index = 0; index < missing; ++index) {
        int core = pick_core(others);
        if (core < 0) {
          cores_.resize(kept);
          return 0;
        }
        fills.push_back(core);
        cores_.push_back(core);
      }
      for (int index = 0; index < missing; ++index) {
        int core = fills[static_cast<size_t>(index)];
        Addr line = env_.address(set_, 0x601 + static_cast<uint32_t>(index), 0);
        env_.caches[core]->load(line, 2);
        held.push_back({now + kStagedStepLimit, core, env_.knobs.extra_to_home[core], line, true});
        env_.knobs.extra_to_home[core] += kStagedFoldHold;
      }
      next(Step::OwnerTarget);
      return missing;
    }

    // The owner's region entry takes the last free way and becomes the most recently used
    case Step::OwnerTarget:
      if (!env_.caches[owner_]->load(base_, 2)) return 0;
      if (target_locked_) {
        held.push_back({now + kStagedStepLimit, owner_, env_.knobs.extra_to_home[owner_], base_, true});
        env_.knobs.extra_to_home[owner_] += kStagedFoldHold;
      }
      next(Step::Miss);
      return 1;

    // Miss into the full set, then a lookup of the block one to four cycles behind it
    case Step::Miss: {
      if (!target_locked_ && now - since_ < kFreeTargetGap) return 0;
      int core = pick_core(others);
      if (core < 0) return 0;
      bool sent = env_.chance(0.5) ? env_.caches[core]->load(miss_, 2) : env_.caches[core]->store(miss_, 2);
      if (!sent) return 0;
      cores_.push_back(core);
      if (!target_locked_) chases.push_back({now + static_cast<uint64_t>(env_.random(1, 4)), block_});
      next(target_locked_ ? Step::SecondMiss : Step::Outcome);
      return 1;
    }

    // Behind an eviction every way is locked, so a second miss parks
    case Step::SecondMiss: {
      int core = pick_core(others);
      if (core < 0) return 0;
      if (!env_.caches[core]->load(env_.address(set_, 0x611, 0), 2)) return 0;
      cores_.push_back(core);
      next(Step::Outcome);
      return 1;
    }

    // Report what became of the block once the miss is decided
    case Step::Outcome:
      if (model.record(miss_).state == DirState::I) return 0;
      std::printf("  staged fold in set %d, %s target: block %s\n", set_, target_locked_ ? "locked" : "free",
                  record.str().c_str());
      if (record.state == DirState::R && record.owner == owner_) {
        ++tally.folded;
      } else if (record.state == DirState::I) {
        ++tally.evicted;
      } else {
        ++tally.other;
      }
      finish();
      return 0;
    default: return 0;
  }
}

// Run lengths given on the command line, which override every random plan (0 keeps the plan's own)
int run_operations = 0;
int run_sets = 0;

bool random_traffic(uint64_t seed, const RandomPlan& base, const char* name) {
  RandomPlan plan = base;
  if (run_operations > 0) plan.operations = run_operations;
  if (run_sets > 0) plan.sets = run_sets;
  Knobs knobs;
  knobs.mesh_jitter = 8;
  knobs.cache_lines = 10;
  knobs.cache_outstanding = 2;
  if (plan.hostile) knobs.hostile_rate = 0.01;
  if (plan.backpressure) {
    knobs.llc_ready_rate = 0.8;
    knobs.credit_late_rate = 0.05;
    knobs.credit_delay = 2;
    for (int core = 0; core < kCores; core += 9) knobs.extra_to_home[core] = 60;
    for (int core = 4; core < kCores; core += 11) knobs.extra_from_home[core] = 40;
  }
  Env env(knobs, seed, name);
  std::printf("%s: seed %llu, %d operations over %d sets of %d regions\n", name, (unsigned long long)seed,
              plan.operations, plan.sets, plan.regions_per_set);
  if (!start(env)) return false;
  RaceCover races;
  races.attach(env);
  std::printf("  %s\n", mode_summary(env.model.mode()).c_str());

  // Require every race of the plan that the applied mode can reach
  for (int race : plan.races) {
    const char* reason = race_impossible(race, env.model.mode());
    if (reason) {
      std::printf("  race cover point \"%s\" not required, because %s\n", race_case_name(race), reason);
      continue;
    }
    races.require(race);
  }

  // Pick a few sets of many regions, and one favourite region per core
  std::vector<int> sets;
  while (static_cast<int>(sets.size()) < plan.sets) {
    int set = env.random(0, kSets - 1);
    if (std::find(sets.begin(), sets.end(), set) == sets.end()) sets.push_back(set);
  }
  int region_blocks = 1 << env.model.mode().rlog;
  // Each footprint group is 16 blocks of one set, one region at size 16 and sixteen in plain sparse mode
  auto region_addr = [&](int region, int block) {
    int set = sets[static_cast<size_t>(region % plan.sets)];
    uint32_t group = static_cast<uint32_t>(0x40 + region / plan.sets);
    uint32_t upper = group * static_cast<uint32_t>(16 / region_blocks) + static_cast<uint32_t>(block / region_blocks);
    return env.address(set, upper, block % region_blocks);
  };
  int regions = plan.sets * plan.regions_per_set;
  std::vector<int> favourite(kCores);
  for (int& region : favourite) region = env.random(0, regions - 1);

  std::vector<Chase> chases;
  std::vector<Held> held_cores;
  std::vector<StagedFold> staged(kStagedFolds, StagedFold(env));
  std::vector<int> staged_sets = sets;
  uint64_t next_stage = kStagedFoldPeriod;
  StagedFold::tally = {};
  auto reserved = [&](int core) {
    for (const StagedFold& stage : staged) {
      if (stage.reserves(core)) return true;
    }
    return false;
  };
  uint32_t bursts = 0;
  int issued = 0;
  uint64_t next_report = 1000;
  while (issued < plan.operations && !env.failed()) {
    // Chase a possible fold with the owner's PutE of a clean block, else with another core's load
    for (auto it = chases.begin(); it != chases.end();) {
      if (it->cycle > env.cycle()) {
        ++it;
        continue;
      }
      int owner = env.model.record(it->addr).owner;
      bool sent = false;
      if (owner >= 0 && env.caches[owner]->state(it->addr) == LineState::E && !reserved(owner)) {
        sent = env.caches[owner]->evict(it->addr, 2);
      } else {
        int core = env.random(0, kCores - 1);
        if (core == owner) core = (core + 1) % kCores;
        Cache& chaser = *env.caches[core];
        sent = !reserved(core) && chaser.outstanding() < knobs.cache_outstanding && !chaser.busy(it->addr) &&
               chaser.load(it->addr, 2);
      }
      if (sent) ++issued;
      it = chases.erase(it);
    }

    // Now and then sixteen cores take new regions of one set and hold their CompAcks back
    if (plan.lock_bursts && env.cycle() % kLockBurstPeriod == kLockBurstPeriod / 2) {
      int set = sets[static_cast<size_t>(env.random(0, plan.sets - 1))];
      int taken = 0;
      for (int attempt = 0; attempt < 4 * kWays && taken < kWays; ++attempt) {
        int core = env.random(0, kCores - 1);
        if (env.knobs.extra_to_home[core] >= kLockBurstHold || env.caches[core]->outstanding() >= knobs.cache_outstanding ||
            reserved(core)) {
          continue;
        }
        Addr addr = env.address(set, 0x300 + bursts * kWays + static_cast<uint32_t>(taken), 0);
        if (!env.caches[core]->load(addr, 2)) continue;
        held_cores.push_back({env.cycle() + 60, core, env.knobs.extra_to_home[core]});
        env.knobs.extra_to_home[core] += kLockBurstHold;
        ++taken;
        ++issued;
      }
      ++bursts;
    }
    // Start a staged fold in an unused set now and then, alternating a free and a locked fold target
    if (plan.staged_folds && env.model.mode().rlog > 0) {
      for (StagedFold& stage : staged) issued += stage.advance(held_cores, chases, staged);
      auto stage = std::find_if(staged.begin(), staged.end(), [](const StagedFold& each) { return each.idle(); });
      if (env.cycle() >= next_stage && stage != staged.end()) {
        int set;
        do {
          set = env.random(0, kSets - 1);
        } while (std::find(staged_sets.begin(), staged_sets.end(), set) != staged_sets.end());
        int sent = stage->start(set, StagedFold::tally.started % 2 == 1, staged);
        if (sent) staged_sets.push_back(set);
        issued += sent;
        next_stage = env.cycle() + kStagedFoldPeriod;
      }
    }
    for (auto it = held_cores.begin(); it != held_cores.end();) {
      bool filled = it->until_filled && env.caches[it->core]->holds(it->line);
      if (it->until > env.cycle() && !filled) {
        ++it;
        continue;
      }
      env.knobs.extra_to_home[it->core] = it->extra;
      it = held_cores.erase(it);
    }

    for (int core = 0; core < kCores && issued < plan.operations; ++core) {
      if (!env.chance(plan.issue_rate) || reserved(core)) continue;
      Cache& cache = *env.caches[core];
      if (cache.outstanding() >= knobs.cache_outstanding) continue;

      // Own region with a small working set, or reads of another core's region
      bool own = env.chance(plan.private_share);
      int region = own ? favourite[core] : favourite[env.random(0, kCores - 1)];
      if (!own && env.chance(0.25)) region = env.random(0, regions - 1);
      Addr addr = region_addr(region, own ? env.random(0, 5) : env.random(0, 15));
      double pick = env.random(0, 999) / 1000.0;
      bool done = false;
      if (plan.hostile && pick < 0.01) {
        done = hostile_operation(env, core, addr, {});
      } else if (pick < 0.08) {
        done = cache.evict_any();
      } else {
        // A request that needs a new entry in a full set with a foldable block entry may fold it, so chase
        // that block. A miss and a demotion both need one.
        int latency = -1;
        int set = map_address(addr, env.model.mode().rlog, env.model.mode().hash).set;
        DirState found = env.model.record(addr).state;
        if (plan.chase_folds && (found == DirState::I || found == DirState::R) && env.model.set_occupancy(set) == kWays) {
          for (Addr block : env.model.foldable_blocks(set)) {
            latency = 2;
            chases.push_back({env.cycle() + static_cast<uint64_t>(env.random(1, 4)), block});
          }
        }
        done = (own ? pick < 0.5 : pick < 0.85) ? cache.load(addr, latency) : cache.store(addr, latency);
      }
      if (done) ++issued;
    }
    if (plan.each_cycle) plan.each_cycle(env);
    env.step();
    if (static_cast<uint64_t>(issued) >= next_report) {
      std::printf("  %d operations issued by cycle %llu, %llu requests decided\n", issued,
                  (unsigned long long)env.cycle(), (unsigned long long)env.stats.decided);
      next_report += 1000;
    }
  }
  for (const Held& held : held_cores) env.knobs.extra_to_home[held.core] = held.extra;
  std::printf("  draining\n");
  env.drain();
  if (plan.at_end) plan.at_end(env);
  print_covers(env);
  races.check(env);
  std::printf("  %llu requests accepted, %llu decided, %llu parked lookups, longest request %llu cycles\n",
              (unsigned long long)env.stats.accepted, (unsigned long long)env.stats.decided,
              (unsigned long long)env.stats.parked, (unsigned long long)env.stats.max_completion);
  std::printf("  folds taken %llu, folds lost %llu (evicted where the fold target was locked or had just retired)\n",
              static_cast<unsigned long long>(env.model.cover(COV_FOLD)),
              static_cast<unsigned long long>(env.model.folds_lost()));
  if (plan.staged_folds && env.model.mode().rlog == 0) {
    std::printf("  no staged folds, since plain sparse mode has no region entries\n");
  } else if (plan.staged_folds) {
    const StagedFold::Tally& tally = StagedFold::tally;
    std::printf("  staged folds: %d started, %d folded, %d evicted, %d other outcomes, %d abandoned\n",
                tally.started, tally.folded, tally.evicted, tally.other, tally.abandoned);
  }
  std::printf("  hostile messages:");
  for (int kind = 0; kind < kNumHostileKinds; ++kind) {
    std::printf("%s %s %llu", kind ? "," : "", hostile_name(kind), (unsigned long long)env.stats.hostile[kind]);
  }
  std::printf("\n");
  std::printf("  registers against the model\n");
  env.check_registers();

  // Clear the log and the interrupt status, which must leave irq low
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  env.write_reg(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK);
  uint32_t info = env.read_reg(BZD_ERR_INFO_OFFSET);
  uint32_t count = env.read_reg(BZD_ERR_COUNT_OFFSET);
  uint32_t status = env.read_reg(BZD_IRQ_STATUS_OFFSET);
  std::printf("  after the W1C clears: ERR_INFO 0x%x, ERR_COUNT %u, IRQ_STATUS 0x%x, irq %d\n", info, count, status,
              env.irq());
  if (info || count || status || env.irq()) env.fail("the error log or the interrupt did not clear");
  env.model.clear_error_log();
  env.model.clear_irq_status(BZD_IRQ_ALL_MASK);

  if (plan.require_covers) {
    for (int cover : {COV_DEMOTION, COV_FOLD, COV_REGION_EVICT, COV_COMPACK_FIRST, COV_STALE_PUT}) {
      if (!cover_possible(cover, env.model.mode())) {
        std::printf("  cover point %s not required, the mode cannot reach it\n", cover_name(cover));
        continue;
      }
      if (env.model.cover(cover) == 0) env.fail(std::string("cover point not reached: ") + cover_name(cover));
    }
    if (plan.hostile && env.stats.hostile[HOSTILE_DUPLICATE_REUSED] == 0) {
      env.fail("cover point not reached: duplicate ack after tracker reuse");
    }
  }
  return finish(env, name);
}

// R1: same-set lookups one to four cycles apart

bool same_set_extension_then_put(uint64_t seed, int gap) {
  Env env(directed_knobs(), seed, "same_set");
  if (!start(env)) return false;
  int set = 100 + gap;
  int owner = 10;
  Addr b1 = env.address(set, 0x55, 1);
  Addr b2 = env.address(set, 0x55, 2);
  env.caches[owner]->load(b1);
  env.drain();
  if (env.caches[owner]->state(b1) != LineState::E) env.fail("setup: owner does not hold b1 in E");

  // Extension, other-set fillers, then the owner's PutE of the other block
  env.caches[owner]->load(b2, 2);
  env.step();
  for (int filler = 1; filler < gap; ++filler) {
    env.caches[40 + filler]->load(env.address(set + 10, 0x70 + filler, 0), 2);
    env.step();
  }
  env.caches[owner]->evict(b1, 2);
  env.drain();

  // A GetM for b2 must now be forwarded to the owner
  env.caches[77]->store(b2);
  env.drain();
  if (env.caches[owner]->holds(b2)) env.fail("owner still holds b2 after another core's GetM");
  char what[96];
  std::snprintf(what, sizeof what, "same set: extension then PutE, gap %d", gap);
  return finish(env, what);
}

bool same_set_two_misses(uint64_t seed, int gap) {
  Env env(directed_knobs(), seed, "same_set");
  if (!start(env)) return false;
  int set = 200 + gap;
  for (int way = 0; way < kWays - 1; ++way) env.caches[way]->load(env.address(set, 0x100 + way, 0));
  env.drain();
  if (env.model.set_occupancy(set) != kWays - 1) env.fail("setup: set does not hold 15 entries");
  env.caches[50]->load(env.address(set, 0x300, 0), 2);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[51]->load(env.address(set, 0x301, 0), 2);
  env.drain();
  char what[96];
  std::snprintf(what, sizeof what, "same set: two misses for the last free way, gap %d", gap);
  return finish(env, what);
}

// Fold a block entry EM{o} into o's region entry, then look up the same set after a gap
bool same_set_fold_then_lookup(uint64_t seed, int gap) {
  Knobs knobs = directed_knobs();
  Env env(knobs, seed, "same_set");
  if (!start(env)) return false;
  if (!cover_possible(COV_FOLD, env.model.mode())) {
    std::printf("SKIP same set: fold then lookup, gap %d, since the mode never folds\n", gap);
    return true;
  }
  int set = 300 + gap;
  int owner = 5;
  Addr base = env.address(set, 0x200, 0);
  Addr blk = env.address(set, 0x200, 2);
  Addr third = env.address(set, 0x200, 3);

  // Block entry EM{owner} beside the owner's region entry
  env.caches[owner]->load(base);
  env.drain();
  env.caches[6]->load(blk);
  env.drain();
  env.caches[owner]->load(blk);
  env.drain();
  env.caches[owner]->store(blk);
  env.drain();
  if (env.model.record(blk).state != DirState::EM) env.fail("setup: block is " + env.model.record(blk).str());

  // Lock the other ways with requests whose CompAck is slow
  for (int way = env.model.set_occupancy(set); way < kWays; ++way) {
    int core = 60 + way;
    env.knobs.extra_to_home[core] = kLongestHold;
    env.caches[core]->load(env.address(set, 0x400 + way, 0), 2);
  }
  env.run(60);
  env.caches[owner]->load(third);
  env.run(60);
  if (env.model.set_occupancy(set) != kWays) env.fail("setup: set is not full");

  bool folded = false;
  env.decision_hook = [&](const Decision& d) { folded |= d.fold; };
  env.caches[90]->store(env.address(set, 0x500, 0), 2);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[91]->load(blk, 2);
  env.drain(40000);
  if (!folded) env.fail("the miss did not fold the block entry, so the scenario was not reached");
  char what[96];
  std::snprintf(what, sizeof what, "same set: fold then lookup, gap %d", gap);
  return finish(env, what);
}

// Fold of an EM block victim judged on entries that a same-set decision one or two cycles ahead changed

enum class FoldAhead { TargetPut, LastFreeWay };

bool fold_after_same_set(uint64_t seed, FoldAhead ahead, int gap) {
  char what[128];
  std::snprintf(what, sizeof what, "fold behind %s, gap %d",
                ahead == FoldAhead::TargetPut ? "the owner's PutE into its fold target"
                                              : "a miss that takes the last free way",
                gap);
  std::printf("-- %s\n", what);
  Env env(directed_knobs(), seed, "fold_ahead");
  if (!start(env)) return false;
  int set = 320 + 2 * gap + (ahead == FoldAhead::LastFreeWay);
  int owner = 5;
  Addr block = env.address(set, 0x210, 2);

  // Block entry EM{owner} beside the owner's region entry of three blocks, which was used last
  env.caches[owner]->load(env.address(set, 0x210, 0));
  env.caches[owner]->load(env.address(set, 0x210, 1));
  env.drain();
  env.caches[6]->load(block);
  env.drain();
  env.caches[owner]->load(block);
  env.drain();
  env.caches[owner]->store(block);
  env.drain();
  env.caches[owner]->load(env.address(set, 0x210, 3));
  env.drain();
  env.run(40);
  if (env.model.record(block).state != DirState::EM) env.fail("setup: block is " + env.model.record(block).str());

  // Lock every other way, leaving one free for a miss ahead
  int keep = ahead == FoldAhead::LastFreeWay ? 1 : 0;
  int free = kWays - env.model.set_occupancy(set) - keep;
  for (int index = 0; index < free; ++index) {
    int core = 40 + index;
    env.knobs.extra_to_home[core] = kLongestHold;
    env.caches[core]->load(env.address(set, 0x400 + static_cast<uint32_t>(index), 0), 2);
    env.step();
  }
  env.run(60);
  if (env.model.set_occupancy(set) != kWays - keep) env.fail("setup: the set is not full but for the ways kept free");

  bool folded = false;
  bool region_evicted = false;
  int backinvs = 0;
  env.decision_hook = [&](const Decision& d) {
    if (d.fold && d.victim_addr == block) folded = true;
    if (d.evict && d.victim_region && same_region(d.victim_addr, block, 3)) region_evicted = true;
  };
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode == OP_BACKINV && msg.dst == owner) ++backinvs;
  };

  // The decision ahead, then the miss that needs a victim
  uint32_t merges = env.model.counter(CNT_MERGE);
  if (ahead == FoldAhead::TargetPut) {
    env.caches[owner]->evict(env.address(set, 0x210, 1), 2);
  } else {
    env.caches[91]->load(env.address(set, 0x500, 0), 2);
  }
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[90]->store(env.address(set, 0x501, 0), 2);
  env.drain();
  std::printf("  fold %s, %d BackInvs to the owner, CNT_MERGE +%u%s\n", folded ? "taken" : "not taken", backinvs,
              env.model.counter(CNT_MERGE) - merges, region_evicted ? ", the region entry was the victim" : "");
  if (!folded) env.fail("the miss did not fold the EM block entry into its owner's region entry");
  if (backinvs) env.fail("a BackInv was sent where the block is folded");

  // The folded block is still the owner's: another core's GetM is forwarded to it
  env.caches[92]->store(block);
  env.drain();
  if (env.caches[owner]->holds(block)) env.fail("owner still holds the folded block after another core's GetM");
  env.check_registers();
  return finish(env, what);
}

// R2: same block one to four cycles apart

bool same_block(uint64_t seed, int gap, bool from_region) {
  Env env(directed_knobs(), seed, "same_block");
  if (!start(env)) return false;
  Addr b = env.address(400 + gap, 0x33, 5);
  if (from_region) {
    env.caches[3]->store(b);
    env.drain();
  } else {
    env.caches[3]->load(b);
    env.drain();
    env.caches[4]->load(b);
    env.drain();
  }
  env.caches[8]->store(b, 2);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[9]->load(b, 2);
  env.caches[10]->store(b, 3);
  env.drain();
  char what[96];
  std::snprintf(what, sizeof what, "same block: GetM on %s then GetS, gap %d", from_region ? "R{o}" : "S", gap);
  return finish(env, what);
}

// R3: many requests behind one block, up to a full retry queue, plus traffic on the same bank

bool hot_block(uint64_t seed, int requesters, bool bank_traffic) {
  Knobs knobs = directed_knobs();
  knobs.mesh_base = 2;
  Env env(knobs, seed, "retry_full");
  if (!start(env)) return false;
  int hot_set = 512;
  Addr hot = env.address(hot_set, 0x44, 0);
  for (int core = 0; core < requesters; ++core) {
    env.caches[core]->store(hot, 2);
    env.step();
  }
  if (bank_traffic) {
    int issued = 0;
    for (int set = 0; set < kSets && issued < 16; ++set) {
      if (set == hot_set || bank_of(set) != bank_of(hot_set)) continue;
      env.caches[64 + issued]->load(env.address(set, 0x45, 0), 2);
      env.step();
      ++issued;
    }
  }
  env.drain(60000);
  std::printf("  longest request %llu cycles, %llu parked lookups\n", (unsigned long long)env.stats.max_completion,
              (unsigned long long)env.stats.parked);
  char what[96];
  std::snprintf(what, sizeof what, "%d GetM to one block%s", requesters, bank_traffic ? " with same-bank traffic" : "");
  return finish(env, what);
}

// R4: CompAck ahead of the FwdAck, requester near and owner far

bool compack_first(uint64_t seed, bool exclusive) {
  Knobs knobs = directed_knobs();
  Env env(knobs, seed, "compack_first");
  if (!start(env)) return false;
  int owner = 100;
  int requester = 101;
  Addr b = env.address(600, 0x12, 3);
  env.caches[owner]->store(b);
  env.drain();
  env.knobs.extra_to_home[owner] = 200;
  if (exclusive) {
    env.caches[requester]->store(b);
  } else {
    env.caches[requester]->load(b);
  }
  env.drain();
  if (env.model.cover(COV_COMPACK_FIRST) == 0) env.fail("the CompAck did not arrive first, scenario not reached");
  return finish(env, exclusive ? "CompAck before FwdAck on FwdGetM" : "CompAck before FwdAck on FwdGetS");
}

// R5: Puts from sharers that keep their copies, and from a core holding nothing

bool hostile_puts(uint64_t seed) {
  Env env(directed_knobs(), seed, "hostile_puts");
  if (!start(env)) return false;
  Addr b = env.address(700, 0x21, 4);
  env.caches[1]->load(b);
  env.drain();
  env.caches[2]->load(b);
  env.drain();
  env.caches[1]->hostile_put(b, OP_PUTM);
  env.caches[2]->hostile_put(b, OP_PUTE);
  env.caches[3]->hostile_put(b, OP_PUTS);
  env.drain();
  if (env.model.counter(CNT_STALE) != 3) env.fail("the model did not count three stale Puts");
  env.caches[1]->store(b);
  env.drain();
  env.caches[4]->load(b);
  env.drain();
  env.check_registers();
  return finish(env, "PutM, PutE from sharers and PutS from a non-holder");
}

// R6: acknowledgements of an earlier tracker use, delayed and with a stale generation

bool duplicate_acks(uint64_t seed) {
  Env env(directed_knobs(), seed, "duplicate_acks");
  if (!start(env)) return false;
  Addr b = env.address(800, 0x61, 0);
  int first = 11;
  int second = 12;
  env.caches[first]->load(b);
  env.drain();
  env.caches[second]->load(b);
  env.drain();

  // Duplicate the first sharer's InvAck, to arrive after its tracker retired
  bool armed = true;
  env.snoop_hook = [&](const Message& msg) {
    if (armed && msg.opcode == OP_INV && msg.dst == first) {
      Message dup;
      dup.opcode = OP_INVACK;
      dup.src = first;
      dup.dst = env.knobs.home_id;
      dup.tracker = msg.tracker;
      dup.gen = msg.gen;
      dup.addr = msg.addr;
      env.schedule_duplicate(dup, 400);
      armed = false;
    }
  };
  env.caches[20]->store(b);
  env.drain();
  env.caches[first]->load(b);
  env.caches[second]->load(b);
  env.drain();
  uint32_t rejected = env.model.counter(CNT_REJECT);

  // Make the first sharer answer the next GetM late, after stale acks
  env.knobs.extra_to_home[first] = 300;
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode == OP_INV && msg.dst == first) {
      Message stale;
      stale.opcode = OP_INVACK;
      stale.src = first;
      stale.dst = env.knobs.home_id;
      stale.tracker = msg.tracker;
      stale.gen = (msg.gen + 255) & 0xff;
      stale.addr = msg.addr;
      env.mesh.send(Channel::ResponseIn, stale, 2);
      Message other;
      other = stale;
      other.src = 30;
      other.gen = msg.gen;
      env.mesh.send(Channel::ResponseIn, other, 2);
    }
  };
  env.caches[21]->store(b);
  env.drain();
  std::printf("  rejected acknowledgements: %u before, %u after\n", rejected, env.model.counter(CNT_REJECT));
  if (env.model.counter(CNT_REJECT) < rejected + 2) env.fail("the stale acknowledgements were not all injected");
  env.check_registers();
  return finish(env, "delayed duplicate and stale-generation acks");
}

// Latency: lookup and first outbound flit

bool latency(uint64_t seed) {
  Knobs knobs = directed_knobs();
  Env env(knobs, seed, "latency");
  if (!start(env)) return false;

  // Measure isolated requests on free ports for ReadSend, FwdGetS and PutAck
  for (int index = 0; index < 24; ++index) {
    int core = index;
    Addr b = env.address(10 + index, 0x80, 0);
    env.caches[core]->load(b);
    env.drain();
    env.caches[core + 30]->load(b);
    env.drain();
    env.caches[core + 60]->load(env.address(40 + index, 0x81, 1));
    env.drain();
    env.caches[core + 60]->evict(env.address(40 + index, 0x81, 1));
    env.drain();
  }
  int lookup = *std::max_element(env.stats.lookup_latency.begin(), env.stats.lookup_latency.end());
  int lookup_min = *std::min_element(env.stats.lookup_latency.begin(), env.stats.lookup_latency.end());
  std::map<Port, int> worst;
  for (const auto& sample : env.stats.first_flit) worst[sample.port] = std::max(worst[sample.port], sample.latency);
  std::printf("  request in to decision: %d to %d cycles over %zu requests (ingress 1 + lookup 5 allowed)\n",
              lookup_min, lookup, env.stats.lookup_latency.size());
  for (const auto& [port, cycles] : worst) {
    std::printf("  request in to first flit on %s: %d cycles (8 allowed)\n", port_name(port), cycles);
    if (cycles > 8) env.fail(std::string("first flit on ") + port_name(port) + " took " + std::to_string(cycles));
  }
  if (lookup > 6) env.fail("lookup took " + std::to_string(lookup - 1) + " cycles after ingress");
  if (worst.size() != 3) env.fail("not every outbound port was measured");

  // With concurrent writebacks on the LLC port, cycles lost to other commands are excluded
  env.stats.first_flit.clear();
  int issued = 0;
  while (issued < 400 && env.failures() < 50) {
    for (int core = 64; core < 128; ++core) {
      if (!env.chance(0.02)) continue;
      Cache& cache = *env.caches[core];
      if (cache.outstanding() >= 2) continue;
      Addr a = env.address(100 + core, 0x90 + env.random(0, 3), env.random(0, 7));
      if (env.chance(0.5) ? cache.store(a) : cache.evict_any()) ++issued;
    }
    if (env.chance(0.05)) {
      int core = env.random(0, 63);
      if (env.caches[core]->outstanding() == 0) env.caches[core]->load(env.address(env.random(500, 900), 0x91 + issued, 0));
    }
    env.step();
  }
  env.drain();
  int worst_free = 0;
  int worst_raw = 0;
  for (const auto& sample : env.stats.first_flit) {
    if (sample.port != Port::Llc) continue;
    worst_raw = std::max(worst_raw, sample.latency);
    worst_free = std::max(worst_free, sample.latency - sample.busy);
  }
  std::printf("  with concurrent writebacks: first LLC command after %d cycles, %d without cycles the port was busy,"
              " %zu samples\n",
              worst_raw, worst_free, env.stats.first_flit.size());
  if (env.stats.first_flit.empty()) env.fail("no request was measured beside the writebacks");
  if (worst_free > 8) env.fail("first LLC command took more than 8 cycles of a free port");
  return finish(env, "lookup and first-flit latency");
}

// Throughput of conflict-free GetS and GetM with LLC hits

enum class SetChoice { All, OneBank, StrideOfFour, Random, BankRuns };

struct SweepPoint {
  const char* name;
  int compack_delay;
  SetChoice sets;

  // Requests of the stream, GetS and GetM in turn or GetS alone
  int requests = 4000;
  bool loads_only = false;

  // Ceiling of the target below the requirement's one request per cycle
  double ceiling = 1.0;

  // Lookups of each run in bank 0, and of the lookups in banks 1, 2 and 3 in turn that follow each run
  int run = 0;
  int others = 1;
};

// Requests of a random-set stream. A cycle lost now and then, as after a long run of requests to one bank, must
// show in the window of nearly every seed.
constexpr int kRandomSetRequests = 12800;

// Share of the lookups that a stream of fixed shape puts in its busiest bank
double intended_share(const SweepPoint& point) {
  switch (point.sets) {
    case SetChoice::OneBank:
      return 1.0;
    case SetChoice::BankRuns:
      return static_cast<double>(point.run) / static_cast<double>(point.run + point.others);
    default:
      return 1.0 / kArrayBanks;
  }
}

bool throughput_point(uint64_t seed, const SweepPoint& point) {
  Knobs knobs = directed_knobs();
  knobs.llc_latency_min = knobs.llc_latency_max = 8;
  knobs.mesh_base = 4;
  knobs.watchdog = 50000;
  for (int core = 0; core < kCores; ++core) knobs.extra_to_home[core] = point.compack_delay;
  Env env(knobs, seed, "throughput");
  if (!start(env)) return false;

  // Sets in a fixed order, all of them, those of bank 0 or every fourth
  std::vector<int> sets;
  for (int set = 0; set < kSets; ++set) {
    bool wanted = point.sets == SetChoice::All || point.sets == SetChoice::Random ||
                  (point.sets == SetChoice::OneBank && bank_of(set) == 0) ||
                  (point.sets == SetChoice::StrideOfFour && set % 4 == 0);
    if (wanted) sets.push_back(set);
  }
  int requests = point.requests;
  if (point.sets != SetChoice::BankRuns) {
    requests = std::min(requests, static_cast<int>(sets.size()) * kStreamRegionsPerSet);
  }

  // Sets of each bank in order, for runs in bank 0
  std::vector<std::vector<int>> bank_sets = sets_by_bank();

  // Draw random sets from a generator of their own, so that the stream depends on the seed alone
  std::mt19937_64 draws(seed * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(point.compack_delay));
  std::vector<int> regions(kSets, 0);
  auto next_set = [&](int issued) {
    if (point.sets == SetChoice::BankRuns) {
      int group = issued / (point.run + point.others);
      int place = issued % (point.run + point.others);
      if (place < point.run) {
        const auto& order = bank_sets[0];
        return order[static_cast<size_t>(group * point.run + place) % order.size()];
      }
      int other = group * point.others + place - point.run;
      const auto& order = bank_sets[static_cast<size_t>(1 + other % 3)];
      return order[static_cast<size_t>(other / 3) % order.size()];
    }
    if (point.sets != SetChoice::Random) return sets[static_cast<size_t>(issued) % sets.size()];
    int set;
    do {
      set = std::uniform_int_distribution<int>(0, kSets - 1)(draws);
    } while (regions[static_cast<size_t>(set)] >= kStreamRegionsPerSet);
    return set;
  };

  // Decision and retirement of every request, by block, since no block is requested twice
  std::vector<std::pair<uint64_t, Addr>> decisions;
  std::map<Addr, uint64_t> retired;
  std::map<Addr, int> set_of;
  env.decision_hook = [&](const Decision& d) {
    if (!d.parked && is_request(d.opcode)) decisions.push_back({env.cycle(), d.addr});
  };
  env.model.on_retire([&](const RetireInfo& info) { retired[info.addr] = info.retired; });

  // Keep request in offered a header in every cycle, from the cores in turn
  int issued = 0;
  int core = 0;
  uint64_t start_cycle = env.cycle();
  while (issued < requests && !env.failed()) {
    for (int slot = 0; slot < 2 && issued < requests; ++slot) {
      if (env.mesh.request_port.size() >= 8) break;
      int set = next_set(issued);
      int& count = regions[static_cast<size_t>(set)];
      if (count >= kStreamRegionsPerSet) {
        env.fail("set " + std::to_string(set) + " would take more than " + std::to_string(kStreamRegionsPerSet) +
                 " regions of the stream");
        break;
      }
      Addr a = env.address(set, static_cast<uint32_t>(0x1000 + count), 0);
      bool load = point.loads_only || issued % 2 == 0;
      bool ok = load ? env.caches[core]->load(a, 1) : env.caches[core]->store(a, 1);
      if (!ok) {
        env.fail("core " + std::to_string(core) + " refused a request for the new block " + hex(a));
        break;
      }
      core = (core + 1) % kCores;
      ++count;
      set_of[a] = set;
      ++issued;
    }
    env.step();
  }
  env.drain(200000);
  uint64_t cycles = env.cycle() - start_cycle;

  // Every request decided once and retired
  if (decisions.size() != static_cast<size_t>(issued) || retired.size() != static_cast<size_t>(issued)) {
    env.fail(std::to_string(issued) + " requests issued, " + std::to_string(decisions.size()) + " decided and " +
             std::to_string(retired.size()) + " retired");
  }

  // Window from the 500th decided request over whole pools of requests, ending at or before the 500th from last
  if (decisions.size() < 2 * kWindowMargin + kPoolRequests) {
    env.fail("only " + std::to_string(decisions.size()) + " requests decided, too few for the window");
    return finish(env, point.name);
  }
  std::vector<uint64_t> decision_cycles;
  for (const auto& decision : decisions) decision_cycles.push_back(decision.first);
  ThroughputWindow measured_window = throughput_window(decision_cycles);
  size_t first = measured_window.first;
  size_t last = measured_window.last;
  uint64_t window = measured_window.cycles;
  double rate = measured_window.rate;
  double occupancy_sum = 0.0;
  size_t measured = 0;
  for (size_t index = first; index <= last; ++index) {
    auto it = retired.find(decisions[index].second);
    if (it == retired.end()) {
      env.fail("request for " + hex(decisions[index].second) + " never retired");
      continue;
    }
    occupancy_sum +=
        static_cast<double>(it->second + kAcceptToRetire - (decisions[index].first - kIssueToDecision));
    ++measured;
  }
  double occupancy = measured ? occupancy_sum / static_cast<double>(measured) : 0.0;
  double target = std::min(point.ceiling, 64.0 / std::max(occupancy, 1.0));
  double pass_line = target - 1.0 / static_cast<double>(window);

  // Longest run of decisions in one bank, lookups of each bank, and gaps between decisions in the window
  size_t longest_run = 0;
  size_t run = 0;
  int run_bank = -1;
  size_t gaps = 0;
  uint64_t first_gap = 0;
  std::array<size_t, kArrayBanks> bank_lookups{};
  for (size_t index = first; index <= last; ++index) {
    auto it = set_of.find(decisions[index].second);
    int bank = it == set_of.end() ? -1 : bank_of(it->second);
    if (index > first && bank >= 0) ++bank_lookups[static_cast<size_t>(bank)];
    run = bank >= 0 && bank == run_bank ? run + 1 : 1;
    run_bank = bank;
    longest_run = std::max(longest_run, run);
    if (index > first && decisions[index].first - decisions[index - 1].first > 1) {
      if (!gaps) first_gap = decisions[index - 1].first;
      ++gaps;
    }
  }

  std::printf("  %-22s CompAck delay %3d: occupancy %6.1f cycles, throughput %.4f, target %.4f, pass line %.4f"
              " (%zu requests over %llu cycles)\n",
              point.name, point.compack_delay, occupancy, rate, target, pass_line, last - first,
              static_cast<unsigned long long>(window));

  // Share of the busiest bank over the requests the rate counts
  size_t counted = last - first;
  size_t busiest = static_cast<size_t>(
      std::max_element(bank_lookups.begin(), bank_lookups.end()) - bank_lookups.begin());
  double share = static_cast<double>(bank_lookups[busiest]) / static_cast<double>(counted);
  double intended = intended_share(point);

  std::printf("   longest one-bank run %zu requests, bank %zu share %.4f", longest_run, busiest, share);
  if (point.sets != SetChoice::Random) std::printf(" (intended %.4f)", intended);
  std::printf(", %zu gaps between decisions", gaps);
  if (gaps) std::printf(", first after the decision at cycle %llu", static_cast<unsigned long long>(first_gap));
  std::printf("\n");
  const char* ports[5] = {"request in", "snoop out", "response out", "LLC request", "response in"};
  std::printf("   port use:");
  for (int port = 0; port < 5; ++port) {
    std::printf(" %s %.2f", ports[port], static_cast<double>(env.stats.flits[port]) / static_cast<double>(cycles));
  }
  std::printf(" flits per cycle\n");
  if (env.model.cover(COV_BLOCK_EVICT_S) || env.model.cover(COV_BLOCK_EVICT_EM) || env.model.cover(COV_REGION_EVICT) ||
      env.model.cover(COV_FORWARD)) {
    env.fail("the stream was not conflict-free: it evicted or forwarded");
  }

  // Hold a stream of fixed shape to the lookups that the shape puts in the busiest bank over the window, within one
  // request either way. The count comes from the shape because a window that cuts a long run does not have the
  // intended share. Sets drawn at random have no shape.
  if (point.sets != SetChoice::Random) {
    size_t expected_lookups = 0;
    for (size_t index = first + 1; index <= last; ++index) {
      if (bank_of(next_set(static_cast<int>(index))) == static_cast<int>(busiest)) ++expected_lookups;
    }
    size_t busiest_lookups = bank_lookups[busiest];
    if (busiest_lookups > expected_lookups + 1 || busiest_lookups + 1 < expected_lookups) {
      env.fail(std::string(point.name) + ": busiest bank took " + std::to_string(busiest_lookups) +
               " of the window's lookups, not the " + std::to_string(expected_lookups) + " of the stream's shape");
    }
  }

  // Check the shape itself over whole repeats, so that it has the share its name gives
  if (point.sets == SetChoice::BankRuns) {
    int repeats = 3;
    int in_bank0 = 0;
    for (int index = 0; index < repeats * (point.run + point.others); ++index) {
      if (bank_of(next_set(index)) == 0) ++in_bank0;
    }
    if (in_bank0 != repeats * point.run) {
      env.fail(std::string(point.name) + ": " + std::to_string(in_bank0) + " lookups in bank 0 over " +
               std::to_string(repeats) + " repeats of the shape, not " + std::to_string(repeats * point.run));
    }
  }
  if (rate < pass_line) {
    env.fail(std::string(point.name) + ": throughput " + std::to_string(rate) + " below the pass line " +
             std::to_string(pass_line));
  }
  return finish(env, point.name);
}

bool throughput(uint64_t seed) {
  static const SweepPoint points[] = {
      {"occupancy about 32", 9, SetChoice::All},
      {"occupancy about 60", 37, SetChoice::All},
      {"occupancy about 64", 41, SetChoice::All},
      {"occupancy about 96", 73, SetChoice::All},
      {"occupancy about 128", 105, SetChoice::All},
      {"occupancy about 192", 169, SetChoice::All},
      {"stride of four sets", 11, SetChoice::StrideOfFour},
      {"random sets, about 30", 7, SetChoice::Random, kRandomSetRequests, true},
      {"random sets, about 58", 35, SetChoice::Random, kRandomSetRequests, true},
      {"one-bank stream", 11, SetChoice::OneBank, 4000, false, 0.5},
      {"bank 0 share 1/2", 7, SetChoice::BankRuns, 4000, true, 1.0, 1},
      {"bank 0 share 2/3", 7, SetChoice::BankRuns, 4000, true, 0.75, 2},
  };
  bool ok = true;
  for (const auto& point : points) ok &= throughput_point(seed, point);
  return ok;
}

// Streams with most of their lookups in bank 0, held to the requirement's rate
bool throughput_bank(uint64_t seed) {
  static const SweepPoint points[] = {
      {"bank 0 share 2/3", 7, SetChoice::BankRuns, 4000, true, 1.0, 2},
      {"bank 0 share 3/4", 7, SetChoice::BankRuns, 4000, true, 1.0, 3},
      {"bank 0 share 8/9", 7, SetChoice::BankRuns, 4000, true, 1.0, 8},
      {"bank 0 share 20/40", 7, SetChoice::BankRuns, 4000, true, 1.0, 20, 20},
      {"one-bank stream", 11, SetChoice::OneBank},
  };

  // Run every point, so that each rate is printed after a failure
  bool ok = true;
  for (const auto& point : points) ok &= throughput_point(seed, point);
  return ok;
}

// Test list

struct TestCase {
  const char* name;
  std::function<bool(uint64_t)> run;
};

std::vector<TestCase> tests() {
  std::vector<TestCase> list = {
      {"random",
       [](uint64_t seed) {
         RandomPlan plan;
         plan.chase_folds = true;
         plan.lock_bursts = true;
         plan.staged_folds = true;
         plan.races = {RACE_VICTIM_SHARER, RACE_PUTM_BACKINV, RACE_PUT_FORWARD, RACE_MERGE_LOCKED,
                       RACE_FOLD_AFTER_INV, RACE_DEMOTION_PUT, RACE_UPGRADE_INV, RACE_ALTERNATING,
                       RACE_LOCKED_SET};
         return random_traffic(seed, plan, "random");
       }},
      {"random_quiet",
       [](uint64_t seed) {
         RandomPlan plan;
         plan.hostile = false;
         plan.backpressure = false;
         plan.require_covers = false;
         plan.chase_folds = true;
         plan.lock_bursts = true;
         plan.staged_folds = true;
         plan.races = {RACE_VICTIM_SHARER, RACE_PUTM_BACKINV, RACE_PUT_FORWARD, RACE_MERGE_LOCKED, RACE_FOLD_AFTER_INV,
                       RACE_DEMOTION_PUT, RACE_UPGRADE_INV, RACE_ALTERNATING, RACE_LOCKED_SET};
         return random_traffic(seed, plan, "random_quiet");
       }},
      {"ecc_random",
       [](uint64_t seed) {
         RandomPlan plan;
         plan.sets = 24;
         plan.regions_per_set = 4;
         plan.require_covers = false;
         plan.chase_folds = true;
         plan.lock_bursts = true;
         EccRandomHooks hooks = ecc_random_hooks();
         plan.each_cycle = hooks.each_cycle;
         plan.at_end = hooks.at_end;
         return random_traffic(seed, plan, "ecc_random");
       }},
      {"same_set",
       [](uint64_t seed) {
         bool ok = true;
         for (int gap = 1; gap <= 4; ++gap) ok &= same_set_extension_then_put(seed, gap);
         for (int gap = 1; gap <= 4; ++gap) ok &= same_set_two_misses(seed, gap);
         for (int gap = 1; gap <= 4; ++gap) ok &= same_set_fold_then_lookup(seed, gap);
         return ok;
       }},
      {"same_block",
       [](uint64_t seed) {
         bool ok = true;
         for (int gap = 1; gap <= 4; ++gap) ok &= same_block(seed, gap, false);
         for (int gap = 1; gap <= 4; ++gap) ok &= same_block(seed, gap, true);
         return ok;
       }},
      {"retry_full",
       [](uint64_t seed) {
         bool ok = true;
         for (int requesters : {11, 2, 4, 10, 33}) ok &= hot_block(seed, requesters, false);
         ok &= hot_block(seed, 48, true);
         return ok;
       }},
      {"compack_first", [](uint64_t seed) { return compack_first(seed, false) & compack_first(seed, true); }},
      {"hostile_puts", hostile_puts},
      {"duplicate_acks", duplicate_acks},
      {"fold_ahead",
       [](uint64_t seed) {
         bool ok = true;
         for (FoldAhead ahead : {FoldAhead::TargetPut, FoldAhead::LastFreeWay}) {
           for (int gap = 1; gap <= 2; ++gap) ok &= fold_after_same_set(seed, ahead, gap);
         }
         return ok;
       }},
      {"latency", latency},
      {"throughput", throughput},
      {"throughput_bank", throughput_bank},
  };
  for (const auto& race : race_tests()) list.push_back({race.name, race.run});
  for (const auto& race : murphi_tests()) list.push_back({race.name, race.run});
  for (const auto& test : mode_tests()) list.push_back({test.name, test.run});
  for (const auto& test : reset_tests()) list.push_back({test.name, test.run});
  for (const auto& test : compress_tests()) list.push_back({test.name, test.run});
  for (const auto& test : register_tests()) list.push_back({test.name, test.run});
  for (const auto& test : ecc_tests()) list.push_back({test.name, test.run});
  for (const auto& test : answer_tests()) list.push_back({test.name, test.run});
  for (const auto& test : bank_hold_tests()) list.push_back({test.name, test.run});
  return list;
}

// Groups that one make entry runs
const std::map<std::string, std::vector<std::string>>& groups() {
  static const std::map<std::string, std::vector<std::string>> table = {
      {"directed", {"same_set", "same_block", "retry_full", "compack_first", "hostile_puts", "duplicate_acks"}},
      {"perf", {"latency"}},
      {"folds", {"fold_ahead"}},
      {"murphi", {"murphi"}},
      {"murphi_reset_mode", {"murphi_reset_mode"}},
      {"early_invack", {"race_early_invack"}},
      {"throughput", {"throughput"}},
      {"modes", {"mode_registers", "mode_reset", "mode_flush_paced", "mode_traffic"}},
      {"errors", {"error_log", "early_answers", "held_answers", "zero_mask_invack"}},
      {"suite", {"random", "same_set", "same_block", "retry_full", "compack_first", "hostile_puts",
                 "duplicate_acks"}},
      {"quiet", {"random_quiet"}},
      {"races", {"race_victim_gets", "race_putm_backinv", "race_put_forward", "race_merge_locked",
                 "race_full_region", "race_demotion_put", "race_upgrade_inv", "race_alternating",
                 "race_locked_set"}},
      {"races16", {"race_full_region16"}},
      {"storm", {"storm_set", "storm_bank"}},
      {"registers", {"response_in_rejects", "response_in_framing", "register_map"}},
      {"ecc", {"ecc_single", "ecc_key_copy", "ecc_invalid_body", "ecc_log_fields", "ecc_log_both"}},
      {"ecc_recovery", {"ecc_key_lost", "ecc_body_block", "ecc_full_region", "ecc_several_ways", "ecc_locked_entry",
                        "ecc_grant_in_flight", "ecc_putm_recovery", "ecc_flush_step", "ecc_region_tracked",
                        "ecc_log_lost", "ecc_hostile_wbdata"}},
  };
  return table;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name;
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const char* arg = argv[index];
    if (!std::strncmp(arg, "+test=", 6)) name = arg + 6;
    if (!std::strncmp(arg, "+seed=", 6)) seed = std::strtoull(arg + 6, nullptr, 0);
    if (!std::strcmp(arg, "+verbose")) verbose = true;
    if (!std::strncmp(arg, "+operations=", 12)) run_operations = std::atoi(arg + 12);
    if (!std::strncmp(arg, "+sets=", 6)) run_sets = std::atoi(arg + 6);
    if (!std::strncmp(arg, "+mode=", 6)) {
      uint32_t value = static_cast<uint32_t>(std::strtoul(arg + 6, nullptr, 0));
      start_mode_set = true;
      start_mode.rlog = static_cast<int>((value & BZD_MODE_RLOG_MASK) >> BZD_MODE_RLOG_SHIFT);
      start_mode.hash = (value & BZD_MODE_HASH_MASK) != 0;
      start_mode.lazy = (value & BZD_MODE_LAZY_MASK) != 0;
    }
    if (!std::strncmp(arg, "+verilator+seed+", 16)) seed = std::strtoull(arg + 16, nullptr, 0);
  }

  // Select one test, a group, or all
  std::vector<std::string> selected;
  auto group = groups().find(name);
  for (const auto& test : tests()) {
    bool in_group = group != groups().end() &&
                    std::find(group->second.begin(), group->second.end(), test.name) != group->second.end();
    if (name == "all" || name == test.name || in_group) selected.push_back(test.name);
  }
  if (selected.empty()) {
    std::printf("unknown test '%s'\nTEST FAILED\n", name.c_str());
    return 1;
  }

  bool ok = true;
  for (const auto& test : tests()) {
    if (std::find(selected.begin(), selected.end(), test.name) == selected.end()) continue;
    std::printf("== %s, seed %llu\n", test.name, (unsigned long long)seed);
    bool passed = test.run(seed);
    std::printf("== %s %s\n", test.name, passed ? "PASS" : "FAIL");
    ok &= passed;
  }
  bzd::print_slice_measures();
  bzd::print_run_ack_delay();
  std::printf("TEST %s %s seed %llu\n", ok ? "PASSED" : "FAILED", name.c_str(), (unsigned long long)seed);
  return ok ? 0 : 1;
}
