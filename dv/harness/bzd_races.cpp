// Brazos-DIR race and storm tests

#include "bzd_races.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "bzd_cover.h"
#include "bzd_env.h"
#include "bzd_regs.h"

namespace bzd {

namespace {

constexpr int kLockHold = kLongestHold;

}  // namespace

void Covers::check(Env& env) const {
  std::printf("  cover points:");
  const char* separator = " ";
  for (const auto& [name, count] : counts_) {
    std::printf("%s%s %llu", separator, name.c_str(), static_cast<unsigned long long>(count));
    separator = ", ";
  }
  std::printf("\n");
  for (const auto& [name, count] : counts_) {
    if (count == 0) env.fail("cover point not reached: " + name);
  }
}

// Fixed latencies, so that a hook can place a message between two others
Knobs race_knobs() {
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

bool start_race(Env& env) {
  env.reset();
  return env.wait_ready();
}

bool finish_race(Env& env, const Covers& covers, const std::string& what, uint64_t limit) {
  env.drain(limit);
  env.report_delays();
  covers.check(env);
  env.check_registers();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what.c_str());
  return ok;
}

void expect_state(Env& env, int core, Addr addr, LineState want, const char* what) {
  static const char* names[] = {"I", "S", "E", "M"};
  LineState seen = env.caches[core]->state(addr);
  if (seen != want) {
    env.fail(std::string(what) + ": core " + std::to_string(core) + " holds " + hex(addr) + " in " +
             names[static_cast<int>(seen)] + ", expected " + names[static_cast<int>(want)]);
  }
}

// Check that the LLC holds the last store of a block once nothing caches it dirty
void expect_memory(Env& env, Addr addr, const char* what) {
  auto golden = env.golden.find(addr);
  BlockData want = golden == env.golden.end() ? LlcBank::initial(addr) : golden->second;
  if (env.llc.read(addr) != want) env.fail(std::string(what) + ": the LLC lost the last store of " + hex(addr));
}

// Read a block from a fresh core, whose fill is checked against the last store
void reload(Env& env, int core, Addr addr) {
  env.caches[core]->load(addr);
  env.drain();
}

// Fill the free ways of a set, leaving keep ways free, with entries whose CompAck is held back, so their ways stay
// locked and the next miss must take the one unlocked entry
void lock_free_ways(Env& env, int set, int first_core, uint32_t upper, int keep) {
  int free = kWays - env.model.set_occupancy(set) - keep;
  std::printf("  locking %d ways of set %d for %d cycles\n", free, set, kLockHold);
  for (int index = 0; index < free; ++index) {
    int core = first_core + index;
    env.knobs.extra_to_home[core] = kLockHold;
    env.caches[core]->load(env.address(set, upper + static_cast<uint32_t>(index), 0), 2);
    env.step();
  }
  env.run(60);
  if (env.model.set_occupancy(set) != kWays - keep) {
    env.fail("setup: set " + std::to_string(set) + " holds " + std::to_string(env.model.set_occupancy(set)) +
             " entries");
  }
}

// Make a block entry EM{owner} with the owner in M and no region entry of the owner
void make_block_owner(Env& env, int owner, int helper, Addr addr) {
  env.caches[owner]->load(addr);
  env.drain();
  env.caches[helper]->load(addr);
  env.drain();
  env.caches[owner]->store(addr);
  env.drain();
  if (env.model.record(addr).state != DirState::EM) env.fail("setup: block is " + env.model.record(addr).str());
}

namespace {

constexpr uint64_t kStormBound = 4000;
constexpr int kAckBound = 200;
constexpr int kRetryEntries = 32;
// Requests and acknowledgements as request in and response in accept them. The mesh hands messages to each port
// in order, so the message that leaves a port's queue is the next one that the port accepts.
class PortWatch {
 public:
  explicit PortWatch(Env& env) : env_(env) {}

  std::function<void(const Message&, uint64_t)> on_request;
  std::function<void(const Message&, uint64_t)> on_response;

  void step() {
    env_.mesh.deliver(env_.cycle());
    uint64_t cycle = env_.cycle();
    size_t requests = env_.mesh.request_port.size();
    size_t responses = env_.mesh.response_port.size();
    Message request = requests ? env_.mesh.request_port.front() : Message{};
    Message response = responses ? env_.mesh.response_port.front() : Message{};
    uint64_t request_flits = env_.stats.flits[0];
    uint64_t response_flits = env_.stats.flits[4];
    env_.step();
    follow(request_, requests, env_.mesh.request_port.size(), request, env_.stats.flits[0] - request_flits, cycle,
           on_request);
    follow(response_, responses, env_.mesh.response_port.size(), response, env_.stats.flits[4] - response_flits,
           cycle, on_response);
  }

  bool quiet() const {
    if (!env_.model.quiet() || env_.mesh.in_flight() || env_.llc.busy() || !env_.mesh.request_port.empty() ||
        !env_.mesh.response_port.empty()) {
      return false;
    }
    for (const auto& cache : env_.caches) {
      if (cache->outstanding()) return false;
    }
    return true;
  }

 private:
  struct Presented {
    Message msg;
    int flits = 0;
    uint64_t head = 0;
  };

