// Mode change, hostile traffic and error log tests

#include "bzd_modes.h"

#include <algorithm>
#include <cstdio>
#include <string>

#include "bzd_regs.h"

namespace bzd {

namespace {

Mode make_mode(int rlog, bool hash, bool lazy) {
  Mode mode;
  mode.rlog = rlog;
  mode.hash = hash;
  mode.lazy = lazy;
  return mode;
}

std::string mode_text(const Mode& mode) {
  return "region " + std::to_string(1 << mode.rlog) + (mode.hash ? " hashed" : " plain") +
         (mode.lazy ? " lazy" : " no lazy merge");
}

bool finish(Env& env, const std::string& what) {
  env.drain(400000);
  std::printf("  registers against the model\n");
  env.check_registers();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what.c_str());
  return ok;
}

void expect_reg(Env& env, uint32_t offset, const char* name, uint32_t want) {
  uint32_t seen = env.read_reg(offset);
  if (seen != want) env.fail(std::string(name) + " reads " + hex(seen) + ", expected " + hex(want));
}

uint32_t status_bits(Env& env) {
  return env.read_reg(BZD_STATUS_OFFSET) &
         (BZD_STATUS_INIT_MASK | BZD_STATUS_DRAIN_MASK | BZD_STATUS_FLUSHED_MASK | BZD_STATUS_IDLE_MASK);
}

// Loads and stores that leave block and region entries, some dirty, in sets spread over the array
void populate(Env& env, int count, bool stores) {
  for (int index = 0; index < count; ++index) {
    int core = index % kCores;
    Addr addr = env.address((index * 41 + 3) % kSets, static_cast<uint32_t>(0x100 + index), index % 4);
    if (stores && index % 2) {
      env.caches[core]->store(addr);
    } else {
      env.caches[core]->load(addr);
    }
    env.step();
  }
  env.drain();
}

// Random loads, stores, evictions and hostile messages over a few sets, remapped whenever the mode changes
class Traffic {
 public:
  Traffic(Env& env, std::vector<Mode> modes) : env_(env), modes_(std::move(modes)) { remap(); }

  int issued() const { return issued_; }

  void remap() {
    applied_ = Env::mode_value(env_.model.mode());
    sets_.clear();
    while (static_cast<int>(sets_.size()) < kSetsUsed) {
      int set = env_.random(0, kSets - 1);
      if (std::find(sets_.begin(), sets_.end(), set) == sets_.end()) sets_.push_back(set);
    }
    favourite_.assign(kCores, 0);
    for (int& region : favourite_) region = env_.random(0, kSetsUsed * kRegionsPerSet - 1);
  }

  // Each footprint group is 16 blocks of one set, one region at size 16 and sixteen in plain sparse mode
  Addr region_addr(int region, int block) const {
    int region_blocks = 1 << env_.model.mode().rlog;
    int set = sets_[static_cast<size_t>(region % kSetsUsed)];
    uint32_t group = static_cast<uint32_t>(0x40 + region / kSetsUsed);
    uint32_t upper = group * static_cast<uint32_t>(16 / region_blocks) + static_cast<uint32_t>(block / region_blocks);
    return env_.address(set, upper, block % region_blocks);
  }

  // Issue for one cycle, then step the clock
  void tick(double issue_rate) {
    if (Env::mode_value(env_.model.mode()) != applied_) remap();
    for (int core = 0; core < kCores; ++core) {
      if (!env_.chance(issue_rate)) continue;
      Cache& cache = *env_.caches[core];
      if (cache.outstanding() >= env_.knobs.cache_outstanding) continue;
      bool own = env_.chance(0.6);
      int region = own ? favourite_[core] : favourite_[env_.random(0, kCores - 1)];
      if (!own && env_.chance(0.25)) region = env_.random(0, kSetsUsed * kRegionsPerSet - 1);
      Addr addr = region_addr(region, own ? env_.random(0, 5) : env_.random(0, 15));
      double pick = env_.random(0, 999) / 1000.0;
      bool done = false;
      if (pick < 0.01) {
        done = hostile_operation(env_, core, addr, modes_);
      } else if (pick < 0.08) {
        done = cache.evict_any();
      } else if (own ? pick < 0.5 : pick < 0.85) {
        done = cache.load(addr);
      } else {
        done = cache.store(addr);
      }
      if (done) ++issued_;
    }
    env_.step();
  }

