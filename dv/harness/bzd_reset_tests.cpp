// Brazos-DIR reset tests

#include "bzd_reset_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vbzd_top.h"
#include "bzd_env.h"
#include "bzd_regs.h"
#include "verilated.h"

namespace bzd {

namespace {

// Random traffic with hostile messages and backpressure
Knobs traffic_knobs() {
  Knobs knobs;
  knobs.mesh_jitter = 8;
  knobs.cache_lines = 10;
  knobs.cache_outstanding = 2;
  knobs.hostile_rate = 0.01;
  knobs.llc_ready_rate = 0.8;
  knobs.credit_late_rate = 0.05;
  knobs.credit_delay = 2;
  for (int core = 0; core < kCores; core += 9) knobs.extra_to_home[core] = 60;
  for (int core = 4; core < kCores; core += 11) knobs.extra_from_home[core] = 40;
  return knobs;
}

bool finish(Env& env, const std::string& what, uint64_t limit = 100000) {
  env.drain(limit);
  std::printf("  registers against the model\n");
  env.check_registers();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what.c_str());
  return ok;
}

// Loads, stores, evictions and hostile messages over a few sets, as in the random test
class Traffic {
 public:
  explicit Traffic(Env& env) : env_(env) {
    while (static_cast<int>(sets_.size()) < kTrafficSets) {
      int set = env.random(0, kSets - 1);
      if (std::find(sets_.begin(), sets_.end(), set) == sets_.end()) sets_.push_back(set);
    }
    for (int& region : favourite_) region = env.random(0, kRegions - 1);
  }

  void tick(double rate) {
    for (int core = 0; core < kCores; ++core) {
      if (!env_.chance(rate)) continue;
      Cache& cache = *env_.caches[static_cast<size_t>(core)];
      if (cache.outstanding() >= env_.knobs.cache_outstanding) continue;
      bool own = env_.chance(0.6);
      int region = own ? favourite_[core] : favourite_[env_.random(0, kCores - 1)];
      Addr addr = address(region, own ? env_.random(0, 5) : env_.random(0, 15));
      int pick = env_.random(0, 999);
      bool done = false;
      if (pick < 10 && env_.knobs.hostile_rate > 0) {
        done = hostile(cache, core, addr);
      } else if (pick < 80) {
        done = cache.evict_any();
      } else if (own ? pick < 500 : pick < 850) {
        done = cache.load(addr);
      } else {
        done = cache.store(addr);
      }
      if (done) ++issued;
    }
  }

  uint64_t issued = 0;

 private:
  static constexpr int kTrafficSets = 8;
  static constexpr int kRegions = kTrafficSets * 10;

  // Each group is 16 blocks of one set
  Addr address(int region, int block) const {
    int region_blocks = 1 << env_.model.mode().rlog;
    int set = sets_[static_cast<size_t>(region % kTrafficSets)];
    uint32_t group = static_cast<uint32_t>(0x40 + region / kTrafficSets);
    uint32_t upper = group * static_cast<uint32_t>(16 / region_blocks) + static_cast<uint32_t>(block / region_blocks);
    return env_.address(set, upper, block % region_blocks);
  }

  bool hostile(Cache& cache, int core, Addr addr) {
    switch (env_.random(0, 2)) {
      case 0: env_.inject_stray_ack(); return true;
      case 1: {
        BlockRecord rec = env_.model.record(addr);
        bool owner = (rec.state == DirState::EM || rec.state == DirState::R) && rec.owner == core;
        if (owner || cache.state(addr) == LineState::E || cache.state(addr) == LineState::M) return false;
        return cache.hostile_put(addr, OP_PUTM);
      }
      default: return !env_.model.record(addr).sharers[core] && cache.hostile_upgrade(addr);
    }
  }