  void follow(std::deque<Presented>& presented, size_t before, size_t after, const Message& front, uint64_t flits,
              uint64_t cycle, const std::function<void(const Message&, uint64_t)>& accepted) {
    if (after + 1 == before) presented.push_back({front, message_flits(front.opcode), 0});
    if (!flits) return;
    if (presented.empty()) {
      env_.fail("port watch: a flit was accepted from no message");
      return;
    }
    Presented& current = presented.front();
    if (current.flits == message_flits(current.msg.opcode)) current.head = cycle;
    if (--current.flits == 0) {
      if (accepted) accepted(current.msg, current.head);
      presented.pop_front();
    }
  }

  Env& env_;
  std::deque<Presented> request_;
  std::deque<Presented> response_;
};

// Acceptance to completion of every request: the requester's CompAck, or the PutAck of a Put
class CompletionTimer {
 public:
  CompletionTimer(Env& env, PortWatch& watch) : env_(env) {
    watch.on_request = [this](const Message& msg, uint64_t head) {
      if (msg.opcode == OP_GETS || msg.opcode == OP_GETM || msg.opcode == OP_UPGRADE) open_[{msg.src, msg.addr}] = head;
      ++accepted_;
    };
    watch.on_response = [this](const Message& msg, uint64_t) {
      if (msg.opcode != OP_COMPACK) return;
      auto it = open_.find({msg.src, msg.addr});
      if (it == open_.end()) return;
      record(env_.cycle() - 1 - it->second, msg.addr, "CompAck");
      open_.erase(it);
    };
    env.model.on_match([this](const MatchInfo& info) {
      env_.note_progress();
      if (info.opcode == OP_PUTACK && info.port == Port::Response) record(info.cycle - info.accepted, 0, "PutAck");
    });
  }

  // Requests for one block are served one at a time, so a burst of them is timed apart from the storm
  Addr apart = ~Addr{0};
  uint64_t worst_apart = 0;

  void record(uint64_t cycles, Addr addr, const char* how) {
    ++completed_;
    if (addr == apart) {
      worst_apart = std::max(worst_apart, cycles);
      return;
    }
    if (cycles > worst_) {
      worst_ = cycles;
      worst_addr_ = addr;
      worst_how_ = how;
      worst_cycle_ = env_.cycle();
    }
  }

  uint64_t worst() const { return worst_; }
  uint64_t completed() const { return completed_; }
  uint64_t accepted() const { return accepted_; }
  size_t open() const { return open_.size(); }
  void report() const {
    std::printf("  %llu requests accepted, %llu completed, worst acceptance to completion %llu cycles (%s of %s, "
                "cycle %llu)\n",
                static_cast<unsigned long long>(accepted_), static_cast<unsigned long long>(completed_),
                static_cast<unsigned long long>(worst_), worst_how_, hex(worst_addr_).c_str(),
                static_cast<unsigned long long>(worst_cycle_));
  }

 private:
  Env& env_;
  std::map<std::pair<int, Addr>, uint64_t> open_;
  uint64_t worst_ = 0;
  Addr worst_addr_ = 0;
  const char* worst_how_ = "none";
  uint64_t worst_cycle_ = 0;
  uint64_t completed_ = 0;
  uint64_t accepted_ = 0;
};

// A second sharer arrives while its region is the chosen victim

bool victim_gets(uint64_t seed, int gap, bool present) {
  char what[96];
  std::snprintf(what, sizeof what, "GetS %d cycles behind its region's eviction, %s block", gap,
                present ? "present" : "absent");
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "race_victim_gets");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("region victim chosen");
  covers.want("GetS decided 1 to 4 cycles after the eviction");
  covers.want("GetS parked behind the region lock");
  covers.want("GetS decided after the lock");
  int set = 40 + gap + (present ? 0 : 8);
  int owner = 3;
  int miss = 90;
  int second = 91;

  // Give the owner a region of four blocks, one of them dirty
  for (int block = 0; block < 4; ++block) env.caches[owner]->load(env.address(set, 0x60, block));
  env.drain();
  env.caches[owner]->store(env.address(set, 0x60, 1));
  lock_free_ways(env, set, 40, 0x100);

  Addr base = env.address(set, 0x60, 0);
  Addr target = env.address(set, 0x60, present ? 1 : 6);
  uint64_t evicted = 0;
  uint64_t first = 0;
  uint64_t final = 0;
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_addr == base && !evicted) {
      evicted = env.cycle();
      covers.hit("region victim chosen");
    }
    if (d.src != second || d.addr != target) return;
    if (!first) {
      first = env.cycle();
      if (evicted && first > evicted && first - evicted <= 4) covers.hit("GetS decided 1 to 4 cycles after the eviction");
    }
    if (d.parked && env.model.block_locked(d.addr)) covers.hit("GetS parked behind the region lock");
    if (!d.parked) {
      final = env.cycle();
      if (d.hit == HIT_NONE) covers.hit("GetS decided after the lock");
    }
  };

  // Miss that evicts the owner's region, then the second core's GetS
  env.caches[miss]->load(env.address(set, 0x200, 0), 2);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[second]->load(target, 2);
  env.drain();
  std::printf("  eviction decided in cycle %llu, GetS first decided %lld cycles later, finally after %lld\n",
              static_cast<unsigned long long>(evicted), static_cast<long long>(first - evicted),
              static_cast<long long>(final - evicted));
  expect_state(env, second, target, LineState::E, "GetS behind an evicted region");
  expect_state(env, owner, target, LineState::I, "owner after its region eviction");
  expect_memory(env, env.address(set, 0x60, 1), "dirty block of the evicted region");
  return finish_race(env, covers, what);
}

