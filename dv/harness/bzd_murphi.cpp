// Directed cases from the protocol models

#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>

#include "bzd_env.h"
#include "bzd_races.h"

namespace bzd {

namespace {

// Cores of the cases, and the first of the cores that hold other ways locked
constexpr int kCore0 = 0;
constexpr int kCore1 = 1;
constexpr int kCore2 = 2;
constexpr int kLockCores = 40;

// Region A holds A0 and A1, and B0 is a block of another region of the same home and set
struct Setup {
  Env& env;
  Covers covers;
  int set = 0;
  Addr a0 = 0;
  Addr a1 = 0;
  Addr b0 = 0;

  Setup(Env& environment, int set_index) : env(environment), set(set_index) {
    a0 = env.address(set, 0x70, 0);
    a1 = env.address(set, 0x70, 1);
    b0 = env.address(set, 0x71, 0);
  }
};

// Region size of a run of the cases: 2 blocks as the models have it, or the reset size of 8
int g_rlog = 1;

// Name and variant of the running case, for its result line
std::string g_label;

bool begin(Env& env, const char* name, const char* title) {
  std::printf("-- %s: %s, region of %d blocks\n", name, title, 1 << g_rlog);
  g_label = std::string(name) + ": " + title;
  bool ready = start_race(env);
  if (ready && env.model.mode().rlog != g_rlog) {
    Mode mode = env.model.mode();
    mode.rlog = g_rlog;
    ready = env.change_mode(mode);
    if (!ready) env.fail("the mode change to a region of " + std::to_string(1 << g_rlog) + " blocks did not complete");
  }
  if (!ready) std::printf("FAIL %s\n", g_label.c_str());
  return ready;
}

bool end(Setup& setup) { return finish_race(setup.env, setup.covers, g_label); }

// Send a request after a fixed mesh latency, so that gaps between requests are exact
void send(Env& env, int core, int opcode, Addr addr, int latency = 2) {
  Cache& cache = *env.caches[core];
  bool ok = false;
  switch (opcode) {
    case OP_GETS: ok = cache.load(addr, latency); break;
    case OP_GETM:
    case OP_UPGRADE: ok = cache.store(addr, latency); break;
    default: ok = cache.evict(addr, latency); break;
  }
  if (!ok) env.fail(std::string("core ") + std::to_string(core) + " could not send " + opcode_name(opcode));
}

void settle(Env& env) { env.drain(); }

// Let a transaction complete without waiting for the acknowledgements that a case holds back
void settle_for(Env& env, uint64_t cycles) { env.run(cycles); }

// Keep the ways of all but keep entries of the set locked by requests whose CompAck is held back
void lock_ways(Setup& setup, int keep) { lock_free_ways(setup.env, setup.set, kLockCores, 0x100, keep); }

// Make a block entry EM{owner} through S: GetS by owner and helper, PutS by helper, Upgrade by owner
void make_owned_block(Env& env, Addr addr, int owner, int helper) {
  send(env, owner, OP_GETS, addr);
  settle_for(env, 40);
  send(env, helper, OP_GETS, addr);
  settle_for(env, 40);
  send(env, helper, OP_PUTS, addr);
  settle_for(env, 40);
  send(env, owner, OP_UPGRADE, addr);
}

// Snoops of one kind to one core for one block
struct SnoopCount {
  std::map<std::tuple<int, int, Addr>, int> counts;
  void add(const Message& msg) { ++counts[{msg.opcode, msg.dst, msg.addr}]; }
  int get(int opcode, int dst, Addr addr) const {
    auto it = counts.find({opcode, dst, addr});
    return it == counts.end() ? 0 : it->second;
  }
  int backinvs(int dst, Addr addr) const {
    int total = 0;
    for (const auto& [key, count] : counts) {
      if (std::get<0>(key) == OP_BACKINV && std::get<1>(key) == dst && group_base(std::get<2>(key)) == group_base(addr)) {
        total += count;
      }
    }
    return total;
  }
};

// Ask for block ownership from core 2 and check which core the GetM is forwarded to, -1 for none
void check_owner(Setup& setup, Addr addr, int owner, const char* name) {
  Env& env = setup.env;
  int forwarded = -1;
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode == OP_FWDGETM && msg.addr == addr) forwarded = msg.dst;
  };
  send(env, kCore2, OP_GETM, addr);
  settle(env);
  env.snoop_hook = nullptr;
  if (forwarded != owner) {
    env.fail(std::string(name) + ": GetM of " + hex(addr) + " forwarded to core " +
             std::to_string(forwarded) + ", the owner is core " + std::to_string(owner));
  } else {
    setup.covers.hit(std::string(name) + " owner checked");
  }
}