 private:
  static constexpr int kSetsUsed = 10;
  static constexpr int kRegionsPerSet = 12;
  Env& env_;
  std::vector<Mode> modes_;
  uint32_t applied_ = 0;
  std::vector<int> sets_;
  std::vector<int> favourite_;
  int issued_ = 0;
};

// Register reset values, refusals, ignored commits and one idle mode change

bool mode_registers(uint64_t seed) {
  Env env(race_knobs(), seed, "mode_registers");
  std::printf("-- mode register sequence\n");
  env.reset();

  // A MODE write in the first cycle after reset meets the reset walk (R14)
  std::printf("  MODE write in the first cycle after reset\n");
  env.write_mode(make_mode(4, true, true));
  if (!(status_bits(env) & BZD_STATUS_INIT_MASK)) env.fail("STATUS does not show the reset walk after reset");
  if (!env.wait_ready()) return false;
  env.run(4);

  // Reset values
  std::printf("  reset values\n");
  expect_reg(env, BZD_ID_OFFSET, "ID", BZD_ID_VALUE);
  expect_reg(env, BZD_PARAMS_OFFSET, "PARAMS", BZD_PARAMS_RESET);
  expect_reg(env, BZD_MODE_OFFSET, "MODE", BZD_MODE_RESET);
  expect_reg(env, BZD_PACE_OFFSET, "PACE", BZD_PACE_RESET);
  expect_reg(env, BZD_IRQ_EN_OFFSET, "IRQ_EN", BZD_IRQ_EN_RESET);
  expect_reg(env, BZD_STATUS_OFFSET, "STATUS", BZD_STATUS_IDLE_MASK);

  // A commit while running is ignored, and region sizes above 16 blocks are refused
  std::printf("  commit while running, region sizes above 16\n");
  if (env.commit_mode()) env.fail("a commit while running was applied");
  for (int rlog = 5; rlog <= 7; ++rlog) env.write_mode(make_mode(rlog, false, true));
  expect_reg(env, BZD_MODE_OFFSET, "MODE", BZD_MODE_RESET);

  // Entries to flush, some of them dirty
  populate(env, 64, true);

  // Accepted write, then a refused write and an ignored commit while the drain runs
  Mode next = make_mode(4, true, false);
  std::printf("  MODE write to %s\n", mode_text(next).c_str());
  if (!env.write_mode(next)) return false;
  std::printf("  MODE write and commit while the drain runs\n");
  env.write_mode(make_mode(1, false, true));
  if (env.commit_mode()) env.fail("a commit while the drain runs was applied");
  if (!env.wait_flushed()) return false;
  std::printf("  flushed after %llu flush evictions, Flush in cycle %llu, FlushDone in cycle %llu\n",
              (unsigned long long)env.model.flush_evictions(), (unsigned long long)env.flush_cycle(),
              (unsigned long long)env.flush_done_cycle());

  // Refused while flushed, then the commit applies the pending mode
  std::printf("  MODE write while flushed, then the commit\n");
  env.write_mode(make_mode(2, false, true));
  if (!env.commit_mode()) env.fail("the commit while flushed was not applied");
  expect_reg(env, BZD_STATUS_OFFSET, "STATUS", BZD_STATUS_IDLE_MASK);

  // Traffic under the new mode, and a second commit that must be ignored
  populate(env, 64, true);
  if (env.commit_mode()) env.fail("a second commit was applied");
  return finish(env, "mode register sequence");
}

// A reset while the drain runs and while flushed returns to the reset mode

bool mode_reset(uint64_t seed) {
  Env env(race_knobs(), seed, "mode_reset");
  std::printf("-- reset during the mode sequence\n");
  if (!start_race(env)) return false;
  for (int when = 0; when < 2; ++when) {
    // Loads only before the reset in the drain, so that the caches lose no dirty data
    populate(env, 96, when == 1);
    if (!env.write_mode(make_mode(when ? 0 : 4, true, true))) return false;
    if (when == 0) {
      env.run(300);
      std::printf("  reset 300 cycles into the drain, STATUS 0x%x\n", status_bits(env));
    } else {
      if (!env.wait_flushed()) return false;
      std::printf("  reset while flushed\n");
    }
    env.restart();
    if (!(status_bits(env) & BZD_STATUS_INIT_MASK)) env.fail("STATUS does not show the reset walk after reset");
    if (!env.wait_ready()) return false;
    env.run(4);
    expect_reg(env, BZD_MODE_OFFSET, "MODE", BZD_MODE_RESET);
    expect_reg(env, BZD_STATUS_OFFSET, "STATUS", BZD_STATUS_IDLE_MASK);

    // The slice works in the reset mode and can change mode again
    populate(env, 64, true);
    if (!env.change_mode(make_mode(2, false, true))) return false;
    populate(env, 64, true);
    if (!env.change_mode(Mode{})) return false;
  }
  return finish(env, "reset during the drain and while flushed");
}

// A flush whose last eviction is a full, dirty 16-block region still writing back (R13)

bool mode_flush_paced(uint64_t seed) {
  Knobs knobs = race_knobs();
  knobs.llc_latency_min = 60;
  knobs.llc_latency_max = 90;
  Env env(knobs, seed, "mode_flush_paced");
  std::printf("-- flush ending with a paced region eviction\n");
  if (!start_race(env)) return false;
  if (!env.change_mode(make_mode(4, false, true))) return false;
  const int pace = 40;
  env.write_reg(BZD_PACE_OFFSET, pace);
  env.model.set_pace(pace);

  // A few entries in low sets, then core 8 writes every block of one region in the last set
  populate(env, 32, true);
  int owner = 8;
  std::vector<Addr> blocks;
  for (int block = 0; block < 16; ++block) blocks.push_back(env.address(kSets - 1, 0x77, block));
  for (Addr addr : blocks) {
    env.caches[owner]->store(addr);
    env.drain();
  }
  if (env.model.record(blocks[15]).state != DirState::R) env.fail("setup: the region entry does not hold block 15");

  uint64_t last_backinv = 0;
  int backinvs = 0;
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode == OP_BACKINV && msg.dst == owner && group_base(msg.addr) == group_base(blocks[0])) {
      last_backinv = env.cycle();
      ++backinvs;
    }
  };
  if (!env.write_mode(make_mode(3, false, true))) return false;
  if (!env.wait_flushed()) return false;
  std::printf("  %d BackInvs to the owner, the last in cycle %llu, last WriteDone in cycle %llu, Flush in cycle %llu\n",
              backinvs, (unsigned long long)last_backinv, (unsigned long long)env.last_write_done_cycle(),
              (unsigned long long)env.flush_cycle());
  if (backinvs != 16) env.fail("the region victim got " + std::to_string(backinvs) + " BackInvs, expected 16");
  if (env.flush_cycle() <= env.last_write_done_cycle()) env.fail("the Flush left before the last WriteDone");
  if (!env.commit_mode()) env.fail("the commit while flushed was not applied");

  // Every block comes back with its last store, through this home or the stand-in
  for (Addr addr : blocks) env.caches[20]->load(addr);
  env.drain();
  std::printf("  %llu requests re-sent to another home after the change\n", (unsigned long long)env.stats.rerouted);
  return finish(env, "flush ending with a paced 16-block region eviction");
}