// A PutM crosses a directory-induced invalidation

enum class Cross { Block, RegionSameBlock, RegionLaterBlock };

bool putm_backinv(uint64_t seed, Cross cross) {
  static const char* names[] = {"block victim", "region victim, PutM of the snooped block",
                                "region victim, PutM of a block not yet snooped"};
  std::string what = std::string("PutM crossing a BackInv, ") + names[static_cast<int>(cross)];
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_putm_backinv");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("PutM sent with a BackInv in flight");
  covers.want("WbData from the writeback buffer");
  covers.want("PutM parked behind the eviction");
  covers.want("PutM decided stale");
  int set = 70 + static_cast<int>(cross);
  int owner = 12;
  std::vector<Addr> blocks;
  if (cross == Cross::Block) {
    blocks.push_back(env.address(set, 0x61, 2));
    make_block_owner(env, owner, 13, blocks[0]);
  } else {
    for (int block = 0; block < 4; ++block) {
      blocks.push_back(env.address(set, 0x61, block));
      env.caches[owner]->store(blocks.back());
    }
    env.drain();
  }
  lock_free_ways(env, set, 40, 0x100);

  // Evict the crossing block from the owner's cache as soon as the first BackInv leaves the slice
  Addr put = 0;
  uint64_t writebacks = env.model.cover(COV_WRITEBACK);
  env.snoop_hook = [&](const Message& msg) {
    if (put || msg.opcode != OP_BACKINV || msg.dst != owner) return;
    put = cross == Cross::RegionLaterBlock ? blocks.back() : group_base(msg.addr) + __builtin_ctz(msg.mask);
    if (env.caches[owner]->state(put) == LineState::M && env.caches[owner]->evict(put, 1)) {
      covers.hit("PutM sent with a BackInv in flight");
    }
  };
  env.decision_hook = [&](const Decision& d) {
    if (d.opcode != OP_PUTM || d.src != owner || d.addr != put) return;
    if (d.parked && env.model.block_locked(d.addr)) covers.hit("PutM parked behind the eviction");
    if (!d.parked && d.stale) covers.hit("PutM decided stale");
  };
  env.caches[90]->load(env.address(set, 0x200, 0), 2);
  env.drain();
  if (env.model.cover(COV_WRITEBACK) > writebacks) covers.hit("WbData from the writeback buffer");
  std::printf("  %llu WbData accepted, PutM of %s\n",
              static_cast<unsigned long long>(env.model.cover(COV_WRITEBACK) - writebacks), hex(put).c_str());

  // No store may be lost
  for (Addr addr : blocks) {
    expect_memory(env, addr, "PutM crossing a BackInv");
    reload(env, 100, addr);
  }
  return finish_race(env, covers, what);
}

// A PutE or PutM crosses a forward

enum class Holding { RegionE, RegionM, BlockM };

bool put_forward(uint64_t seed, Holding holding, bool exclusive) {
  static const char* names[] = {"PutE from R{o}", "PutM from R{o}", "PutM from EM{o}"};
  std::string what = std::string(names[static_cast<int>(holding)]) + " crossing " + (exclusive ? "FwdGetM" : "FwdGetS");
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_put_forward");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("Put sent with a forward in flight");
  covers.want("Put parked behind the forward");
  covers.want("Put decided stale");
  int set = 90 + 3 * static_cast<int>(holding) + exclusive;
  int owner = 20;
  int requester = 21;
  Addr addr = env.address(set, 0x62, 3);
  if (holding == Holding::BlockM) {
    make_block_owner(env, owner, 22, addr);
  } else {
    env.caches[owner]->load(addr);
    env.drain();
    if (holding == Holding::RegionM) env.caches[owner]->store(addr);
  }
  bool dirty = holding != Holding::RegionE;
  if (!exclusive) covers.want("phantom sharer left");
  if (!dirty) covers.want("FwdAck without data");

  uint64_t no_data = env.model.cover(COV_FWD_NO_DATA);
  bool sent = false;
  env.snoop_hook = [&](const Message& msg) {
    if (sent || msg.dst != owner || (msg.opcode != OP_FWDGETS && msg.opcode != OP_FWDGETM)) return;
    sent = env.caches[owner]->evict(addr, 1);
    if (sent) covers.hit("Put sent with a forward in flight");
  };
  env.decision_hook = [&](const Decision& d) {
    if (d.src != owner || d.addr != addr || (d.opcode != OP_PUTE && d.opcode != OP_PUTM)) return;
    if (d.parked && env.model.block_locked(d.addr)) covers.hit("Put parked behind the forward");
    if (!d.parked && d.stale) covers.hit("Put decided stale");
  };
  if (exclusive) {
    env.caches[requester]->store(addr);
  } else {
    env.caches[requester]->load(addr);
  }
  env.drain();

  // The writeback buffer answers with data only when it is dirty
  uint64_t fwd_no_data = env.model.cover(COV_FWD_NO_DATA) - no_data;
  std::printf("  FwdAck without data: %llu\n", static_cast<unsigned long long>(fwd_no_data));
  if (fwd_no_data != (dirty ? 0u : 1u)) env.fail("data_sent does not follow the writeback buffer's dirty state");
  if (fwd_no_data) covers.hit("FwdAck without data");
  expect_state(env, requester, addr, exclusive ? LineState::M : LineState::S, "requester after the forward");
  expect_state(env, owner, addr, LineState::I, "owner after its Put");
  BlockRecord rec = env.model.record(addr);
  if (!exclusive && rec.sharers[owner] && !env.caches[owner]->holds(addr)) covers.hit("phantom sharer left");

  // A later writer must invalidate the phantom sharer too
  env.caches[23]->store(addr);
  env.drain();
  reload(env, 24, addr);
  return finish_race(env, covers, what);
}