// Message model cases

bool demotion_put_in_flight(uint64_t seed) {
  const char* name = "murphi_demotion_put_in_flight";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "demotion while the owner's Put is in flight")) return false;
  Setup s(env, 600);
  s.covers.want("GetS decided before the PutM");
  s.covers.want("demotion to S{2, 0}");
  s.covers.want("PutM decided stale");
  s.covers.want("Inv to cores 0 and 2");

  send(env, kCore1, OP_GETS, s.a0);
  settle(env);

  // Core 1's FwdAck is late, so core 2's transaction and the parked GetS wait for it
  env.knobs.extra_to_home[kCore1] = 150;
  bool gets_done = false;
  env.decision_hook = [&](const Decision& d) {
    if (d.parked) return;
    if (d.src == kCore0 && d.addr == s.a0 && d.opcode == OP_GETS) {
      gets_done = true;
      if (d.demotion) s.covers.hit("demotion to S{2, 0}");
    }
    if (d.src == kCore2 && d.opcode == OP_PUTM) {
      if (gets_done) s.covers.hit("GetS decided before the PutM");
      if (d.stale) s.covers.hit("PutM decided stale");
    }
  };
  send(env, kCore2, OP_GETM, s.a0);
  send(env, kCore0, OP_GETS, s.a0, 4);
  bool put = false;
  for (int cycle = 0; cycle < 400 && !put; ++cycle) {
    env.step();
    if (env.caches[kCore2]->state(s.a0) == LineState::M) put = env.caches[kCore2]->evict(s.a0, 2);
  }
  if (!put) env.fail("core 2 never held A0 in M to send its PutM");
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  expect_state(env, kCore0, s.a0, LineState::S, "core 0 after its GetS");

  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  send(env, kCore1, OP_GETM, s.a0);
  settle(env);
  if (snoops.get(OP_INV, kCore0, s.a0) == 1 && snoops.get(OP_INV, kCore2, s.a0) == 1) {
    s.covers.hit("Inv to cores 0 and 2");
  }
  return end(s);
}

bool invariant_pending_snoop(uint64_t seed) {
  const char* name = "murphi_invariant_pending_snoop";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "holder missing from the record while its snoop is in flight")) return false;
  Setup s(env, 601);
  s.covers.want("core 1 holds A0 in E while the record shows R{2}");
  s.covers.want("FwdAck with data");

  send(env, kCore1, OP_GETS, s.a0);
  settle(env);
  env.knobs.extra_from_home[kCore1] = 100;
  send(env, kCore2, OP_GETM, s.a0);
  env.run(60);
  BlockRecord rec = env.model.record(s.a0);
  if (env.caches[kCore1]->state(s.a0) == LineState::E && rec.state == DirState::R && rec.owner == kCore2) {
    s.covers.hit("core 1 holds A0 in E while the record shows R{2}");
  }
  if (!env.model.awaits(s.a0, kCore1)) env.fail("the model does not await core 1's FwdAck while the FwdGetM is held");
  env.check_block(s.a0);
  uint64_t no_data = env.model.cover(COV_FWD_NO_DATA);
  env.knobs.extra_from_home[kCore1] = 0;
  settle(env);
  if (env.model.cover(COV_FWD_NO_DATA) == no_data) s.covers.hit("FwdAck with data");
  if (env.model.awaits(s.a0, kCore1)) env.fail("the model still awaits core 1 after its FwdAck");
  expect_state(env, kCore1, s.a0, LineState::I, "core 1 after the FwdGetM");
  expect_state(env, kCore2, s.a0, LineState::M, "core 2 after the FwdGetM");
  return end(s);
}