  Env& env_;
  std::vector<int> sets_;
  std::array<int, kCores> favourite_{};
};

// Pins in reset and in the first cycle after it, and every outbound flit
struct Watch {
  uint64_t first = 0;
  bool armed = false;
  bool seen = false;
  bool request_ready = false;
  bool response_valid = false;
  bool response_ready = false;
  bool llc_ready = false;
  uint64_t reset_cycles = 0;
  std::vector<uint64_t> snoop_cycles;
  std::vector<uint64_t> response_cycles;

  void install(Env& env) {
    env.pin_hook = [this, &env](const Vbzd_top& top, bool in_reset) {
      if (in_reset) {
        ++reset_cycles;
        note_reset_outputs(top, env.cycle());
        return;
      }
      if (armed && env.cycle() == first) {
        seen = true;
        request_ready = top.req_in_ready;
        response_valid = top.rsp_in_valid;
        response_ready = top.rsp_in_ready;
        llc_ready = top.llc_rsp_ready;
      }
      if (top.snp_out_valid) snoop_cycles.push_back(env.cycle());
      if (top.rsp_out_valid) response_cycles.push_back(env.cycle());
    };
  }

  // Name the outputs that are active while rst_n is low, to report with the failure
  std::string active_in_reset;
  void note_reset_outputs(const Vbzd_top& top, uint64_t cycle) {
    std::string names;
    if (top.req_in_ready) names += " req_in_ready";
    if (top.rsp_in_ready) names += " rsp_in_ready";
    if (top.llc_rsp_ready) names += " llc_rsp_ready";
    if (top.snp_out_valid) names += " snp_out_valid";
    if (top.rsp_out_valid) names += " rsp_out_valid";
    if (top.llc_req_valid) names += " llc_req_valid";
    if (top.irq) names += " irq";
    if (!names.empty()) active_in_reset += " cycle " + std::to_string(cycle) + ":" + names + ";";
  }

  // Check the ports in the first cycle after reset
  void check(Env& env, bool expect_response) const {
    std::printf("  first cycle after reset (%llu): req_in_ready %d, rsp_in_valid %d, rsp_in_ready %d, llc_rsp_ready %d\n",
                static_cast<unsigned long long>(first), request_ready, response_valid, response_ready, llc_ready);
    if (!seen) {
      env.fail("the first cycle after reset was not observed");
      return;
    }
    if (request_ready) env.fail("request in is ready in the first cycle after reset, inside the reset walk");
    if (!llc_ready) env.fail("llc_rsp_ready is low in the first cycle after reset");
    if (expect_response && !response_valid) env.fail("setup: nothing was offered on response in in the first cycle");
    if (expect_response && !response_ready) env.fail("response in did not accept in the first cycle after reset");
  }
};

// Reset with every input offered during reset, and the rest of any started message offered after it
void reset_now(Env& env, Watch& watch, int cycles) {
  uint64_t before = watch.reset_cycles;
  env.drive_in_reset = true;
  env.reset_system(cycles, true);
  env.drive_in_reset = false;
  watch.first = env.cycle();
  watch.armed = true;
  watch.seen = false;
  if (watch.reset_cycles - before != static_cast<uint64_t>(cycles)) env.fail("reset cycles were not observed");
  if (!watch.active_in_reset.empty()) std::printf("  outputs active with rst_n low:%s\n", watch.active_in_reset.c_str());
  watch.active_in_reset.clear();
}

// An acknowledgement that no tracker awaits, which must be rejected
Message stray_ack(Env& env, Addr addr) {
  Message ack;
  ack.opcode = OP_INVACK;
  ack.src = env.random(0, kCores - 1);
  ack.dst = env.knobs.home_id;
  ack.tracker = env.random(0, kTrackers - 1);
  ack.gen = env.random(0, 255);
  ack.addr = addr;
  return ack;
}

// A MODE write in the first cycle after reset, refused because the reset walk runs, then an ID read
struct FirstAccess {
  bool mode_done = false;
  bool mode_error = false;
  bool id_done = false;
  bool id_error = false;
  uint32_t id = 0;