// The owner's region entry is locked, so its EM block victim is evicted, not folded

bool merge_locked(uint64_t seed) {
  std::string what = "EM block victim whose fold target is locked";
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_merge_locked");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("block victim evicted beside a locked fold target");
  int set = 120;
  int owner = 5;
  Addr base = env.address(set, 0x200, 0);
  Addr block = env.address(set, 0x200, 2);
  Addr third = env.address(set, 0x200, 3);

  // Block entry EM{owner} beside the owner's region entry
  env.caches[owner]->load(base);
  env.drain();
  make_block_owner(env, owner, 6, block);
  if (env.model.set_occupancy(set) != 2) env.fail("setup: set does not hold the region and block entries");

  // Lock the owner's region entry by an extension whose CompAck is held back, and every other way
  lock_free_ways(env, set, 40, 0x400, 1);
  env.knobs.extra_to_home[owner] = kLockHold;
  env.caches[owner]->load(third, 2);
  env.run(60);
  if (env.model.set_occupancy(set) != kWays - 1) env.fail("setup: the extension took a way");
  lock_free_ways(env, set, 60, 0x480);

  bool folded = false;
  bool evicted = false;
  env.decision_hook = [&](const Decision& d) {
    if (d.fold) folded = true;
    if (d.evict && !d.victim_region && d.victim_addr == block) {
      evicted = true;
      if (env.model.block_locked(third)) covers.hit("block victim evicted beside a locked fold target");
    }
  };
  env.caches[90]->store(env.address(set, 0x500, 0), 2);
  env.run(200);
  if (folded) env.fail("the block victim was folded into a region entry that a tracker holds");
  if (!evicted) env.fail("the EM block entry was not the victim");
  env.drain();
  env.knobs.extra_to_home[owner] = 0;
  expect_state(env, owner, block, LineState::I, "owner of the evicted block");
  expect_memory(env, block, "evicted dirty block");
  reload(env, 100, block);
  return finish_race(env, covers, what);
}

// Evict a full, dirty 16-block region

bool full_region(uint64_t seed, int rlog, int pace) {
  const int size = 1 << rlog;
  const uint16_t full = static_cast<uint16_t>((1u << size) - 1);
  char what[96];
  std::snprintf(what, sizeof what, "full dirty %d-block region victim, PACE %d", size, pace);
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "race_full_region");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("full region victim");
  covers.want("request parked behind the region lock");

  // Change the region size with one entry in the array, then set the interval
  if (rlog != env.model.mode().rlog) {
    env.caches[1]->load(env.address(7, 0x10, 0));
    env.drain();
    Mode mode = env.model.mode();
    mode.rlog = rlog;
    std::printf("  changing the region size to %d\n", size);
    if (!env.change_mode(mode)) {
      std::printf("FAIL %s: the mode change did not complete\n", what);
      return false;
    }
  }
  env.write_reg(BZD_PACE_OFFSET, static_cast<uint32_t>(pace));
  env.model.set_pace(pace);

  int set = 130;
  int owner = 8;
  std::vector<Addr> blocks;
  for (int block = 0; block < size; ++block) {
    blocks.push_back(env.address(set, 0x63, block));
    env.caches[owner]->store(blocks.back());
  }
  env.drain();
  lock_free_ways(env, set, 40, 0x100);

  Addr base = blocks[0];
  std::vector<uint64_t> backinvs;
  uint16_t mask = 0;
  uint64_t evicted = 0;
  uint64_t final = 0;
  int waiter = 77;
  Addr waited = blocks[5];
  uint64_t writebacks = env.model.cover(COV_WRITEBACK);
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode != OP_BACKINV || msg.dst != owner || group_base(msg.addr) != group_base(base)) return;
    backinvs.push_back(env.cycle());
    if (__builtin_popcount(msg.mask) != 1 || (mask & msg.mask)) env.fail("BackInv mask " + hex(msg.mask) + " repeats or is not one block");
    mask |= msg.mask;
  };
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_addr == base && !evicted) {
      evicted = env.cycle();
      if (d.victim_mask == static_cast<uint16_t>(full << (base & 15))) covers.hit("full region victim");
      env.caches[waiter]->load(waited, 1);
    }
    if (d.src == waiter && d.addr == waited) {
      if (d.parked && env.model.block_locked(d.addr)) covers.hit("request parked behind the region lock");
      if (!d.parked) final = env.cycle();
    }
  };
  env.caches[90]->load(env.address(set, 0x200, 0), 2);
  env.drain();

  // Sixteen paced BackInvs, sixteen WbData and a lock held until the last acknowledgement
  uint64_t shortest = UINT64_MAX;
  uint64_t longest = 0;
  for (size_t index = 1; index < backinvs.size(); ++index) {
    shortest = std::min(shortest, backinvs[index] - backinvs[index - 1]);
    longest = std::max(longest, backinvs[index] - backinvs[index - 1]);
  }
  uint64_t wbdata = env.model.cover(COV_WRITEBACK) - writebacks;
  std::printf("  %zu BackInvs covering mask %s, intervals %llu to %llu cycles, %llu WbData\n", backinvs.size(),
              hex(mask).c_str(), static_cast<unsigned long long>(shortest), static_cast<unsigned long long>(longest),
              static_cast<unsigned long long>(wbdata));
  if (backinvs.size() != static_cast<size_t>(size) || mask != static_cast<uint16_t>(full << (base & 15))) {
    env.fail("the region victim did not get one BackInv per block");
  }
  if (backinvs.size() > 1 && shortest < static_cast<uint64_t>(std::max(1, pace))) env.fail("BackInvs closer than PACE");
  if (wbdata != static_cast<uint64_t>(size)) {
    env.fail("expected " + std::to_string(size) + " WbData, the slice accepted " + std::to_string(wbdata));
  }
  if (!backinvs.empty()) {
    std::printf("  region lock held %llu cycles from the eviction, last BackInv after %llu\n",
                static_cast<unsigned long long>(final - evicted),
                static_cast<unsigned long long>(backinvs.back() - evicted));
    // The last InvAck needs a snoop and an acknowledgement of mesh latency each
    if (final < backinvs.back() + 2 * static_cast<uint64_t>(env.knobs.mesh_base)) {
      env.fail("a request of the region was decided before the last BackInv could be acknowledged");
    }
  }
  for (Addr addr : blocks) expect_memory(env, addr, "full region victim");
  expect_state(env, waiter, waited, LineState::E, "request behind the region lock");
  return finish_race(env, covers, what);
}