bool merge_target_locked(uint64_t seed) {
  const char* name = "murphi_merge_target_locked";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "merge target locked by another tracker")) return false;
  Setup s(env, 602);
  s.covers.want("EM{1} victim evicted, not folded");
  s.covers.want("BackInv A1 to core 1");

  make_owned_block(env, s.a1, kCore1, kCore2);
  settle(env);
  lock_ways(s, 1);

  // Core 1's new region entry stays locked while its CompAck is held back
  send(env, kCore1, OP_GETS, s.a0);
  env.knobs.extra_to_home[kCore1] = 300;
  env.run(40);
  uint32_t merges = env.model.counter(CNT_MERGE);
  uint32_t dirinv = env.model.counter(CNT_DIRINV);
  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && !d.victim_region && d.victim_addr == s.a1 && !d.fold) s.covers.hit("EM{1} victim evicted, not folded");
  };
  send(env, kCore2, OP_GETM, s.b0);
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  if (snoops.get(OP_BACKINV, kCore1, s.a1) == 1) s.covers.hit("BackInv A1 to core 1");
  if (env.model.counter(CNT_MERGE) != merges) env.fail("CNT_MERGE changed");
  if (env.model.counter(CNT_DIRINV) != dirinv + 1) env.fail("CNT_DIRINV did not count exactly one");
  expect_state(env, kCore2, s.b0, LineState::M, "core 2 after its GetM");
  expect_memory(env, s.a1, "dirty block victim");
  return end(s);
}

bool pute_crossing_fwdgets(uint64_t seed) {
  const char* name = "murphi_pute_crossing_fwdgets";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "PutE crossing FwdGetS")) return false;
  Setup s(env, 603);
  s.covers.want("FwdAck without data");
  s.covers.want("PutE decided stale");
  s.covers.want("phantom sharer invalidated");

  send(env, kCore1, OP_GETS, s.a0);
  settle(env);
  env.knobs.extra_from_home[kCore1] = 40;
  env.decision_hook = [&](const Decision& d) {
    if (!d.parked && d.opcode == OP_PUTE && d.src == kCore1 && d.stale) s.covers.hit("PutE decided stale");
  };
  uint64_t no_data = env.model.cover(COV_FWD_NO_DATA);
  send(env, kCore2, OP_GETS, s.a0, 2);
  send(env, kCore1, OP_PUTE, s.a0, 6);
  settle(env);
  env.knobs.extra_from_home[kCore1] = 0;
  if (env.model.cover(COV_FWD_NO_DATA) == no_data + 1) s.covers.hit("FwdAck without data");
  expect_state(env, kCore2, s.a0, LineState::S, "core 2 after its GetS");

  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  send(env, kCore0, OP_GETM, s.a0);
  settle(env);
  if (snoops.get(OP_INV, kCore1, s.a0) == 1 && snoops.get(OP_INV, kCore2, s.a0) == 1) {
    s.covers.hit("phantom sharer invalidated");
  }
  return end(s);
}

bool putm_crossing_backinv(uint64_t seed) {
  const char* name = "murphi_putm_crossing_backinv";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "PutM crossing a directory-induced BackInv")) return false;
  Setup s(env, 604);
  s.covers.want("region {2, A1} evicted");
  s.covers.want("PutM sent with the BackInv in flight");
  s.covers.want("WbData from the writeback buffer");
  s.covers.want("PutM decided stale");
  lock_ways(s, 2);

  send(env, kCore1, OP_GETM, s.a0);
  env.knobs.extra_to_home[kCore1] = 300;
  send(env, kCore2, OP_GETM, s.a1, 3);
  settle_for(env, 80);

  // The BackInv is slow to reach core 2, whose PutM leaves as soon as the eviction is decided
  env.knobs.extra_from_home[kCore2] = 30;
  uint64_t writebacks = env.model.cover(COV_WRITEBACK);
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_owner == kCore2 && same_region(d.victim_addr, s.a1, g_rlog)) {
      s.covers.hit("region {2, A1} evicted");
      if (env.caches[kCore2]->state(s.a1) == LineState::M && env.caches[kCore2]->evict(s.a1, 2)) {
        s.covers.hit("PutM sent with the BackInv in flight");
      }
    }
    if (!d.parked && d.opcode == OP_PUTM && d.src == kCore2 && d.stale) s.covers.hit("PutM decided stale");
  };
  send(env, kCore0, OP_GETM, s.b0);
  settle(env);
  env.knobs.extra_from_home[kCore2] = 0;
  env.knobs.extra_to_home[kCore1] = 0;
  if (env.model.cover(COV_WRITEBACK) > writebacks) s.covers.hit("WbData from the writeback buffer");
  expect_memory(env, s.a1, "PutM crossing a BackInv");
  reload(env, 100, s.a1);
  return end(s);
}