// Random traffic with mode changes under load, requests held at request in across every switch

bool mode_traffic(uint64_t seed) {
  Knobs knobs;
  knobs.mesh_jitter = 8;
  knobs.cache_lines = 10;
  knobs.cache_outstanding = 2;
  knobs.hostile_rate = 0.01;
  knobs.llc_ready_rate = 0.8;
  knobs.credit_late_rate = 0.05;
  knobs.credit_delay = 2;
  for (int core = 0; core < kCores; core += 9) knobs.extra_to_home[core] = 60;
  Env env(knobs, seed, "mode_traffic");
  std::printf("-- mode changes under random traffic\n");
  if (!start_race(env)) return false;

  std::vector<Mode> modes = {make_mode(4, true, true), make_mode(1, false, false), make_mode(0, true, true),
                             make_mode(2, true, false), make_mode(3, false, true)};
  std::vector<Mode> all = modes;
  all.push_back(Mode{});
  Traffic traffic(env, all);
  const int per_mode = 1200;
  const double rate = 0.006;
  bool busy_write_done = false;
  bool ignored_commit_done = false;

  for (size_t index = 0; index <= modes.size() && !env.failed(); ++index) {
    int target = traffic.issued() + per_mode;
    while (traffic.issued() < target && !env.failed()) traffic.tick(rate);
    std::printf("  %d operations issued by cycle %llu under %s\n", traffic.issued(), (unsigned long long)env.cycle(),
                mode_text(env.model.mode()).c_str());
    if (index == modes.size()) break;

    // Switch while the caches keep issuing, so requests wait at request in
    const Mode& next = modes[index];
    std::printf("  MODE write to %s in cycle %llu\n", mode_text(next).c_str(), (unsigned long long)env.cycle());
    if (!env.write_mode(next)) break;
    uint64_t began = env.cycle();
    bool flushed = false;
    while (!flushed && !env.failed() && env.cycle() - began < 400000) {
      for (int cycle = 0; cycle < 40; ++cycle) traffic.tick(rate);
      if (!busy_write_done && env.cycle() - began > 200) {
        std::printf("  MODE write while the drain runs\n");
        env.write_mode(modes[(index + 1) % modes.size()]);
        busy_write_done = true;
      }
      if (!ignored_commit_done && env.cycle() - began > 300) {
        std::printf("  commit while the drain runs\n");
        if (env.commit_mode()) env.fail("a commit while the drain runs was applied");
        ignored_commit_done = true;
      }
      uint32_t status = status_bits(env);
      flushed = (status & BZD_STATUS_FLUSHED_MASK) != 0;
      if (!flushed && !(status & BZD_STATUS_DRAIN_MASK)) {
        env.fail("STATUS reads " + hex(status) + " before flushed, the drain bit fell");
      }
    }
    if (!flushed) {
      env.fail("the slice did not report flushed within 400,000 cycles of the MODE write");
      std::vector<std::string> lines = env.model.leftovers();
      for (size_t line = 0; line < lines.size() && line < 20; ++line) std::printf("  %s\n", lines[line].c_str());
      break;
    }
    if (!env.model.flushed()) env.fail("STATUS shows flushed before FlushDone reached the slice");
    std::printf("  flushed in cycle %llu after %llu flush evictions, %zu requests waiting at request in\n",
                (unsigned long long)env.cycle(), (unsigned long long)env.model.flush_evictions(),
                env.mesh.request_port.size());
    if (!env.commit_mode()) env.fail("the commit while flushed was not applied");
  }

  std::printf("  draining\n");
  env.drain(400000);
  std::printf("  %llu requests accepted, %llu decided, %llu re-sent to another home, longest request %llu cycles\n",
              (unsigned long long)env.stats.accepted, (unsigned long long)env.stats.decided,
              (unsigned long long)env.stats.rerouted, (unsigned long long)env.stats.max_completion);
  std::printf("  hostile messages:");
  for (int kind = 0; kind < kNumHostileKinds; ++kind) {
    std::printf("%s %s %llu", kind ? "," : "", hostile_name(kind), (unsigned long long)env.stats.hostile[kind]);
  }
  std::printf("\n");
  if (env.stats.rerouted == 0) env.fail("no request was re-sent after a mode change, so the case was not reached");
  return finish(env, "mode changes under random traffic");
}

