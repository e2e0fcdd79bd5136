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

#include "bzd_env.h"
#include "bzd_races.h"
#include "bzd_reg_cases.h"
#include "bzd_regs.h"
#include "verilated.h"

using namespace bzd;

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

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
  return env.wait_ready();
}

bool finish(Env& env, const char* what) {
  env.drain();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  return ok;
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
  Mode mode;
  bool set_mode = false;
  int sets = 10;
  int regions_per_set = 12;
  int operations = 4000;
  double issue_rate = 0.006;
  double private_share = 0.6;
  bool hostile = true;
  bool backpressure = true;
  bool require_covers = true;
};

bool random_traffic(uint64_t seed, const RandomPlan& plan, const char* name) {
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
  if (plan.set_mode) {
    std::printf("  mode: region of %d blocks, hashed %d, lazy merge %d\n", 1 << plan.mode.rlog, plan.mode.hash,
                plan.mode.lazy);
    if (!env.change_mode(plan.mode)) {
      std::printf("FAIL %s: the mode change did not complete\n", name);
      return false;
    }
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

  int issued = 0;
  uint64_t next_report = 1000;
  while (issued < plan.operations && !env.failed()) {
    for (int core = 0; core < kCores && issued < plan.operations; ++core) {
      if (!env.chance(plan.issue_rate)) continue;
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
        switch (env.random(0, 2)) {
          case 0:
            env.inject_stray_ack();
            done = true;
            break;
          case 1: {
            BlockRecord rec = env.model.record(addr);
            bool owner = (rec.state == DirState::EM || rec.state == DirState::R) && rec.owner == core;
            if (!owner && cache.state(addr) != LineState::E && cache.state(addr) != LineState::M) {
              done = cache.hostile_put(addr, OP_PUTM);
            }
            break;
          }
          default:
            if (!env.model.record(addr).sharers[core]) done = cache.hostile_upgrade(addr);
        }
      } else if (pick < 0.08) {
        done = cache.evict_any();
      } else if (own ? pick < 0.5 : pick < 0.85) {
        done = cache.load(addr);
      } else {
        done = cache.store(addr);
      }
      if (done) ++issued;
    }
    env.step();
    if (static_cast<uint64_t>(issued) >= next_report) {
      std::printf("  %d operations issued by cycle %llu, %llu requests decided\n", issued,
                  (unsigned long long)env.cycle(), (unsigned long long)env.stats.decided);
      next_report += 1000;
    }
  }
  std::printf("  draining\n");
  env.drain();
  print_covers(env);
  std::printf("  %llu requests accepted, %llu decided, %llu parked lookups, longest request %llu cycles\n",
              (unsigned long long)env.stats.accepted, (unsigned long long)env.stats.decided,
              (unsigned long long)env.stats.parked, (unsigned long long)env.stats.max_completion);
  std::printf("  registers against the model\n");
  env.check_registers();

  if (plan.require_covers) {
    for (int cover : {COV_DEMOTION, COV_FOLD, COV_REGION_EVICT, COV_COMPACK_FIRST, COV_STALE_PUT}) {
      if (env.model.cover(cover) == 0) env.fail(std::string("cover point not reached: ") + cover_name(cover));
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
    env.knobs.extra_to_home[core] = 3000;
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

int bank_of(int set) { return (set ^ (set >> 2) ^ (set >> 4) ^ (set >> 6) ^ (set >> 8)) & 3; }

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

struct Stream {
  const char* name;
  int llc_latency;
  int mesh_latency;
  int set_mode;  // 0 spread, 1 one bank, 2 stride of four
};

bool throughput_case(uint64_t seed, const Stream& stream, int requests) {
  Knobs knobs = directed_knobs();
  knobs.llc_latency_min = knobs.llc_latency_max = stream.llc_latency;
  knobs.mesh_base = stream.mesh_latency;
  knobs.watchdog = 50000;
  Env env(knobs, seed, "throughput");
  if (!start(env)) return false;

  std::vector<int> sets;
  for (int set = 0; set < kSets; ++set) {
    int bank = (set ^ (set >> 2) ^ (set >> 4) ^ (set >> 6) ^ (set >> 8)) & 3;
    if (stream.set_mode == 0 || (stream.set_mode == 1 && bank == 0) || (stream.set_mode == 2 && set % 4 == 0)) {
      sets.push_back(set);
    }
  }
  int issued = 0;
  int core = 0;
  uint64_t start_cycle = env.cycle();
  while (issued < requests && !env.failed()) {
    for (int slot = 0; slot < 2 && issued < requests; ++slot) {
      if (env.mesh.request_port.size() >= 8) break;
      Addr a = env.address(sets[static_cast<size_t>(issued) % sets.size()],
                           static_cast<uint32_t>(0x1000 + issued / static_cast<int>(sets.size())), 0);
      bool ok = issued % 2 ? env.caches[core]->store(a, 1) : env.caches[core]->load(a, 1);
      core = (core + 1) % kCores;
      if (ok) ++issued;
    }
    env.step();
  }
  env.drain(200000);
  uint64_t cycles = env.cycle() - start_cycle;

  // Steady state between a quarter and three quarters of the decisions
  const auto& decided = env.stats.decide_cycles;
  double rate = 0.0;
  if (decided.size() > 8) {
    size_t low = decided.size() / 4;
    size_t high = 3 * decided.size() / 4;
    rate = static_cast<double>(high - low) / static_cast<double>(decided[high] - decided[low]);
  }
  double occupancy = env.model.mean_occupancy();
  double ideal = std::min(1.0, 64.0 / std::max(occupancy, 1.0));
  if (stream.set_mode == 1) ideal = std::min(ideal, 0.5);
  double required = 0.95 * ideal;
  std::printf("  %-28s occupancy %6.1f cycles, %.3f requests per cycle, %.3f required, %.1f trackers in use\n",
              stream.name, occupancy, rate, required, rate * occupancy);
  const char* ports[5] = {"request in", "snoop out", "response out", "LLC request", "response in"};
  std::printf("   port use:");
  for (int port = 0; port < 5; ++port) {
    std::printf(" %s %.2f", ports[port], static_cast<double>(env.stats.flits[port]) / static_cast<double>(cycles));
  }
  std::printf(" flits per cycle\n");
  if (rate < required) env.fail(std::string(stream.name) + ": throughput below the requirement");
  return finish(env, stream.name);
}

bool throughput(uint64_t seed) {
  static const Stream streams[] = {
      {"occupancy below 64", 20, 8, 0},
      {"occupancy at 64", 43, 10, 0},
      {"occupancy about 128", 103, 12, 0},
      {"stride of four sets", 20, 8, 2},
      {"one-bank stream", 20, 8, 1},
  };
  bool ok = true;
  for (const auto& stream : streams) ok &= throughput_case(seed, stream, 3000);
  return ok;
}

// Test list

struct TestCase {
  const char* name;
  std::function<bool(uint64_t)> run;
};

std::vector<TestCase> tests() {
  std::vector<TestCase> list = {
      {"random", [](uint64_t seed) { return random_traffic(seed, RandomPlan{}, "random"); }},
      {"random_quiet",
       [](uint64_t seed) {
         RandomPlan plan;
         plan.hostile = false;
         plan.backpressure = false;
         plan.require_covers = false;
         return random_traffic(seed, plan, "random_quiet");
       }},
      {"random_modes",
       [](uint64_t seed) {
         bool ok = true;
         RandomPlan plan;
         plan.set_mode = true;
         plan.operations = 2500;
         plan.require_covers = false;
         plan.mode.lazy = false;
         ok &= random_traffic(seed, plan, "random, lazy merge off");
         plan.mode.rlog = 0;
         ok &= random_traffic(seed, plan, "random, plain sparse");
         plan.mode.rlog = 4;
         plan.mode.hash = true;
         ok &= random_traffic(seed, plan, "random, 16-block regions, hashed");
         return ok;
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
      {"latency", latency},
      {"throughput", throughput},
  };
  for (const auto& race : race_tests()) list.push_back({race.name, race.run});
  for (const auto& test : register_tests()) list.push_back({test.name, test.run});
  return list;
}

// Groups that one make entry runs
const std::map<std::string, std::vector<std::string>>& groups() {
  static const std::map<std::string, std::vector<std::string>> table = {
      {"directed", {"same_set", "same_block", "retry_full", "compack_first", "hostile_puts", "duplicate_acks"}},
      {"perf", {"latency"}},
      {"throughput", {"throughput"}},
      {"modes", {"random_modes"}},
      {"quiet", {"random_quiet"}},
      {"races", {"race_victim_gets", "race_putm_backinv", "race_put_forward", "race_merge_locked",
                 "race_full_region", "race_demotion_put", "race_upgrade_inv", "race_alternating",
                 "race_locked_set"}},
      {"races16", {"race_full_region16"}},
      {"storm", {"storm_set", "storm_bank"}},
      {"registers", {"response_in_rejects", "response_in_framing", "register_map"}},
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
  std::printf("TEST %s %s seed %llu\n", ok ? "PASSED" : "FAILED", name.c_str(), (unsigned long long)seed);
  return ok ? 0 : 1;
}