bool region_victim_overlap(uint64_t seed) {
  const char* name = "murphi_region_victim_overlap";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "a region victim whose region holds a block locked by a request")) return false;
  Setup s(env, 605);
  s.covers.want("region {1, A1} evicted beside core 2's tracker on A0");
  s.covers.want("request for A0 parked behind the eviction");
  s.covers.want("request for A0 decided after the eviction");
  lock_ways(s, 2);

  send(env, kCore1, OP_GETM, s.a1);
  settle_for(env, 60);
  send(env, kCore2, OP_GETS, s.a0);
  env.knobs.extra_to_home[kCore2] = 120;
  env.knobs.extra_to_home[kCore1] = 300;
  env.run(30);

  bool compack = false;
  bool sent = false;
  env.model.on_retire([&](const RetireInfo& info) {
    if (info.addr == s.a0) compack = true;
  });
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_owner == kCore1 && env.model.block_locked(s.a0)) {
      s.covers.hit("region {1, A1} evicted beside core 2's tracker on A0");
    }
    if (d.src != 100 || d.addr != s.a0) return;
    if (d.parked && env.model.region_evicting(s.a0)) s.covers.hit("request for A0 parked behind the eviction");
    if (!d.parked && !env.model.region_evicting(s.a0)) s.covers.hit("request for A0 decided after the eviction");
  };
  send(env, kCore0, OP_GETM, s.b0);
  for (int cycle = 0; cycle < 1000 && !sent; ++cycle) {
    env.step();
    if (compack && env.model.region_evicting(s.a0)) {
      send(env, 100, OP_GETS, s.a0);
      sent = true;
    }
  }
  if (!sent) env.fail("core 2's CompAck did not arrive while the region eviction was active");
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  env.knobs.extra_to_home[kCore2] = 0;
  expect_state(env, kCore0, s.b0, LineState::M, "core 0 after its GetM");
  expect_memory(env, s.a1, "dirty block of the region victim");
  return end(s);
}

bool second_sharer_victim(uint64_t seed) {
  const char* name = "murphi_second_sharer_victim";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "second sharer arriving while its region is the chosen victim")) return false;
  Setup s(env, 606);
  s.covers.want("region {2, A1} evicted");
  s.covers.want("GetS A1 parked behind the eviction");
  s.covers.want("GetS A1 decided after the eviction");
  lock_ways(s, 2);

  send(env, kCore1, OP_GETS, s.a0);
  env.knobs.extra_to_home[kCore1] = 100;
  send(env, kCore2, OP_GETS, s.a1, 3);
  env.run(40);
  env.knobs.extra_to_home[kCore2] = 200;

  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  bool evicted = false;
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_owner == kCore2) {
      s.covers.hit("region {2, A1} evicted");
      evicted = true;
    }
    if (d.src != kCore1 || d.addr != s.a1) return;
    if (d.parked && env.model.region_evicting(s.a1)) s.covers.hit("GetS A1 parked behind the eviction");
    if (!d.parked && !env.model.region_evicting(s.a1) && d.hit != HIT_BLOCK) {
      s.covers.hit("GetS A1 decided after the eviction");
    }
  };
  send(env, kCore0, OP_GETM, s.b0);
  for (int cycle = 0; cycle < 200 && !evicted; ++cycle) env.step();
  send(env, kCore1, OP_GETS, s.a1);
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  env.knobs.extra_to_home[kCore2] = 0;
  if (snoops.get(OP_FWDGETS, kCore2, s.a1)) env.fail("a FwdGetS for A1 went to core 2");
  expect_state(env, kCore1, s.a1, LineState::E, "core 1 after its GetS of A1");
  expect_state(env, kCore2, s.a1, LineState::I, "core 2 after its region eviction");
  return end(s);
}