// Hostile early InvAcks from the owner of a paced region victim, for blocks whose BackInv has not been sent

bool early_invack(uint64_t seed, bool every_block) {
  const int pace = 20;
  const int size = 8;
  std::string what = std::string("early owner InvAck on a region victim, ") +
                     (every_block ? "every block not yet snooped" : "one block not yet snooped");
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_early_invack");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("early InvAck sent");
  covers.want("block still snooped after its early InvAck");
  covers.want("request parked behind the region lock");
  env.write_reg(BZD_PACE_OFFSET, pace);
  env.model.set_pace(pace);

  int set = 140 + every_block;
  int owner = 9;
  std::vector<Addr> blocks;
  for (int block = 0; block < size; ++block) {
    blocks.push_back(env.address(set, 0x67, block));
    env.caches[owner]->store(blocks.back());
  }
  env.drain();
  lock_free_ways(env, set, 40, 0x100);

  Addr base = blocks[0];
  uint16_t snooped = 0;
  uint16_t early = 0;
  int backinvs = 0;
  uint32_t rejected = env.model.counter(CNT_REJECT);
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode != OP_BACKINV || msg.dst != owner || group_base(msg.addr) != group_base(base)) return;
    ++backinvs;
    if (early & msg.mask) covers.hit("block still snooped after its early InvAck");
    snooped |= msg.mask;
    if (backinvs != 1) return;

    // Acknowledge blocks whose BackInv has not been sent, the nearest of them a pacing interval away
    for (int index = 15; index >= 0; --index) {
      uint16_t bit = static_cast<uint16_t>(1u << index);
      if (!(region_group_mask(base, 3) & bit) || (snooped & bit)) continue;
      Message ack;
      ack.opcode = OP_INVACK;
      ack.src = owner;
      ack.dst = env.knobs.home_id;
      ack.tracker = msg.tracker;
      ack.gen = msg.gen;
      ack.addr = msg.addr;
      ack.mask = bit;
      env.mesh.send(Channel::ResponseIn, ack, 2);
      early |= bit;
      covers.hit("early InvAck sent");
      if (!every_block) break;
    }
  };

  int waiter = 78;
  Addr waited = blocks[6];
  uint64_t evicted = 0;
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_addr == base && !evicted) {
      evicted = env.cycle();
      env.caches[waiter]->load(waited, 1);
    }
    if (d.src == waiter && d.addr == waited && d.parked && env.model.block_locked(d.addr)) {
      covers.hit("request parked behind the region lock");
    }
  };
  uint64_t writebacks = env.model.cover(COV_WRITEBACK);
  env.caches[90]->load(env.address(set, 0x200, 0), 2);
  env.drain(20000);

  uint32_t early_rejected = env.model.counter(CNT_REJECT) - rejected;
  uint64_t wbdata = env.model.cover(COV_WRITEBACK) - writebacks;
  std::printf("  %d BackInvs, %d early InvAcks, %u rejected by the model, %llu WbData\n", backinvs,
              __builtin_popcount(early), early_rejected, static_cast<unsigned long long>(wbdata));
  if (early_rejected != static_cast<uint32_t>(__builtin_popcount(early))) {
    env.fail("the model did not reject every early InvAck");
  }
  if (backinvs != size || wbdata != static_cast<uint64_t>(size)) env.fail("expected one BackInv and one WbData per block");
  for (Addr addr : blocks) expect_memory(env, addr, "region victim with early InvAcks");
  expect_state(env, waiter, waited, LineState::E, "request behind the region lock");
  for (Addr addr : blocks) expect_state(env, owner, addr, LineState::I, "owner after its region eviction");
  reload(env, 101, blocks[7]);
  return finish_race(env, covers, what, 20000);
}