// Error log, counters and interrupt, one event at a time

struct LogView {
  bool valid = false;
  bool overflow = false;
  int type = 0;
  int source = 0;
  Addr addr = 0;
  uint32_t count = 0;
};

LogView read_log(Env& env) {
  LogView log;
  uint32_t info = env.read_reg(BZD_ERR_INFO_OFFSET);
  log.valid = info & BZD_ERR_INFO_VALID_MASK;
  log.overflow = info & BZD_ERR_INFO_OVERFLOW_MASK;
  log.type = static_cast<int>((info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  log.source = static_cast<int>((info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT);
  log.addr = env.read_reg(BZD_ERR_ADDR_LO_OFFSET) |
             (Addr{env.read_reg(BZD_ERR_ADDR_HI_OFFSET) & BZD_ERR_ADDR_HI_MASK} << 32);
  log.count = env.read_reg(BZD_ERR_COUNT_OFFSET);
  return log;
}

void expect_log(Env& env, const std::string& step, const LogView& want) {
  LogView seen = read_log(env);
  std::printf("  %-40s valid %d overflow %d type %2d source %3d addr %-12s count %u\n", step.c_str(), seen.valid,
              seen.overflow, seen.type, seen.source, hex(seen.addr).c_str(), seen.count);
  bool same = seen.valid == want.valid && seen.overflow == want.overflow && seen.count == want.count;
  if (want.valid) same &= seen.type == want.type && seen.source == want.source && seen.addr == want.addr;
  if (!same) {
    env.fail(step + ": the log reads valid " + std::to_string(seen.valid) + " overflow " +
             std::to_string(seen.overflow) + " type " + std::to_string(seen.type) + " source " +
             std::to_string(seen.source) + " addr " + hex(seen.addr) + " count " + std::to_string(seen.count) +
             ", expected valid " + std::to_string(want.valid) + " overflow " + std::to_string(want.overflow) +
             " type " + std::to_string(want.type) + " source " + std::to_string(want.source) + " addr " +
             hex(want.addr) + " count " + std::to_string(want.count));
  }
}

void clear_log(Env& env) {
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  env.model.clear_error_log();
  env.write_reg(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK);
  env.model.clear_irq_status(BZD_IRQ_ALL_MASK);
}

void expect_irq(Env& env, const std::string& step, uint32_t status, bool line) {
  uint32_t seen = env.read_reg(BZD_IRQ_STATUS_OFFSET);
  if (seen != status) env.fail(step + ": IRQ_STATUS reads " + hex(seen) + ", expected " + hex(status));
  if (env.irq() != line) env.fail(step + ": irq is " + std::to_string(env.irq()) + ", expected " + std::to_string(line));
}

bool error_log(uint64_t seed) {
  Env env(race_knobs(), seed, "error_log");
  std::printf("-- error log, counters and interrupt\n");
  if (!start_race(env)) return false;

  // Reset values of the log, the interrupt and every counter
  expect_log(env, "after reset", LogView{});
  expect_irq(env, "after reset", 0, false);
  for (uint32_t index = 0; index < BZD_NUM_COUNTERS; ++index) {
    expect_reg(env, BZD_CNT_OFFSET(index), "counter", BZD_CNT_RESET);
  }

  // First error, then a second that only counts and sets overflow
  Addr first = env.address(12, 0x31, 2);
  Addr second = env.address(13, 0x32, 1);
  env.inject_hostile_request(HOSTILE_RESERVED, 3, first);
  env.drain();
  expect_log(env, "reserved opcode from core 3", {true, false, BZD_ELOG_RESERVED, 3, first, 1});
  expect_irq(env, "reserved opcode", BZD_IRQ_REJECTED_MASK, true);
  env.inject_hostile_request(HOSTILE_RANGE, 0, second);
  env.drain();
  expect_log(env, "then an out-of-range requester", {true, true, BZD_ELOG_RESERVED, 3, first, 2});

  // Per-class enable and W1C status
  env.write_reg(BZD_IRQ_EN_OFFSET, 0);
  expect_irq(env, "IRQ_EN cleared", BZD_IRQ_REJECTED_MASK, false);
  env.write_reg(BZD_IRQ_EN_OFFSET, BZD_IRQ_EN_RESET);
  expect_irq(env, "IRQ_EN restored", BZD_IRQ_REJECTED_MASK, true);
  env.write_reg(BZD_IRQ_STATUS_OFFSET, 0);
  expect_irq(env, "IRQ_STATUS written with 0", BZD_IRQ_REJECTED_MASK, true);
  env.write_reg(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_REJECTED_MASK);
  env.model.clear_irq_status(BZD_IRQ_REJECTED_MASK);
  expect_irq(env, "IRQ_STATUS cleared", 0, false);

  // The W1C clear of the log also restarts ERR_COUNT
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  env.model.clear_error_log();
  expect_log(env, "log cleared", LogView{});

  // Each rejected and stale case alone, with its type, source and address
  struct Case {
    const char* name;
    int type;
    int irq_mask;
    std::function<void(int core, Addr addr)> inject;
  };
  std::vector<Case> cases = {
      {"wrong class on request in", BZD_ELOG_CLASS, BZD_IRQ_REJECTED_MASK,
       [&](int core, Addr addr) { env.inject_hostile_request(HOSTILE_CLASS, core, addr); }},
      {"misrouted address", BZD_ELOG_HOME, BZD_IRQ_REJECTED_MASK,
       [&](int core, Addr addr) { env.inject_hostile_request(HOSTILE_MISROUTED, core, addr); }},
      {"acknowledgement never asked for", BZD_ELOG_ACK, BZD_IRQ_REJECTED_MASK,
       [&](int core, Addr addr) {
         Message ack;
         ack.opcode = OP_INVACK;
         ack.src = core;
         ack.dst = env.knobs.home_id;
         ack.tracker = 5;
         ack.gen = 9;
         ack.addr = addr;
         env.mesh.send(Channel::ResponseIn, ack, 3);
       }},
      {"PutM from a non-owner", BZD_ELOG_STALE_PUT, BZD_IRQ_STALE_MASK,
       [&](int core, Addr addr) { env.caches[core]->hostile_put(addr, OP_PUTM); }},
      {"Upgrade from a non-sharer", BZD_ELOG_STALE_UPG, BZD_IRQ_STALE_MASK,
       [&](int core, Addr addr) { env.caches[core]->hostile_upgrade(addr); }},
  };
  int core = 40;
  for (const auto& test : cases) {
    Addr addr = env.address(20 + core, 0x50 + static_cast<uint32_t>(core), core % 8);
    if (test.type == BZD_ELOG_HOME) addr = env.misrouted_address(20 + core, 0x50);
    clear_log(env);
    test.inject(core, addr);
    env.drain();
    expect_log(env, test.name, {true, false, test.type, core, addr, 1});
    bool line = (test.irq_mask & BZD_IRQ_EN_RESET) != 0;
    expect_irq(env, test.name, static_cast<uint32_t>(test.irq_mask), line);
    ++core;
  }

  // Stale events raise the interrupt only once their class is enabled
  env.write_reg(BZD_IRQ_EN_OFFSET, BZD_IRQ_ALL_MASK);
  expect_irq(env, "stale class enabled", BZD_IRQ_STALE_MASK, true);
  env.write_reg(BZD_IRQ_EN_OFFSET, BZD_IRQ_EN_RESET);

  // Messages that response in drops
  struct Dropped {
    const char* name;
    int kind;
    int type;
  };
  for (const Dropped& test : {Dropped{"reserved opcode on response in", HOSTILE_RSP_RESERVED, BZD_ELOG_RESERVED},
                              Dropped{"wrong class on response in", HOSTILE_RSP_CLASS, BZD_ELOG_CLASS}}) {
    clear_log(env);
    env.inject_hostile_response(test.kind, core);
    env.drain();
    LogView seen = read_log(env);
    std::printf("  %-40s valid %d type %d source %d count %u\n", test.name, seen.valid, seen.type, seen.source,
                seen.count);
    if (!seen.valid || seen.type != test.type || seen.source != core || seen.count != 1) {
      env.fail(std::string(test.name) + ": the log reads type " + std::to_string(seen.type) + " source " +
               std::to_string(seen.source) + " count " + std::to_string(seen.count));
    }
    expect_irq(env, test.name, BZD_IRQ_REJECTED_MASK, true);
    ++core;
  }

  // A refused MODE write logs type 13 with source 0 and address 0
  clear_log(env);
  env.write_mode(make_mode(6, false, true));
  expect_log(env, "refused MODE write", {true, false, BZD_ELOG_REFUSED, 0, 0, 1});
  expect_irq(env, "refused MODE write", BZD_IRQ_REFUSED_MASK, true);
  expect_reg(env, BZD_CNT_REFUSED_OFFSET, "CNT_REFUSED", 1);

  // Any write clears a counter
  uint32_t rejected = env.read_reg(BZD_CNT_REJECT_OFFSET);
  std::printf("  CNT_REJECT %u before a write\n", rejected);
  if (rejected == 0) env.fail("CNT_REJECT counted nothing");
  env.write_reg(BZD_CNT_REJECT_OFFSET, 0x1234);
  env.model.clear_counter(CNT_REJECT);
  expect_reg(env, BZD_CNT_REJECT_OFFSET, "CNT_REJECT after a write", 0);

  // Unmapped offsets read 0 with PSLVERR, and a write to ID is ignored without an error
  for (uint32_t offset : {0x030u, 0x03Cu, 0x068u, 0x100u, 0xFFCu}) {
    bool error = false;
    uint32_t value = env.read_reg(offset, &error);
    if (value != 0 || !error) {
      env.fail("unmapped offset " + hex(offset) + " reads " + hex(value) + " with PSLVERR " + std::to_string(error));
    }
  }
  if (!env.write_reg(BZD_ID_OFFSET, 0)) env.fail("a write to ID answered with PSLVERR");
  expect_reg(env, BZD_ID_OFFSET, "ID after a write", BZD_ID_VALUE);
  return finish(env, "error log, counters and interrupt");
}

}  // namespace

// Hostile operations at random. A misrouted address must stay misrouted in every mode of the run.
bool hostile_operation(Env& env, int core, Addr addr, const std::vector<Mode>& modes) {
  Cache& cache = *env.caches[core];
  switch (env.random(0, 9)) {
    case 0: env.inject_stray_ack(); return true;
    case 1: {
      BlockRecord rec = env.model.record(addr);
      bool owner = (rec.state == DirState::EM || rec.state == DirState::R) && rec.owner == core;
      if (owner || cache.state(addr) == LineState::E || cache.state(addr) == LineState::M) return false;
      if (!cache.hostile_put(addr, OP_PUTM)) return false;
      ++env.stats.hostile[HOSTILE_PUTM];
      return true;
    }
    case 2: {
      Addr former = addr;
      if (!cache.former_sharer_line(former) && cache.holds(addr)) return false;
      if (env.model.record(former).sharers[core]) return false;
      if (!cache.hostile_upgrade(former)) return false;
      ++env.stats.hostile[HOSTILE_UPGRADE];
      return true;
    }
    case 3: return env.inject_hostile_request(HOSTILE_RESERVED, core, addr);
    case 4: return env.inject_hostile_request(HOSTILE_CLASS, core, addr);
    case 5: return env.inject_hostile_request(HOSTILE_RANGE, core, addr);
    case 6: {
      for (int attempt = 0; attempt < 16; ++attempt) {
        Addr other = env.misrouted_address(env.random(0, kSets - 1), static_cast<uint32_t>(env.random(1, 0xffff)));
        bool everywhere = true;
        std::vector<Mode> check = modes;
        check.push_back(env.model.mode());
        check.push_back(env.model.pending_mode());
        for (const Mode& mode : check) everywhere &= map_address(other, mode.rlog, mode.hash).home != env.knobs.home_id;
        if (everywhere) return env.inject_hostile_request(HOSTILE_MISROUTED, core, other);
      }
      return false;
    }
    case 7: return env.inject_hostile_response(HOSTILE_RSP_RESERVED, core);
    case 8: return env.inject_hostile_response(HOSTILE_RSP_CLASS, core);
    default: return env.inject_hostile_response(HOSTILE_RSP_RANGE, core);
  }
}

bool cover_possible(int cover, const Mode& mode) {
  switch (cover) {
    case COV_DEMOTION:
    case COV_REGION_EVICT: return mode.rlog > 0;
    case COV_FOLD: return mode.rlog > 0 && mode.lazy;
    default: return true;
  }
}

std::vector<RaceTest> mode_tests() {
  return {
      {"mode_registers", mode_registers},
      {"mode_reset", mode_reset},
      {"mode_flush_paced", mode_flush_paced},
      {"mode_traffic", mode_traffic},
      {"error_log", error_log},
  };
}

}  // namespace bzd