bool upgrade_crossing_inv(uint64_t seed) {
  const char* name = "murphi_upgrade_crossing_inv";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "Upgrade crossing an Inv, then served as GetM on an owned block")) return false;
  Setup s(env, 607);
  s.covers.want("Upgrade sent with the Inv in flight");
  s.covers.want("Upgrade served as GetM, stale");
  s.covers.want("FwdGetM to core 0");

  send(env, kCore1, OP_GETS, s.a0);
  settle(env);
  send(env, kCore2, OP_GETS, s.a0);
  settle(env);
  env.knobs.extra_from_home[kCore1] = 40;
  SnoopCount snoops;
  bool upgraded = false;
  env.snoop_hook = [&](const Message& msg) {
    snoops.add(msg);
    if (!upgraded && msg.opcode == OP_INV && msg.dst == kCore1) {
      upgraded = env.caches[kCore1]->store(s.a0, 2);
      if (upgraded) s.covers.hit("Upgrade sent with the Inv in flight");
    }
  };
  env.decision_hook = [&](const Decision& d) {
    if (!d.parked && d.opcode == OP_UPGRADE && d.src == kCore1 && d.stale) s.covers.hit("Upgrade served as GetM, stale");
  };
  uint32_t stale = env.model.counter(CNT_STALE);
  send(env, kCore0, OP_GETM, s.a0);
  settle(env);
  env.knobs.extra_from_home[kCore1] = 0;
  if (snoops.get(OP_FWDGETM, kCore0, s.a0) == 1) s.covers.hit("FwdGetM to core 0");
  if (env.model.counter(CNT_STALE) != stale + 1) env.fail("the crossing Upgrade was not counted stale once");
  expect_state(env, kCore1, s.a0, LineState::M, "core 1 after its Upgrade");
  expect_state(env, kCore0, s.a0, LineState::I, "core 0 after the FwdGetM");
  expect_state(env, kCore2, s.a0, LineState::I, "core 2 after the Inv");
  return end(s);
}

// Pipeline model cases, with requests accepted the given number of cycles apart

bool bypass_one(uint64_t seed) {
  const char* name = "murphi_pipe_bypass_one";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "S4 bypass of the decision one cycle ahead")) return false;
  Setup s(env, 610);
  send(env, kCore1, OP_GETM, s.b0);
  env.step();
  send(env, kCore1, OP_GETS, s.a0);
  settle(env);
  if (env.model.set_occupancy(s.set) != 2) env.fail("the two misses do not hold two entries");
  check_owner(s, s.a0, kCore1, "A0");
  check_owner(s, s.a1, -1, "A1");
  check_owner(s, s.b0, kCore1, "B0");
  return end(s);
}

bool bypass_two(uint64_t seed, bool filler) {
  const char* name = "murphi_pipe_bypass_two";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, filler ? "extension then Put, another set in between" : "extension then Put")) return false;
  Setup s(env, 611 + filler);
  s.covers.want("PutE A0 decided on the extended entry");
  send(env, kCore1, OP_GETS, s.a0);
  settle(env);
  env.decision_hook = [&](const Decision& d) {
    if (!d.parked && d.opcode == OP_PUTE && d.src == kCore1 && !d.stale) s.covers.hit("PutE A0 decided on the extended entry");
  };
  send(env, kCore1, OP_GETS, s.a1);
  env.step();
  if (filler) send(env, kCore0, OP_GETS, env.address(s.set + 40, 0x72, 0));
  env.step();
  send(env, kCore1, OP_PUTE, s.a0);
  settle(env);
  env.decision_hook = nullptr;
  BlockRecord rec = env.model.record(s.a1);
  if (rec.state != DirState::R || rec.owner != kCore1) env.fail("A1 is not core 1's region bit: " + rec.str());
  if (env.model.record(s.a0).state != DirState::I) env.fail("A0 is still tracked after its PutE");
  check_owner(s, s.a1, kCore1, "A1");
  return end(s);
}

bool evict_broadcast(uint64_t seed, int gap) {
  const char* name = "murphi_pipe_evict_broadcast";
  Env env(race_knobs(), seed, name);
  char title[96];
  std::snprintf(title, sizeof title, "lock of an eviction broadcast to a PutS, gap %d", gap);
  if (!begin(env, name, title)) return false;
  Setup s(env, 620 + gap);
  s.covers.want("S{0, 1} for B0 evicted");
  s.covers.want("PutS B0 parked behind the eviction");
  s.covers.want("PutS B0 decided stale");
  lock_ways(s, 2);

  // B0 shared by cores 0 and 1, then A0 as EM{0} with the Upgrade's CompAck held back
  send(env, kCore0, OP_GETS, s.b0);
  settle_for(env, 40);
  send(env, kCore1, OP_GETS, s.b0);
  settle_for(env, 40);
  make_owned_block(env, s.a0, kCore0, kCore1);
  env.knobs.extra_to_home[kCore0] = 300;
  settle_for(env, 60);
  if (env.model.set_occupancy(s.set) != kWays) env.fail("setup: the set is not full");

  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && !d.victim_region && d.victim_addr == s.b0) s.covers.hit("S{0, 1} for B0 evicted");
    if (d.opcode != OP_PUTS || d.src != kCore1 || d.addr != s.b0) return;
    if (d.parked && env.model.block_locked(s.b0)) s.covers.hit("PutS B0 parked behind the eviction");
    if (!d.parked && d.stale) s.covers.hit("PutS B0 decided stale");
  };
  send(env, kCore2, OP_GETS, s.a1);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  send(env, kCore1, OP_PUTS, s.b0);
  settle(env);
  env.knobs.extra_to_home[kCore0] = 0;
  if (snoops.get(OP_INV, kCore0, s.b0) != 1 || snoops.get(OP_INV, kCore1, s.b0) != 1) {
    env.fail("expected one Inv of B0 to each of cores 0 and 1");
  }
  expect_state(env, kCore2, s.a1, LineState::E, "core 2 after its GetS");
  return end(s);
}