// Demotion while the owner's Put is in flight

bool demotion_put(uint64_t seed, int gap, bool dirty) {
  char what[96];
  std::snprintf(what, sizeof what, "demotion with the owner's %s %d cycles behind", dirty ? "PutM" : "PutE", gap);
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "race_demotion_put");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("demotion");
  covers.want("Put parked behind the forward");
  covers.want("Put decided stale");
  covers.want("phantom sharer left");
  int set = 150 + gap + (dirty ? 4 : 0);
  int owner = 30;
  int requester = 31;
  Addr addr = env.address(set, 0x64, 4);
  env.caches[owner]->load(addr);
  env.caches[owner]->load(env.address(set, 0x64, 5));
  env.drain();
  if (dirty) env.caches[owner]->store(addr);

  env.decision_hook = [&](const Decision& d) {
    if (d.src == requester && d.addr == addr && d.demotion && !d.parked) covers.hit("demotion");
    if (d.src != owner || d.addr != addr || (d.opcode != OP_PUTE && d.opcode != OP_PUTM)) return;
    if (d.parked && env.model.block_locked(d.addr)) covers.hit("Put parked behind the forward");
    if (!d.parked && d.stale) covers.hit("Put decided stale");
  };
  env.caches[requester]->load(addr, 2);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  env.caches[owner]->evict(addr, 2);
  env.drain();
  if (env.model.record(addr).sharers[owner] && !env.caches[owner]->holds(addr)) covers.hit("phantom sharer left");
  expect_state(env, requester, addr, LineState::S, "requester after the demotion");
  env.caches[32]->store(addr);
  env.drain();
  reload(env, 33, addr);
  return finish_race(env, covers, what);
}

// An Upgrade crosses an Inv, from a GetM or from the eviction of an S block

bool upgrade_inv(uint64_t seed, bool eviction) {
  std::string what = std::string("Upgrade crossing an Inv of ") + (eviction ? "an S block victim" : "a GetM");
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_upgrade_inv");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("Upgrade sent with an Inv in flight");
  covers.want("Upgrade served as GetM");
  int set = 170 + eviction;
  int first = 34;
  int second = 35;
  int writer = 36;
  Addr addr = env.address(set, 0x65, 1);
  env.caches[first]->load(addr);
  env.drain();
  env.caches[second]->load(addr);
  env.drain();
  if (env.model.record(addr).state != DirState::S) env.fail("setup: block is " + env.model.record(addr).str());
  if (eviction) lock_free_ways(env, set, 40, 0x100);

  uint64_t stale = env.model.cover(COV_STALE_UPGRADE);
  bool sent = false;
  env.snoop_hook = [&](const Message& msg) {
    if (sent || msg.opcode != OP_INV || msg.dst != first) return;
    sent = env.caches[first]->store(addr, 1);
    if (sent) covers.hit("Upgrade sent with an Inv in flight");
  };
  env.decision_hook = [&](const Decision& d) {
    if (d.opcode == OP_UPGRADE && d.src == first && !d.parked && d.stale) covers.hit("Upgrade served as GetM");
  };
  if (eviction) {
    env.caches[90]->load(env.address(set, 0x200, 0), 2);
  } else {
    env.caches[writer]->store(addr);
  }
  env.drain();
  if (env.model.cover(COV_STALE_UPGRADE) != stale + 1) env.fail("the crossing Upgrade was not counted stale");
  expect_state(env, first, addr, LineState::M, "core whose Upgrade crossed an Inv");
  expect_state(env, second, addr, LineState::I, "other sharer");
  if (!eviction) expect_state(env, writer, addr, LineState::I, "earlier writer");
  reload(env, 37, addr);
  return finish_race(env, covers, what);
}

// Two cores alternate stores inside one region

bool alternating(uint64_t seed) {
  std::string what = "two cores alternating stores inside one region";
  std::printf("-- %s\n", what.c_str());
  Knobs knobs = race_knobs();
  knobs.mesh_jitter = 6;
  Env env(knobs, seed, "race_alternating");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("forward between the two cores");
  covers.want("two region entries of one region");
  int set = 180;
  int cores[2] = {50, 51};
  uint64_t forwards = env.model.cover(COV_FORWARD);
  int done = 0;
  int turn = 0;
  while (done < 400 && !env.failed()) {
    Cache& cache = *env.caches[cores[turn]];
    Addr addr = env.address(set, 0x66, env.random(0, 7));
    bool ok = env.chance(0.8) ? cache.store(addr) : cache.load(addr);
    if (ok) {
      ++done;
      turn ^= 1;
    }
    if (env.model.set_occupancy(set) >= 2) covers.hit("two region entries of one region");
    env.run(static_cast<uint64_t>(env.random(0, 12)));
    if (done % 100 == 0 && ok) std::printf("  %d operations by cycle %llu\n", done, (unsigned long long)env.cycle());
  }
  env.drain();
  if (env.model.cover(COV_FORWARD) > forwards) covers.hit("forward between the two cores");
  for (int block = 0; block < 8; ++block) reload(env, 52, env.address(set, 0x66, block));
  return finish_race(env, covers, what);
}

// Every way of a set locked: requests park and complete