  void push(Env& env) {
    Mode next;
    next.rlog = 0;
    uint32_t value = (static_cast<uint32_t>(next.rlog) << BZD_MODE_RLOG_SHIFT) | BZD_MODE_LAZY_MASK;
    env.apb.push({true, BZD_MODE_OFFSET, value, [this, &env, next](uint32_t, bool error) {
                    mode_done = true;
                    mode_error = error;
                    env.model.mode_write(env.cycle(), next, true);
                  }});
    env.apb.push({false, BZD_ID_OFFSET, 0, [this](uint32_t data, bool error) {
                    id_done = true;
                    id_error = error;
                    id = data;
                  }});
  }

  void check(Env& env) const {
    std::printf("  APB from the first cycle: MODE write %s, ID reads %s%s\n",
                !mode_done ? "not done" : mode_error ? "refused with PSLVERR" : "accepted", hex(id).c_str(),
                id_error ? " with PSLVERR" : "");
    if (!mode_done || !mode_error) env.fail("a MODE write in the first cycle after reset was not refused");
    if (!id_done || id_error || id != BZD_ID_VALUE) env.fail("the ID read after reset returned " + hex(id));
  }
};

// Reset at random cycles of random traffic, three times per seed

bool reset_traffic(uint64_t seed) {
  Env env(traffic_knobs(), seed, "reset_traffic");
  Watch watch;
  watch.install(env);
  std::printf("reset_traffic: seed %llu, three resets in random traffic\n", static_cast<unsigned long long>(seed));
  if (!start_race(env)) return false;
  Traffic traffic(env);
  const double rate = 0.008;

  for (int round = 0; round < 3; ++round) {
    uint64_t until = env.cycle() + static_cast<uint64_t>(env.random(800, 3000));
    while (env.cycle() < until) {
      traffic.tick(rate);
      env.step();
    }

    // Reset only while transactions are in flight
    for (int wait = 0; wait < 4000 && env.model.active_transactions() < 4; ++wait) {
      traffic.tick(rate);
      env.step();
    }
    int request_op = 0;
    int response_op = 0;
    int request_flits = env.inbound_progress(Channel::Request, &request_op);
    int response_flits = env.inbound_progress(Channel::ResponseIn, &response_op);
    int cycles = env.random(1, 8);
    std::printf("  reset %d in cycle %llu for %d cycles: %d transactions, %d requests undecided, request in at flit %d"
                " of %s, response in at flit %d of %s, %llu operations issued\n",
                round + 1, static_cast<unsigned long long>(env.cycle()), cycles, env.model.active_transactions(),
                env.model.pending_requests(), request_flits, request_op ? opcode_name(request_op) : "none",
                response_flits, response_op ? opcode_name(response_op) : "none",
                static_cast<unsigned long long>(traffic.issued));
    if (env.model.active_transactions() == 0) env.fail("setup: no transaction was in flight at the reset");
    reset_now(env, watch, cycles);

    // Every port in the first cycle, and traffic from then on
    FirstAccess access;
    access.push(env);
    env.mesh.send(Channel::ResponseIn, stray_ack(env, env.address(5, 0x77, 0)), 0);
    size_t raw_request = env.raw_request.size();
    size_t raw_response = env.raw_response.size();
    std::printf("  after reset: %zu request-in and %zu response-in flits of unfinished messages offered first\n",
                raw_request, raw_response);
    for (uint64_t cycle = 0; cycle < kResetWalkCycles + 40; ++cycle) {
      traffic.tick(rate);
      env.step();
    }
    watch.check(env, true);
    access.check(env);
    if (!env.raw_request.empty() || !env.raw_response.empty()) env.fail("flits of an unfinished message were not taken");
  }

  uint64_t until = env.cycle() + 3000;
  while (env.cycle() < until) {
    traffic.tick(rate);
    env.step();
  }
  std::printf("  draining after %llu operations\n", static_cast<unsigned long long>(traffic.issued));
  return finish(env, "random traffic with three resets");
}

// Reset inside a PutM on request in, or inside a WbData or FwdData on response in

bool reset_mid_message(uint64_t seed, int opcode) {
  std::string name = std::string("reset inside ") + opcode_name(opcode);
  Env env(race_knobs(), seed, "reset_message");
  Watch watch;
  watch.install(env);
  if (!start_race(env)) return false;
  Channel channel = opcode == OP_PUTM ? Channel::Request : Channel::ResponseIn;
  int set = 300 + env.random(0, 400);
  Addr block = env.address(set, 0x120, 3);
  int owner = 5;

  // Bring the message onto its port
  if (opcode == OP_WBDATA) {
    for (int way = 0; way < kWays; ++way) {
      env.caches[static_cast<size_t>(10 + way)]->store(env.address(set, 0x200 + static_cast<uint32_t>(way), 1));
    }
    env.drain();
    env.caches[40]->store(env.address(set, 0x300, 2));
  } else {
    env.caches[static_cast<size_t>(owner)]->store(block);
    env.drain();
    if (opcode == OP_PUTM) {
      env.caches[static_cast<size_t>(owner)]->evict(block);
    } else {
      env.caches[6]->load(block);
    }
  }
  int taken = env.random(1, 4);
  int seen_op = 0;
  bool reached = env.run_until(
      [&] { return env.inbound_progress(channel, &seen_op) >= taken && seen_op == opcode; }, 3000,
      "the message to reach its port");
  if (!reached) {
    std::printf("FAIL %s: scenario not reached\n", name.c_str());
    return false;
  }
  int cycles = env.random(1, 6);
  std::printf("  reset for %d cycles after %d of 5 flits of %s\n", cycles, taken, opcode_name(opcode));
  reset_now(env, watch, cycles);

  // The rest of the message comes first and must be dropped, then headers follow on both ports
  size_t expected = static_cast<size_t>(5 - taken);
  std::deque<Env::RawFlit>& raw = channel == Channel::Request ? env.raw_request : env.raw_response;
  if (raw.size() != expected) env.fail("setup: " + std::to_string(raw.size()) + " flits left to offer");
  uint64_t accepted_before = env.raw_accepted[channel == Channel::Request ? 0 : 1];
  Addr other = env.address(set, 0x121, 0);
  env.caches[7]->load(other, 0);
  env.mesh.send(Channel::ResponseIn, stray_ack(env, block), 0);
  env.wait_ready();
  env.run(40);
  watch.check(env, true);
  uint64_t accepted = env.raw_accepted[channel == Channel::Request ? 0 : 1] - accepted_before;
  std::printf("  %llu of %zu leftover flits taken and dropped\n", static_cast<unsigned long long>(accepted), expected);
  if (accepted != expected || !raw.empty()) env.fail("the leftover flits were not all taken");
  env.drain();
  if (env.model.counter(CNT_REJECT) != 1) env.fail("setup: the model did not reject the stray acknowledgement");

  // The block starts again from I
  env.caches[static_cast<size_t>(owner)]->store(block);
  env.drain();
  env.caches[6]->load(block);
  env.drain();
  env.caches[8]->store(block);
  return finish(env, name);
}

// Register reset values, read from the first cycle after reset, and a MODE write in the first cycle

struct RegisterValue {
  uint32_t offset;
  const char* name;
  uint32_t value;
};

bool reset_registers(uint64_t seed) {
  Env env(traffic_knobs(), seed, "reset_registers");
  Watch watch;
  watch.install(env);
  if (!start_race(env)) return false;
  Traffic traffic(env);

  // Move every writable register away from its reset value and let traffic count and log
  const uint32_t pace = 0x15;
  env.write_reg(BZD_PACE_OFFSET, pace);
  env.model.set_pace(pace);
  env.write_reg(BZD_IRQ_EN_OFFSET, BZD_IRQ_ALL_MASK);
  for (int cycle = 0; cycle < 2500; ++cycle) {
    traffic.tick(0.008);
    env.step();
  }
  std::printf("  before reset: CNT_LOOKUP %u, ERR_COUNT %u, IRQ_STATUS 0x%x, PACE %u, irq %d\n",
              env.model.counter(CNT_LOOKUP), env.model.error_log().logged, env.model.irq_status(), pace,
              env.dut().irq);
  if (env.model.counter(CNT_LOOKUP) == 0 || env.model.error_log().logged == 0) {
    env.fail("setup: no lookups or no logged errors before the reset");
  }
  reset_now(env, watch, env.random(1, 8));

  // Read every register back to back from the first cycle
  static const RegisterValue values[] = {
      {BZD_ID_OFFSET, "ID", BZD_ID_RESET},
      {BZD_PARAMS_OFFSET, "PARAMS", BZD_PARAMS_RESET},
      {BZD_STATUS_OFFSET, "STATUS", BZD_STATUS_INIT_MASK | BZD_STATUS_IDLE_MASK},
      {BZD_MODE_OFFSET, "MODE", BZD_MODE_RESET},
      {BZD_PACE_OFFSET, "PACE", BZD_PACE_RESET},
      {BZD_IRQ_EN_OFFSET, "IRQ_EN", BZD_IRQ_EN_RESET},
      {BZD_IRQ_STATUS_OFFSET, "IRQ_STATUS", BZD_IRQ_STATUS_RESET},
      {BZD_ERR_INFO_OFFSET, "ERR_INFO", BZD_ERR_INFO_RESET},
      {BZD_ERR_ADDR_LO_OFFSET, "ERR_ADDR_LO", BZD_ERR_ADDR_LO_RESET},
      {BZD_ERR_ADDR_HI_OFFSET, "ERR_ADDR_HI", BZD_ERR_ADDR_HI_RESET},
      {BZD_ERR_COUNT_OFFSET, "ERR_COUNT", BZD_ERR_COUNT_RESET},
      {BZD_CNT_LOOKUP_OFFSET, "CNT_LOOKUP", BZD_CNT_RESET},
      {BZD_CNT_REGION_OFFSET, "CNT_REGION", BZD_CNT_RESET},
      {BZD_CNT_DEMOTE_OFFSET, "CNT_DEMOTE", BZD_CNT_RESET},
      {BZD_CNT_MERGE_OFFSET, "CNT_MERGE", BZD_CNT_RESET},
      {BZD_CNT_DIRINV_OFFSET, "CNT_DIRINV", BZD_CNT_RESET},
      {BZD_CNT_REJECT_OFFSET, "CNT_REJECT", BZD_CNT_RESET},
      {BZD_CNT_STALE_OFFSET, "CNT_STALE", BZD_CNT_RESET},
      {BZD_CNT_CORR_OFFSET, "CNT_CORR", BZD_CNT_RESET},
      {BZD_CNT_UNCORR_OFFSET, "CNT_UNCORR", BZD_CNT_RESET},
      {BZD_CNT_REFUSED_OFFSET, "CNT_REFUSED", BZD_CNT_RESET},
  };
  constexpr size_t kCount = sizeof values / sizeof values[0];
  std::array<uint32_t, kCount> seen{};
  std::array<bool, kCount> error{};
  std::array<uint64_t, kCount> when{};
  size_t done = 0;
  for (size_t index = 0; index < kCount; ++index) {
    env.apb.push({false, values[index].offset, 0, [&, index](uint32_t data, bool err) {
                    seen[index] = data;
                    error[index] = err;
                    when[index] = env.cycle();
                    ++done;
                  }});
  }
  bool unmapped_error = false;
  uint32_t unmapped = 0xffffffff;
  env.apb.push({false, 0x030, 0, [&](uint32_t data, bool err) {
                  unmapped = data;
                  unmapped_error = err;
                }});
  env.wait_ready();
  env.run(20);
  watch.check(env, false);
  if (done != kCount) env.fail("setup: not every register read completed");
  std::printf("  register reset values, read in cycles %llu to %llu after reset:\n",
              static_cast<unsigned long long>(when[0] - watch.first),
              static_cast<unsigned long long>(when[kCount - 1] - watch.first));
  for (size_t index = 0; index < kCount; ++index) {
    const RegisterValue& reg = values[index];
    uint32_t got = seen[index];
    bool ok = !error[index];
    if (reg.offset == BZD_STATUS_OFFSET) {
      // Idle is not fixed while the walk runs, so only the other bits are compared
      ok &= (got & ~BZD_STATUS_IDLE_MASK) == (reg.value & ~BZD_STATUS_IDLE_MASK);
    } else {
      ok &= got == reg.value;
    }
    std::printf("    %-12s %s  expected %s%s\n", reg.name, hex(got).c_str(), hex(reg.value).c_str(),
                error[index] ? ", PSLVERR" : "");
    if (!ok) env.fail(std::string(reg.name) + " reads " + hex(got) + " after reset, expected " + hex(reg.value));
  }
  std::printf("    unmapped 0x030 reads %s%s\n", hex(unmapped).c_str(), unmapped_error ? " with PSLVERR" : "");
  if (unmapped != 0 || !unmapped_error) env.fail("an unmapped read after reset did not return 0 with PSLVERR");

  // After the walk the slice is idle and the interrupt is low
  uint32_t status = env.read_reg(BZD_STATUS_OFFSET);
  std::printf("  STATUS after the walk %s, irq %d\n", hex(status).c_str(), env.dut().irq);
  if (status != BZD_STATUS_IDLE_MASK) env.fail("STATUS reads " + hex(status) + " after the reset walk");
  if (env.dut().irq) env.fail("irq is high after reset");

  // A second reset in traffic, with a MODE write, a stray acknowledgement and headers without head
  for (int cycle = 0; cycle < 1500; ++cycle) {
    traffic.tick(0.008);
    env.step();
  }
  reset_now(env, watch, env.random(1, 8));
  FirstAccess access;
  access.push(env);
  Addr block = env.address(77, 0x66, 2);
  Message gets;
  gets.opcode = OP_GETS;
  gets.src = 3;
  gets.dst = env.knobs.home_id;
  gets.txn = 9;
  gets.addr = block;
  env.raw_request.push_back({false, true, encode_header(gets)});
  env.raw_response.push_back({false, true, encode_header(stray_ack(env, block))});
  env.mesh.send(Channel::ResponseIn, stray_ack(env, block), 0);
  env.caches[3]->load(block, 0);
  env.wait_ready();
  env.run(40);
  watch.check(env, true);
  access.check(env);
  if (!env.raw_request.empty() || !env.raw_response.empty()) env.fail("a flit without head was not taken");
  env.drain();
  std::printf("  after the second reset: CNT_REFUSED %u, CNT_REJECT %u, IRQ_STATUS 0x%x, irq %d\n",
              env.model.counter(CNT_REFUSED), env.model.counter(CNT_REJECT), env.model.irq_status(), env.dut().irq);
  for (int cycle = 0; cycle < 1500; ++cycle) {
    traffic.tick(0.008);
    env.step();
  }
  return finish(env, "register reset values and a MODE write in the first cycle after reset");
}

// Credit counters restart at their reset values

// Start a burst of twelve region evictions, one BackInv each, and twelve PutE, one PutAck each
void credit_burst(Env& env, int first_set, int first_core) {
  int set = first_set;
  for (int way = 0; way < kWays; ++way) {
    env.caches[static_cast<size_t>(first_core + way)]->store(env.address(set, 0x500 + static_cast<uint32_t>(way), 0));
  }
  for (int index = 0; index < 12; ++index) {
    env.caches[static_cast<size_t>(first_core + 20 + index)]->load(env.address(set + 1, 0x600 + static_cast<uint32_t>(index), 0));
  }
  env.drain();
  for (int index = 0; index < 12; ++index) {
    env.caches[static_cast<size_t>(first_core + 40 + index)]->store(env.address(set, 0x700 + static_cast<uint32_t>(index), 1));
    env.caches[static_cast<size_t>(first_core + 20 + index)]->evict(env.address(set + 1, 0x600 + static_cast<uint32_t>(index), 0));
  }
}

size_t flits_within(const std::vector<uint64_t>& cycles, uint64_t from, uint64_t length) {
  auto first = std::lower_bound(cycles.begin(), cycles.end(), from);
  if (first == cycles.end()) return 0;
  uint64_t begin = *first;
  return static_cast<size_t>(std::count_if(first, cycles.end(), [&](uint64_t cycle) { return cycle < begin + length; }));
}

bool reset_credits(uint64_t seed) {
  Knobs knobs = race_knobs();
  knobs.credit_late_rate = 1.0;
  knobs.credit_late_delay = 600;
  Env env(knobs, seed, "reset_credits");
  Watch watch;
  watch.install(env);
  if (!start_race(env)) return false;
  const uint64_t window = 550;

  // Use up both credit counters, then reset while the slice waits for credits
  credit_burst(env, 100, 0);
  uint64_t burst = env.cycle();
  env.run(300);
  size_t snoops = flits_within(watch.snoop_cycles, burst, window);
  size_t responses = flits_within(watch.response_cycles, burst, window);
  std::printf("  before reset: %zu snoop and %zu response flits without a credit returned\n", snoops, responses);
  if (snoops != kSnoopCredits || responses != kResponseCredits) env.fail("setup: the credits were not used up");
  reset_now(env, watch, env.random(1, 8));
  env.wait_ready();
  watch.check(env, false);

  // The same burst again: exactly the reset credit count goes out before the first credit returns
  credit_burst(env, 200, 0);
  burst = env.cycle();
  env.drain(20000);
  snoops = flits_within(watch.snoop_cycles, burst, window);
  responses = flits_within(watch.response_cycles, burst, window);
  size_t snoop_total = flits_within(watch.snoop_cycles, burst, 100000);
  size_t response_total = flits_within(watch.response_cycles, burst, 100000);
  std::printf("  after reset: %zu snoop and %zu response flits before credits return (%d and %d allowed),"
              " %zu and %zu in all\n",
              snoops, responses, kSnoopCredits, kResponseCredits, snoop_total, response_total);
  if (snoops != kSnoopCredits) env.fail("snoop out sent " + std::to_string(snoops) + " flits on the reset credits");
  if (responses != kResponseCredits) {
    env.fail("response out sent " + std::to_string(responses) + " flits on the reset credits");
  }
  if (snoop_total != 12 || response_total != 12) env.fail("the bursts did not complete");
  return finish(env, "credit counters restart at reset");
}

bool run_case(const char* name, const std::function<bool()>& body) {
  const char* chosen = Verilated::defaultContextp()->commandArgsPlusMatch("reset_case=");
  if (chosen && *chosen && std::strcmp(chosen + std::strlen("+reset_case="), name) != 0) return true;
  std::printf("-- %s\n", name);
  return body();
}

bool reset_all(uint64_t seed) {
  bool ok = true;
  ok &= run_case("traffic", [&] { return reset_traffic(seed); });
  ok &= run_case("putm", [&] { return reset_mid_message(seed, OP_PUTM); });
  ok &= run_case("wbdata", [&] { return reset_mid_message(seed, OP_WBDATA); });
  ok &= run_case("fwddata", [&] { return reset_mid_message(seed, OP_FWDDATA); });
  ok &= run_case("registers", [&] { return reset_registers(seed); });
  ok &= run_case("credits", [&] { return reset_credits(seed); });
  return ok;
}

}  // namespace

std::vector<RaceTest> reset_tests() { return {{"reset", reset_all}}; }

}  // namespace bzd