bool history(uint64_t seed) {
  const char* name = "murphi_pipe_history";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "S3 patch from the write-buffer history")) return false;
  Setup s(env, 630);
  send(env, kCore1, OP_GETM, s.b0);
  for (int cycle = 0; cycle < 4; ++cycle) env.step();
  send(env, kCore0, OP_GETS, s.a1);
  settle(env);
  if (env.model.set_occupancy(s.set) != 2) env.fail("the two misses do not hold two entries");
  check_owner(s, s.b0, kCore1, "B0");
  check_owner(s, s.a1, kCore0, "A1");
  check_owner(s, s.a0, -1, "A0");
  return end(s);
}

bool lock_broadcast(uint64_t seed, int gap) {
  const char* name = "murphi_pipe_lock_broadcast";
  Env env(race_knobs(), seed, name);
  char title[96];
  std::snprintf(title, sizeof title, "lock of a GetM broadcast to a GetS, gap %d", gap);
  if (!begin(env, name, title)) return false;
  Setup s(env, 640 + gap);
  s.covers.want("GetS parked behind the GetM");
  s.covers.want("FwdGetS reaches core 1 after its data");
  env.decision_hook = [&](const Decision& d) {
    if (d.src == kCore0 && d.addr == s.a0 && d.parked && env.model.block_locked(s.a0)) {
      s.covers.hit("GetS parked behind the GetM");
    }
  };
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode != OP_FWDGETS || msg.dst != kCore1) return;
    if (env.caches[kCore1]->state(s.a0) == LineState::M) {
      s.covers.hit("FwdGetS reaches core 1 after its data");
    } else {
      env.fail("FwdGetS sent to core 1 before it holds A0");
    }
  };
  send(env, kCore1, OP_GETM, s.a0);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  send(env, kCore0, OP_GETS, s.a0);
  settle(env);
  expect_state(env, kCore0, s.a0, LineState::S, "core 0 after its GetS");
  return end(s);
}

bool park_broadcast(uint64_t seed, int gap) {
  const char* name = "murphi_pipe_park_broadcast";
  Env env(race_knobs(), seed, name);
  char title[96];
  std::snprintf(title, sizeof title, "two GetS of one block in a fully locked set, gap %d", gap);
  if (!begin(env, name, title)) return false;
  Setup s(env, 650 + gap);
  s.covers.want("both GetS parked");
  s.covers.want("core 0 decided first");
  s.covers.want("core 0 evicts a released entry");
  s.covers.want("core 1 demotes core 0");
  lock_ways(s, 0);
  std::set<int> parked;
  bool first_done = false;
  env.decision_hook = [&](const Decision& d) {
    if (d.addr != s.a1 || d.opcode != OP_GETS) return;
    if (d.parked) {
      parked.insert(d.src);
      if (parked.size() == 2) s.covers.hit("both GetS parked");
      return;
    }
    if (d.src == kCore0) {
      first_done = true;
      s.covers.hit("core 0 decided first");
      if (d.evict) s.covers.hit("core 0 evicts a released entry");
    } else if (d.src == kCore1) {
      if (!first_done) env.fail("core 1's GetS was decided ahead of core 0's");
      if (d.demotion) s.covers.hit("core 1 demotes core 0");
    }
  };
  send(env, kCore0, OP_GETS, s.a1);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  send(env, kCore1, OP_GETS, s.a1);
  settle(env);
  expect_state(env, kCore1, s.a1, LineState::S, "core 1 after its GetS");
  return end(s);
}