bool locked_set(uint64_t seed) {
  std::string what = "every way of a set locked";
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "race_locked_set");
  if (!start_race(env)) return false;
  Covers covers;
  covers.want("miss parked in a fully locked set");
  covers.want("parked miss evicts after a way is released");
  int set = 190;
  lock_free_ways(env, set, 40, 0x100);
  std::set<int> waiting;
  env.decision_hook = [&](const Decision& d) {
    if (d.src < 100 || d.src >= 106) return;
    if (d.parked) {
      covers.hit("miss parked in a fully locked set");
      waiting.insert(d.src);
    } else if (d.evict && waiting.count(d.src)) {
      covers.hit("parked miss evicts after a way is released");
    }
  };
  for (int core = 100; core < 106; ++core) {
    env.caches[core]->store(env.address(set, 0x300 + static_cast<uint32_t>(core), 0), 2);
    env.step();
  }
  env.run(300);
  for (int core = 100; core < 106; ++core) {
    if (env.caches[core]->outstanding() == 0) env.fail("a miss completed while every way of its set was locked");
  }
  env.drain();
  for (int core = 100; core < 106; ++core) {
    expect_state(env, core, env.address(set, 0x300 + static_cast<uint32_t>(core), 0), LineState::M, "parked miss");
  }
  return finish_race(env, covers, what);
}

// The storm: all cores stream private regions into one set, or into sets of one bank with a hot block that fills
// the retry queue, while two cores alternate stores inside one region

bool storm(uint64_t seed, bool one_bank) {
  const char* name = one_bank ? "storm_bank" : "storm_set";
  Knobs knobs;
  knobs.mesh_jitter = 16;
  knobs.cache_lines = 8;
  knobs.cache_outstanding = 2;
  knobs.llc_ready_rate = 0.9;
  std::mt19937_64 spread(seed * 7919 + 13);
  int longest_ack = 0;
  for (int core = 0; core < kCores; ++core) {
    knobs.extra_to_home[core] = static_cast<int>(spread() % 150);
    knobs.extra_from_home[core] = static_cast<int>(spread() % 10);
    int hops = std::abs(core % 16 - knobs.home_id % 16) + std::abs(core / 16 - knobs.home_id / 16);
    longest_ack = std::max(longest_ack, knobs.mesh_base + knobs.mesh_hop * hops + knobs.mesh_jitter +
                                            knobs.extra_to_home[core]);
  }
  Env env(knobs, seed, name);
  std::printf("%s: seed %llu, acknowledgements return within %d cycles (%d allowed)\n", name,
              static_cast<unsigned long long>(seed), longest_ack, kAckBound);
  if (longest_ack > kAckBound) env.fail("the mesh settings let acknowledgements exceed the storm's bound");
  if (!start_race(env)) return false;
  uint32_t pace = env.read_reg(BZD_PACE_OFFSET) & BZD_PACE_INTERVAL_MASK;
  std::printf("  PACE reads %u\n", pace);
  if (static_cast<int>(pace) != env.model.mode().pace) env.fail("PACE does not read its reset value");

  PortWatch watch(env);
  CompletionTimer timer(env, watch);
  Covers covers;
  covers.want("region eviction");
  covers.want("store hits the other core's entry in the hot region");
  if (one_bank) covers.want("retry queue full");

  // Sets of the stream
  int hot_set = 333;
  std::vector<int> sets = {hot_set};
  for (int set = 0; one_bank && set < kSets && sets.size() < 8; ++set) {
    if (set != hot_set && bank_of(set) == bank_of(hot_set)) sets.push_back(set);
  }

  // Keep the alternating pair beside the one-set stream, so that its entries live long enough to be hit
  int pair_set = one_bank ? hot_set : hot_set + 1;
  Addr hot_region = env.address(pair_set, 0x7fe, 0);

  // Retry-queue occupancy as seen in the decision trace
  std::set<std::tuple<int, int, int, Addr>> parked;
  size_t most_parked = 0;
  env.decision_hook = [&](const Decision& d) {
    if (!is_request(d.opcode)) return;
    auto key = std::make_tuple(d.opcode, d.src, d.txn, d.addr);
    if (d.parked) {
      parked.insert(key);
    } else {
      parked.erase(key);
    }
    most_parked = std::max(most_parked, parked.size());
    if (!d.parked && d.src < 2 && d.hit != HIT_NONE && !d.stale && same_region(d.addr, hot_region, 3)) {
      covers.hit("store hits the other core's entry in the hot region");
    }
  };

  RaceCover races;
  races.attach(env);
  races.require(RACE_ALTERNATING);
  if (one_bank) {
    races.require(RACE_VICTIM_SHARER);
    races.require(RACE_PUTM_BACKINV);
  } else {
    races.require(RACE_LOCKED_SET);
  }

  std::vector<int> cursor(kCores, 0);
  const int hot_cores[2] = {0, 1};
  Addr hot_block = env.address(hot_set, 0x7ff, 3);
  if (one_bank) timer.apart = hot_block;
  uint64_t length = 24000;
  uint64_t began = env.cycle();
  int turn = 0;
  int operations = 0;
  while (env.cycle() - began < length && !env.failed()) {
    for (int core = 2; core < kCores; ++core) {
      Cache& cache = *env.caches[core];
      if (cache.outstanding() >= knobs.cache_outstanding || !env.chance(0.02)) continue;
      int step = cursor[core];
      int set = sets[static_cast<size_t>(core) % sets.size()];
      Addr addr = env.address(set, static_cast<uint32_t>(0x1000 + core * 256 + step / 6), step % 6);
      bool ok = env.chance(0.3) ? cache.store(addr) : cache.load(addr);
      if (ok) {
        ++cursor[core];
        ++operations;
      }
    }

    // Two cores alternate stores inside one region
    Cache& hot = *env.caches[hot_cores[turn]];
    if (hot.outstanding() == 0 && env.chance(0.3)) {
      if (hot.store(env.address(pair_set, 0x7fe, env.random(0, 3)))) {
        turn ^= 1;
        ++operations;
      }
    }

    // Bursts of GetM to one block fill the retry queue
    if (one_bank && (env.cycle() - began) % 3000 == 100) {
      std::printf("  burst of 36 GetM to %s in cycle %llu\n", hex(hot_block).c_str(),
                  static_cast<unsigned long long>(env.cycle()));
      for (int core = 80; core < 116; ++core) {
        if (!env.caches[core]->busy(hot_block)) env.caches[core]->store(hot_block, 2);
      }
    }
    watch.step();
    if ((env.cycle() - began) % 4000 == 0) {
      std::printf("  cycle %llu: %d operations issued, %llu completed, worst so far %llu cycles, retry entries up "
                  "to %zu\n",
                  static_cast<unsigned long long>(env.cycle()), operations,
                  static_cast<unsigned long long>(timer.completed()), static_cast<unsigned long long>(timer.worst()),
                  most_parked);
    }
  }
  std::printf("  draining\n");
  for (uint64_t count = 0; count < 100000 && !watch.quiet() && env.failures() < 50; ++count) watch.step();
  env.drain(20000);

  if (env.model.cover(COV_REGION_EVICT)) covers.hit("region eviction");
  if (most_parked >= static_cast<size_t>(kRetryEntries)) covers.hit("retry queue full");
  timer.report();
  races.check(env);
  std::printf("  PACE %u, %llu region evictions, %llu parked lookups, retry entries up to %zu\n", pace,
              static_cast<unsigned long long>(env.model.cover(COV_REGION_EVICT)),
              static_cast<unsigned long long>(env.stats.parked), most_parked);
  std::printf("  worst acceptance to completion %llu cycles at PACE %u (%llu allowed)\n",
              static_cast<unsigned long long>(timer.worst()), pace, static_cast<unsigned long long>(kStormBound));
  if (one_bank) {
    std::printf("  worst GetM of the burst to one block %llu cycles, outside the bound\n",
                static_cast<unsigned long long>(timer.worst_apart));
  }
  std::printf("  folds taken %llu, folds lost %llu (evicted where the fold target was locked or had just retired)\n",
              static_cast<unsigned long long>(env.model.cover(COV_FOLD)),
              static_cast<unsigned long long>(env.model.folds_lost()));
  if (timer.worst() > kStormBound) {
    env.fail("a request took " + std::to_string(timer.worst()) + " cycles from acceptance to completion");
  }
  if (timer.open()) env.fail(std::to_string(timer.open()) + " accepted requests never completed");
  if (timer.completed() < 1000) env.fail("too few requests completed for a storm");
  return finish_race(env, covers, name, 20000);
}

}  // namespace

