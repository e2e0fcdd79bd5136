// Race cover points of random traffic

#include "bzd_cover.h"

#include <cstdio>
#include <iterator>

namespace bzd {

namespace {

// Cycles after a snoop during which a crossing message is still counted as crossing it
constexpr uint64_t kCrossWindow = 400;

// Cycles after a fold in which a lookup of the folded block counts
constexpr uint64_t kFoldLookupWindow = 4;

}  // namespace

const char* race_case_name(int race) {
  static const char* names[kNumRaceCases] = {
      "second sharer while its region is the victim",
      "PutM crossing a BackInv",
      "PutM or PutE crossing a forward",
      "merge target locked",
      "fold 1 to 4 cycles before a lookup of the block",
      "fold of a block left in EM by Invs",
      "demotion with the owner's Put in flight",
      "Upgrade crossing an Inv",
      "two cores alternating stores in one region",
      "every way of a set locked",
      "full 16-block region victim",
  };
  return names[race];
}

const char* race_impossible(int race, const Mode& mode) {
  switch (race) {
    case RACE_VICTIM_SHARER:
    case RACE_DEMOTION_PUT:
      if (mode.rlog == 0) return "plain sparse mode has no region entries";
      return nullptr;
    case RACE_MERGE_LOCKED:
    case RACE_FOLD_LOOKUP:
    case RACE_FOLD_AFTER_INV:
      if (mode.rlog == 0) return "plain sparse mode has no region entries to fold into";
      if (!mode.lazy) return "lazy merge is off, so no block entry is folded";
      return nullptr;
    case RACE_FULL_REGION16:
      if (mode.rlog < 4) return "a region holds fewer than 16 blocks";
      return nullptr;
    default: return nullptr;
  }
}

void RaceCover::attach(Env& env) {
  env_ = &env;
  folds_lost_ = env.model.folds_lost();
  env.watch_decisions([this](const Decision& d) { decision(d); });
  env.watch_snoops([this](const Message& msg) { snoop(msg); });
}

bool RaceCover::recent(const std::map<std::pair<int, Addr>, uint64_t>& sent, int core, Addr addr) const {
  auto it = sent.find({core, addr});
  return it != sent.end() && env_->cycle() - it->second <= kCrossWindow;
}

void RaceCover::snoop(const Message& msg) {
  uint64_t now = env_->cycle();
  switch (msg.opcode) {
    case OP_BACKINV:
      for (int index = 0; index < kGroupBlocks; ++index) {
        if ((msg.mask >> index) & 1) backinvs_[{msg.dst, group_base(msg.addr) + static_cast<Addr>(index)}] = now;
      }
      break;
    case OP_FWDGETS:
    case OP_FWDGETM: forwards_[{msg.dst, msg.addr}] = now; break;
    case OP_INV: {
      invs_[{msg.dst, msg.addr}] = now;
      auto evicted = evicted_blocks_.find(msg.addr);
      if (evicted == evicted_blocks_.end() || now - evicted->second > kCrossWindow) owned_after_inv_.insert(msg.addr);
      break;
    }
    default: break;
  }
}

void RaceCover::decision(const Decision& d) {
  const RefModel& model = env_->model;
  uint64_t now = env_->cycle();
  const int rlog = model.mode().rlog;

  // Victims, folds and lookups of folded blocks
  if (d.evict && d.victim_region) {
    region_victims_[d.victim_addr] = d.victim_owner;
    if (__builtin_popcount(d.victim_mask) == 16) ++counts_[RACE_FULL_REGION16];
  }
  if (d.evict && !d.victim_region) evicted_blocks_[d.victim_addr] = now;
  if (d.fold) {
    folds_.push_back({now, d.victim_addr});
    if (owned_after_inv_.count(d.victim_addr)) ++counts_[RACE_FOLD_AFTER_INV];
  }
  for (const auto& [cycle, block] : folds_) {
    if (d.addr == block && now > cycle && now - cycle <= kFoldLookupWindow) ++counts_[RACE_FOLD_LOOKUP];
  }
  while (!folds_.empty() && now - folds_.front().first > kFoldLookupWindow) folds_.erase(folds_.begin());
  if (model.folds_lost() != folds_lost_) {
    counts_[RACE_MERGE_LOCKED] += model.folds_lost() - folds_lost_;
    folds_lost_ = model.folds_lost();
  }
  if (!is_request(d.opcode)) return;

  // Requests that meet a region victim of another owner
  for (auto it = region_victims_.begin(); it != region_victims_.end();) {
    it = model.region_evicting(it->first) ? std::next(it) : region_victims_.erase(it);
  }
  bool get = d.opcode == OP_GETS || d.opcode == OP_GETM || d.opcode == OP_UPGRADE;
  if (get) {
    for (const auto& [base, owner] : region_victims_) {
      if (same_region(base, d.addr, rlog) && owner != d.src) {
        ++counts_[RACE_VICTIM_SHARER];
        break;
      }
    }
  }

  // Puts that cross a BackInv or a forward
  bool put = d.opcode == OP_PUTE || d.opcode == OP_PUTM;
  bool late = d.parked || d.stale;
  if (d.opcode == OP_PUTM && late &&
      (model.evicting_from(d.addr, d.src) || recent(backinvs_, d.src, d.addr))) {
    ++counts_[RACE_PUTM_BACKINV];
  }
  if (put && late && (model.forward_pending(d.addr, d.src) || recent(forwards_, d.src, d.addr))) {
    ++counts_[RACE_PUT_FORWARD];
    auto demoted = demotions_.find(d.addr);
    if (demoted != demotions_.end() && now - demoted->second <= kCrossWindow) ++counts_[RACE_DEMOTION_PUT];
  }
  if (d.opcode == OP_UPGRADE && late && (model.awaits(d.addr, d.src) || recent(invs_, d.src, d.addr))) {
    ++counts_[RACE_UPGRADE_INV];
  }
  if (d.parked && model.set_fully_locked(d.set)) ++counts_[RACE_LOCKED_SET];
  if (d.parked) return;

  // Outcomes of decided requests
  if (d.demotion) demotions_[d.addr] = now;
  if (d.opcode != OP_GETM && d.opcode != OP_UPGRADE) owned_after_inv_.erase(d.addr);
  if (d.opcode == OP_GETM || d.opcode == OP_UPGRADE) {
    auto inserted = region_writers_.emplace(region_base(d.addr, rlog), std::make_pair(-1, -1));
    auto& writers = inserted.first->second;
    if (writers.first != d.src) {
      if (writers.second == d.src) ++counts_[RACE_ALTERNATING];
      writers = {d.src, writers.first};
    }
  }
}

void RaceCover::check(Env& env) const {
  std::printf("  race cover points:\n");
  for (int race = 0; race < kNumRaceCases; ++race) {
    bool wanted = required_.count(race) != 0;
    std::printf("    %-50s %6llu%s\n", race_case_name(race), static_cast<unsigned long long>(counts_[race]),
                wanted ? "" : "  (not configured)");
  }
  for (int race : required_) {
    if (counts_[static_cast<size_t>(race)] == 0) {
      env.fail(std::string("race cover point not reached: ") + race_case_name(race));
    }
  }
}

}  // namespace bzd