bool retry_order(uint64_t seed, int offset) {
  const char* name = "murphi_pipe_retry_order";
  Env env(race_knobs(), seed, name);
  char title[96];
  std::snprintf(title, sizeof title, "GetM %d cycles after the CompAck that wakes a parked GetS", offset);
  if (!begin(env, name, title)) return false;
  Setup s(env, 660 + offset);
  s.covers.want("GetS parked on core 1's tracker");
  s.covers.want("FwdGetS before the GetM's Invs");
  const int hold = 100;
  env.knobs.extra_to_home[kCore1] = hold;
  send(env, kCore1, OP_GETM, s.a0);
  for (int cycle = 0; cycle < 5; ++cycle) env.step();
  send(env, kCore0, OP_GETS, s.a0);

  std::vector<int> order;
  env.snoop_hook = [&](const Message& msg) {
    if (msg.addr == s.a0) order.push_back(msg.opcode);
  };
  env.decision_hook = [&](const Decision& d) {
    if (d.src == kCore0 && d.addr == s.a0 && d.parked) s.covers.hit("GetS parked on core 1's tracker");
  };
  uint64_t retired = 0;
  env.model.on_retire([&](const RetireInfo& info) {
    if (info.addr == s.a0 && !retired) retired = env.cycle();
  });

  // Core 1's CompAck leaves when its data arrives and takes the held latency to reach response in
  bool sent = false;
  for (int cycle = 0; cycle < 400 && !sent; ++cycle) {
    env.step();
    if (env.caches[kCore1]->state(s.a0) == LineState::M) {
      send(env, kCore2, OP_GETM, s.a0, env.knobs.mesh_base + hold + offset - 1);
      sent = true;
    }
  }
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  std::printf("  CompAck accepted in cycle %llu\n", static_cast<unsigned long long>(retired));
  if (order.size() >= 3 && order[0] == OP_FWDGETS && order[1] == OP_INV && order[2] == OP_INV) {
    s.covers.hit("FwdGetS before the GetM's Invs");
  } else {
    env.fail("snoops of A0 were not FwdGetS, then Inv to cores 1 and 0");
  }
  expect_state(env, kCore2, s.a0, LineState::M, "core 2 after its GetM");
  return end(s);
}

bool way_lock(uint64_t seed, int gap) {
  const char* name = "murphi_pipe_way_lock";
  Env env(race_knobs(), seed, name);
  char title[96];
  std::snprintf(title, sizeof title, "way lock of a new allocation seen by a later miss, gap %d", gap);
  if (!begin(env, name, title)) return false;
  Setup s(env, 670 + gap);
  s.covers.want("{0, A1} evicted");
  s.covers.want("core 0 gets A0 from core 1");
  lock_ways(s, 2);
  make_owned_block(env, s.a0, kCore1, kCore2);
  settle_for(env, 40);
  send(env, kCore0, OP_GETS, s.a1);
  settle_for(env, 60);
  if (env.model.set_occupancy(s.set) != kWays) env.fail("setup: the set is not full");

  SnoopCount snoops;
  env.snoop_hook = [&](const Message& msg) { snoops.add(msg); };
  env.decision_hook = [&](const Decision& d) {
    if (d.evict && d.victim_region && d.victim_owner == kCore0) s.covers.hit("{0, A1} evicted");
  };
  uint64_t forwards = env.model.cover(COV_FORWARD);
  send(env, kCore0, OP_GETS, s.a0);
  for (int cycle = 0; cycle < gap; ++cycle) env.step();
  send(env, kCore1, OP_GETS, s.b0);
  settle(env);
  if (snoops.get(OP_INV, kCore1, s.a0) || snoops.get(OP_INV, kCore0, s.a0) ||
      snoops.get(OP_BACKINV, kCore1, s.a0)) {
    env.fail("A0 was invalidated although its way is locked");
  }
  if (snoops.backinvs(kCore0, s.a1) != 1) env.fail("expected one BackInv of A1 to core 0");
  if (env.model.cover(COV_FORWARD) == forwards + 1 && env.caches[kCore0]->state(s.a0) == LineState::S) {
    s.covers.hit("core 0 gets A0 from core 1");
  }
  return end(s);
}