std::vector<RaceTest> race_tests() {
  return {
      {"race_victim_gets",
       [](uint64_t seed) {
         bool ok = true;
         for (int gap = 1; gap <= 4; ++gap) ok &= victim_gets(seed, gap, true);
         for (int gap = 1; gap <= 4; ++gap) ok &= victim_gets(seed, gap, false);
         return ok;
       }},
      {"race_putm_backinv",
       [](uint64_t seed) {
         bool ok = true;
         for (Cross cross : {Cross::Block, Cross::RegionSameBlock, Cross::RegionLaterBlock}) {
           ok &= putm_backinv(seed, cross);
         }
         return ok;
       }},
      {"race_put_forward",
       [](uint64_t seed) {
         bool ok = true;
         for (Holding holding : {Holding::RegionE, Holding::RegionM, Holding::BlockM}) {
           ok &= put_forward(seed, holding, false);
           ok &= put_forward(seed, holding, true);
         }
         return ok;
       }},
      {"race_merge_locked", merge_locked},
      {"race_full_region", [](uint64_t seed) { return full_region(seed, 3, 8); }},
      {"race_full_region16",
       [](uint64_t seed) { return full_region(seed, 4, 8) & full_region(seed, 4, 20); }},
      {"race_early_invack", [](uint64_t seed) { return early_invack(seed, false) & early_invack(seed, true); }},
      {"race_demotion_put",
       [](uint64_t seed) {
         bool ok = true;
         for (int gap = 1; gap <= 4; ++gap) ok &= demotion_put(seed, gap, false) & demotion_put(seed, gap, true);
         return ok;
       }},
      {"race_upgrade_inv", [](uint64_t seed) { return upgrade_inv(seed, false) & upgrade_inv(seed, true); }},
      {"race_alternating", alternating},
      {"race_locked_set", locked_set},
      {"storm_set", [](uint64_t seed) { return storm(seed, false); }},
      {"storm_bank", [](uint64_t seed) { return storm(seed, true); }},
  };
}

}  // namespace bzd