bool wbuf_patch(uint64_t seed) {
  const char* name = "murphi_pipe_wbuf_patch";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "S3 patch from the write buffer")) return false;
  Setup s(env, 680);
  send(env, kCore1, OP_GETS, s.a0);
  env.step();
  send(env, kCore0, OP_GETS, s.b0);
  env.step();
  env.step();
  send(env, kCore0, OP_GETS, s.a1);
  settle(env);
  if (env.model.set_occupancy(s.set) != 3) env.fail("the three misses do not hold three entries");
  check_owner(s, s.a0, kCore1, "A0");
  check_owner(s, s.a1, kCore0, "A1");
  check_owner(s, s.b0, kCore0, "B0");
  return end(s);
}

bool tracker_last_free(uint64_t seed) {
  const char* name = "murphi_tracker_last_free";
  Env env(race_knobs(), seed, name);
  if (!begin(env, name, "two lookups a cycle apart need the last free tracker")) return false;
  Setup s(env, 690);
  s.covers.want("GetS A1 decided after a held transaction retired");

  // Hold 62 trackers with GetS to other sets whose CompAck is held back
  const int held = kTrackers - 2;
  for (int index = 0; index < held; ++index) {
    int core = kLockCores + index;
    env.knobs.extra_to_home[core] = kLongestHold;
    send(env, core, OP_GETS, env.address(s.set + 1 + index, 0x73, 0));
    env.step();
  }
  env.run(40);
  if (env.model.active_transactions() != held) {
    env.fail("setup: " + std::to_string(env.model.active_transactions()) + " trackers held, not " +
             std::to_string(held));
  }
  uint64_t first_retired = 0;
  env.model.on_retire([&](const RetireInfo& info) {
    if (!first_retired && info.addr != s.a1) first_retired = env.cycle();
  });
  uint64_t decided = 0;
  env.decision_hook = [&](const Decision& d) {
    if (!d.parked && d.src == kCore1 && d.addr == s.a1) decided = env.cycle();
  };
  // Core 1's own CompAcks are held back too, so that no tracker frees before a held one retires
  env.knobs.extra_to_home[kCore1] = 300;
  send(env, kCore1, OP_GETS, s.b0);
  env.step();
  send(env, kCore1, OP_GETS, s.a0);
  env.step();
  send(env, kCore1, OP_GETS, s.a1);
  settle(env);
  env.knobs.extra_to_home[kCore1] = 0;
  std::printf("  first held transaction retired in cycle %llu, GetS A1 decided in cycle %llu\n",
              static_cast<unsigned long long>(first_retired), static_cast<unsigned long long>(decided));
  if (decided && first_retired && decided > first_retired) {
    s.covers.hit("GetS A1 decided after a held transaction retired");
  }
  expect_state(env, kCore1, s.a1, LineState::E, "core 1 after its GetS of A1");
  return end(s);
}

bool run_all(uint64_t seed) {
  bool ok = true;
  ok &= demotion_put_in_flight(seed);
  ok &= invariant_pending_snoop(seed);
  ok &= merge_target_locked(seed);
  ok &= bypass_one(seed);
  ok &= bypass_two(seed, false);
  ok &= bypass_two(seed, true);
  for (int gap : {2, 1, 3, 4}) ok &= evict_broadcast(seed, gap);
  ok &= history(seed);
  for (int gap = 1; gap <= 4; ++gap) ok &= lock_broadcast(seed, gap);
  for (int gap = 1; gap <= 4; ++gap) ok &= park_broadcast(seed, gap);
  for (int offset = 0; offset <= 4; ++offset) ok &= retry_order(seed, offset);
  for (int gap : {2, 1, 3}) ok &= way_lock(seed, gap);
  ok &= wbuf_patch(seed);
  ok &= pute_crossing_fwdgets(seed);
  ok &= putm_crossing_backinv(seed);
  ok &= region_victim_overlap(seed);
  ok &= second_sharer_victim(seed);
  ok &= tracker_last_free(seed);
  ok &= upgrade_crossing_inv(seed);
  return ok;
}

}  // namespace

std::vector<RaceTest> murphi_tests() {
  return {
      {"murphi",
       [](uint64_t seed) {
         g_rlog = 1;
         return run_all(seed);
       }},
      {"murphi_reset_mode",
       [](uint64_t seed) {
         g_rlog = 3;
         return run_all(seed);
       }},
  };
}

}  // namespace bzd
