// Write-buffer hold streams

#include "bzd_bank_hold.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vbzd_top.h"
#include "bzd_cover.h"
#include "bzd_env.h"
#include "verilated.h"

namespace bzd {

namespace {

constexpr int kStreamLength = 4000;

// Backlog sum that holds S1, and the lead of one bank that never holds it or always does
constexpr int kHoldBacklog = 16;
constexpr int kFreeLead = 11;
constexpr int kHeldLead = 16;

// A record reaches the write buffer at the end of S5, so a stretch drains from its sixth cycle, five after its first
constexpr size_t kDrainDelay = 5;

// Trackers, which bound the rate at high occupancy
constexpr double kTrackers = 64.0;

// Backlog of one bank, the largest excess over every stretch that ends in the previous cycle of the bank's lookups
// in the stretch over the cycles of the stretch, from its sixth on, in which S1 does not read the bank. The bank
// read in each earlier cycle is given, or -1 for a held cycle.
int backlog_of(const std::vector<int>& reads, int bank) {
  int lookups = 0;
  int drains = 0;
  int best = 0;
  for (size_t start = reads.size(); start-- > 0;) {
    if (reads[start] == bank) ++lookups;

    // Lengthening the stretch by one cycle at its start brings one more cycle into its drained part
    if (start + kDrainDelay < reads.size() && reads[start + kDrainDelay] != bank) ++drains;
    best = std::max(best, lookups - drains);
  }
  return best;
}

// Issue cycles of a stream offered a lookup in every cycle from cycle 0, with every bank empty before it
std::vector<uint64_t> predict_issues(const std::vector<int>& banks) {
  std::vector<int> reads;
  std::vector<uint64_t> issues;
  issues.reserve(banks.size());
  for (uint64_t cycle = 0; issues.size() < banks.size(); ++cycle) {
    int total = 0;
    for (int bank = 0; bank < kArrayBanks; ++bank) total += backlog_of(reads, bank);
    if (total < kHoldBacklog) {
      reads.push_back(banks[issues.size()]);
      issues.push_back(cycle);
    } else {
      reads.push_back(-1);
    }
  }
  return issues;
}

// Held cycles ahead of each lookup, from its issue cycle and the one before it
std::vector<uint64_t> held_before(const std::vector<uint64_t>& issues) {
  std::vector<uint64_t> held(issues.size(), 0);
  for (size_t index = 1; index < issues.size(); ++index) held[index] = issues[index] - issues[index - 1] - 1;
  return held;
}

uint64_t total_of(const std::vector<uint64_t>& held) {
  uint64_t total = 0;
  for (uint64_t cycles : held) total += cycles;
  return total;
}

struct Shape {
  std::string name;
  std::vector<int> banks;

  // Share of bank 0 in a stream that repeats one pattern, or 0 for any other stream
  double share = 0.0;

  // Bank 0 drains empty and then idles between long runs, so the rate that the share gives is only a ceiling
  bool share_rate_is_ceiling = false;
};

// Banks other than the hot ones, in turn
struct Others {
  std::vector<int> banks;
  size_t next = 0;
  int take() { return banks[next++ % banks.size()]; }
};

Others others_of(const std::vector<int>& hot) {
  Others others;
  for (int bank = 0; bank < kArrayBanks; ++bank) {
    if (std::find(hot.begin(), hot.end(), bank) == hot.end()) others.banks.push_back(bank);
  }
  return others;
}

// Runs of R in bank 0, each followed by O lookups in the other banks in turn
Shape alternating(int run, int other_lookups) {
  std::string name = "alt_R" + std::to_string(run);
  if (other_lookups != run) name += "_" + std::to_string(other_lookups);
  Shape shape{name, {}};
  Others others = others_of({0});
  for (int index = 0; index < kStreamLength; ++index) {
    shape.banks.push_back(index % (run + other_lookups) < run ? 0 : others.take());
  }
  shape.share = static_cast<double>(run) / static_cast<double>(run + other_lookups);
  return shape;
}

// Runs of R in banks 0, 1, 2 and 3 in turn
Shape bank_turns(int run) {
  Shape shape{"bank_turn_R" + std::to_string(run), {}};
  for (int index = 0; index < kStreamLength; ++index) shape.banks.push_back((index / run) % kArrayBanks);
  return shape;
}

// Runs of R in bank 0 and R in bank 1
Shape two_bank(int run) {
  Shape shape{"two_bank_R" + std::to_string(run), {}};
  for (int index = 0; index < kStreamLength; ++index) shape.banks.push_back((index / run) % 2);
  return shape;
}

// Bank 0 at the even positions of an odd period, the other banks in turn at the odd ones
Shape share(int hot, int period) {
  Shape shape{"share_" + std::to_string(hot) + "_" + std::to_string(period), {}};
  Others others = others_of({0});
  for (int index = 0; index < kStreamLength; ++index) {
    shape.banks.push_back(index % period % 2 == 0 ? 0 : others.take());
  }
  shape.share = static_cast<double>(hot) / static_cast<double>(period);
  return shape;
}

// Banks 0 and 1 hot in turn for a segment each, two of every three lookups in the hot bank
Shape hot_in_turn(int segment) {
  Shape shape{"hot_turn_S" + std::to_string(segment), {}};
  Others others0 = others_of({0});
  Others others1 = others_of({1});
  for (int index = 0; index < kStreamLength; ++index) {
    int hot = (index / segment) % 2;
    bool in_hot = index % 3 != 2;
    shape.banks.push_back(in_hot ? hot : (hot ? others1.take() : others0.take()));
  }
  return shape;
}

// Uniform random banks with bursts of two-thirds share in bank 0 at 800, 1800, 2800 and 3800
Shape bursts(int length, uint64_t seed) {
  Shape shape{"burst_L" + std::to_string(length), {}};
  std::mt19937_64 draws(seed);
  for (int index = 0; index < kStreamLength; ++index) {
    uint64_t value = draws();
    int offset = index % 1000;
    if (offset >= 800 && offset < 800 + length) {
      shape.banks.push_back((offset - 800) % 3 != 2 ? 0 : 1 + static_cast<int>(value % 3));
    } else {
      shape.banks.push_back(static_cast<int>(value % kArrayBanks));
    }
  }
  return shape;
}

// Round-robin banks with one pattern inserted at 1000, after bank 3, resuming at bank 1
Shape round_robin_with(const std::string& name, const std::vector<int>& inserted) {
  Shape shape{name, {}};
  int next = 0;
  for (int index = 0; index < kStreamLength; ++index) {
    if (index >= 1000 && index < 1000 + static_cast<int>(inserted.size())) {
      shape.banks.push_back(inserted[static_cast<size_t>(index - 1000)]);
      next = 1;
    } else {
      shape.banks.push_back(next);
      next = (next + 1) % kArrayBanks;
    }
  }
  return shape;
}

// Random banks in segments of 200 lookups, each segment with its own share of bank 0
Shape biased(int variant, uint64_t seed) {
  Shape shape{"biased_" + std::to_string(variant), {}};
  static const int shares[] = {250, 400, 500, 550, 600, 700};
  std::mt19937_64 draws(seed * 1000 + static_cast<uint64_t>(variant));
  int share_per_mille = 250;
  for (int index = 0; index < kStreamLength; ++index) {
    if (index % 200 == 0) share_per_mille = shares[draws() % 6];
    uint64_t value = draws();
    bool hot = static_cast<int>(value % 1000) < share_per_mille;
    shape.banks.push_back(hot ? 0 : 1 + static_cast<int>((value / 1000) % 3));
  }
  return shape;
}

// Banks 0 and 1 at 40% each, banks 2 and 3 at 10% each
Shape pair_hot(uint64_t seed) {
  Shape shape{"pair_hot", {}};
  std::mt19937_64 draws(seed + 99);
  for (int index = 0; index < kStreamLength; ++index) {
    int value = static_cast<int>(draws() % 10);
    shape.banks.push_back(value < 4 ? 0 : value < 8 ? 1 : value < 9 ? 2 : 3);
  }
  return shape;
}

std::vector<int> run_of(int length, int bank = 0) { return std::vector<int>(static_cast<size_t>(length), bank); }

std::vector<int> join(const std::vector<std::vector<int>>& parts) {
  std::vector<int> all;
  for (const auto& part : parts) all.insert(all.end(), part.begin(), part.end());
  return all;
}

std::vector<Shape> all_shapes(uint64_t seed) {
  std::vector<Shape> shapes;
  for (int run : {15, 16, 20}) shapes.push_back(alternating(run, run));
  shapes.push_back(alternating(40, 30));
  shapes.back().share_rate_is_ceiling = true;
  shapes.push_back(bank_turns(15));
  shapes.push_back(two_bank(16));
  shapes.push_back(share(5, 9));
  shapes.push_back(share(2, 3));
  for (int segment : {48, 300}) shapes.push_back(hot_in_turn(segment));
  for (int length : {45, 90}) shapes.push_back(bursts(length, seed));
  shapes.push_back(round_robin_with("run15_rr", run_of(15)));
  shapes.push_back(round_robin_with("run16_rr", run_of(16)));
  shapes.push_back(round_robin_with("run14_xx00_rr", join({run_of(14), {1, 2}, run_of(2)})));
  shapes.push_back(round_robin_with("near12_rr", join({{0, 0, 2, 0, 2}, run_of(11), {3, 2}, run_of(3)})));
  shapes.push_back(round_robin_with("near12b_rr", {3, 0, 0, 2, 1, 1, 0, 0, 1, 1, 3, 0, 0, 0, 0, 1, 2, 1, 0, 0, 0, 0,
                                                   2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 2, 0, 0}));
  for (int variant = 0; variant < 2; ++variant) shapes.push_back(biased(variant, seed));
  shapes.push_back(pair_hot(seed));
  return shapes;
}

// Running sum of +1 for each lookup in the bank and -1 for each elsewhere, over the first N lookups
std::vector<int> lead_sums(const std::vector<int>& banks, int bank) {
  std::vector<int> sums(banks.size() + 1, 0);
  for (size_t index = 0; index < banks.size(); ++index) sums[index + 1] = sums[index] + (banks[index] == bank ? 1 : -1);
  return sums;
}

// Largest lead of one bank over the other three together, over every stretch of the first N lookups
int lead_of(const std::vector<int>& banks, size_t end) {
  int best = 0;
  for (int bank = 0; bank < kArrayBanks; ++bank) {
    std::vector<int> sums = lead_sums(banks, bank);
    int lowest = 0;
    for (size_t index = 1; index <= end && index <= banks.size(); ++index) {
      best = std::max(best, sums[index] - lowest);
      lowest = std::min(lowest, sums[index]);
    }
  }
  return best;
}

// First stretch that leads by kHeldLead or more and is never held, from its first lookup to the cycle after its
// last. A stretch that ends with the stream is left out, since nothing follows to show its hold.
bool find_unheld_lead(const std::vector<int>& banks, const std::vector<uint64_t>& held, size_t& first, size_t& last,
                      int& bank_out) {
  std::vector<uint64_t> held_sums(held.size() + 1, 0);
  for (size_t index = 0; index < held.size(); ++index) held_sums[index + 1] = held_sums[index] + held[index];
  for (int bank = 0; bank < kArrayBanks; ++bank) {
    std::vector<int> sums = lead_sums(banks, bank);

    // Latest point at which each running sum was seen, offset so that every sum indexes from 0
    int offset = static_cast<int>(banks.size());
    std::vector<long> latest(2 * banks.size() + 1, -1);
    latest[static_cast<size_t>(offset)] = 0;
    for (size_t end = 0; end + 1 < banks.size(); ++end) {
      int target = sums[end + 1] - kHeldLead + offset;
      if (target >= 0 && latest[static_cast<size_t>(target)] >= 0) {
        size_t start = static_cast<size_t>(latest[static_cast<size_t>(target)]);

        // Held cycles ahead of lookups start+1 to end+1
        if (held_sums[end + 2] == held_sums[start + 1]) {
          first = start;
          last = end;
          bank_out = bank;
          return true;
        }
      }
      latest[static_cast<size_t>(sums[end + 1] + offset)] = static_cast<long>(end + 1);
    }
  }
  return false;
}

// Check the predictor against the worked examples of the hold rule
bool check_examples() {
  struct Example {
    const char* what;
    std::vector<int> banks;
    uint64_t held;
    size_t first_held;
  };
  const std::vector<Example> examples = {
      {"15 lookups in one bank are absorbed", join({run_of(15), {1, 2, 3, 1}}), 0, 0},
      {"16 lookups in one bank hold S1 in the cycle after the 16th", join({run_of(16), {1, 2, 3, 1}}), 1, 16},
      {"runs of 15 in banks 0, 1 and 2 are absorbed", join({run_of(15, 0), run_of(15, 1), run_of(15, 2), {3}}), 0, 0},
  };
  bool ok = true;
  for (const Example& example : examples) {
    std::vector<uint64_t> held = held_before(predict_issues(example.banks));
    uint64_t total = total_of(held);
    size_t first_held = 0;
    for (size_t index = 0; index < held.size() && !first_held; ++index) {
      if (held[index]) first_held = index;
    }
    bool match = total == example.held && first_held == example.first_held;
    std::printf("  predictor: %s: %s (held %llu)\n", example.what, match ? "agrees" : "DISAGREES",
                static_cast<unsigned long long>(total));
    ok &= match;
  }
  return ok;
}

Knobs hold_knobs() {
  Knobs knobs;
  knobs.mesh_jitter = 0;
  knobs.mesh_hop = 0;
  knobs.mesh_base = 4;
  knobs.llc_latency_min = knobs.llc_latency_max = 8;
  knobs.cache_lines = 1000;
  knobs.cache_outstanding = 1000;
  knobs.watchdog = 50000;

  // Delay every message to the home by 7 cycles, which puts the occupancy near 30
  for (int core = 0; core < kCores; ++core) knobs.extra_to_home[core] = 7;
  return knobs;
}

bool run_shape(uint64_t seed, const Shape& shape) {
  Env env(hold_knobs(), seed, "throughput_hold");
  env.reset();
  if (!env.wait_ready() || !env.apply_start_mode()) return false;

  // Sets of each bank in a fixed order
  std::vector<std::vector<int>> bank_sets = sets_by_bank();
  std::vector<size_t> bank_next(kArrayBanks, 0);
  std::vector<int> regions(kSets, 0);

  // Issue cycle of every lookup, by stream index, from its decision
  std::map<Addr, size_t> index_of;
  std::vector<Addr> addresses;
  std::vector<uint64_t> issued_at(shape.banks.size(), 0);
  size_t lookups = 0;
  std::map<Addr, uint64_t> retired;
  env.model.on_retire([&](const RetireInfo& info) { retired[info.addr] = info.retired; });
  env.decision_hook = [&](const Decision& d) {
    auto it = index_of.find(d.addr);
    if (d.parked || d.retried || !is_request(d.opcode) || it == index_of.end() || it->second != lookups) {
      env.fail(shape.name + ": lookup " + d.str() + " at cycle " + std::to_string(env.cycle()) +
               " is not lookup " + std::to_string(lookups) + " of the stream");
      return;
    }
    issued_at[lookups++] = env.cycle() - kIssueToDecision;
  };

  // Cycles after the first header accepted in which request in had no header to offer
  bool started = false;
  uint64_t last_accept = 0;
  std::vector<uint64_t> idle;
  env.pin_hook = [&](const Vbzd_top& top, bool in_reset) {
    if (in_reset) return;
    if (top.req_in_valid && top.req_in_ready) {
      started = true;
      last_accept = env.cycle();
    } else if (started && !top.req_in_valid) {
      idle.push_back(env.cycle());
    }
  };

  // Offer a GetS header in every cycle, from the cores in turn, each for block 0 of a new region
  size_t offered = 0;
  int core = 0;
  while (offered < shape.banks.size() && !env.failed()) {
    for (int slot = 0; slot < 2 && offered < shape.banks.size(); ++slot) {
      if (env.mesh.request_port.size() >= 8) break;
      size_t bank = static_cast<size_t>(shape.banks[offered]);
      int set = bank_sets[bank][bank_next[bank]++ % bank_sets[bank].size()];
      int& count = regions[static_cast<size_t>(set)];
      if (count >= kStreamRegionsPerSet) {
        env.fail(shape.name + ": set " + std::to_string(set) + " ran out of regions");
        break;
      }
      Addr a = env.address(set, static_cast<uint32_t>(0x1000 + count), 0);
      if (!env.caches[core]->load(a, 1)) {
        env.fail("core " + std::to_string(core) + " refused a load of the new block " + hex(a));
        break;
      }
      index_of[a] = offered;
      addresses.push_back(a);
      ++count;
      core = (core + 1) % kCores;
      ++offered;
    }
    env.step();
  }
  env.drain(200000);
  env.pin_hook = nullptr;

  // Check that every lookup was the stream's own, once and in order, without evictions or forwards
  if (lookups != shape.banks.size()) {
    env.fail(shape.name + ": " + std::to_string(lookups) + " of " + std::to_string(shape.banks.size()) +
             " lookups seen");
  }
  if (env.model.cover(COV_BLOCK_EVICT_S) || env.model.cover(COV_BLOCK_EVICT_EM) ||
      env.model.cover(COV_REGION_EVICT) || env.model.cover(COV_FORWARD)) {
    env.fail(shape.name + ": the stream was not conflict-free");
  }

  // Check that request in offered a header in every cycle up to the last one, so that every gap is a hold
  size_t idle_cycles = static_cast<size_t>(std::count_if(idle.begin(), idle.end(),
                                                         [&](uint64_t cycle) { return cycle < last_accept; }));
  if (idle_cycles) {
    env.fail(shape.name + ": request in had no header in " + std::to_string(idle_cycles) +
             " cycles of the stream, so a gap at S1 need not be a hold");
  }
  if (env.failed()) {
    std::printf("FAIL %s\n", shape.name.c_str());
    return false;
  }

  // Compare held cycles lookup by lookup with the predictor, started at the first issue
  std::vector<uint64_t> seen = held_before(issued_at);
  std::vector<uint64_t> predicted = held_before(predict_issues(shape.banks));
  uint64_t seen_total = total_of(seen);
  uint64_t predicted_total = total_of(predicted);
  size_t first_held = 0;
  for (size_t index = 0; index < seen.size() && !first_held; ++index) {
    if (seen[index]) first_held = index;
  }

  // Measure the rate over the throughput window and the occupancy over the same requests
  ThroughputWindow measured_window = throughput_window(issued_at);
  size_t first = measured_window.first;
  size_t last = measured_window.last;
  uint64_t window = measured_window.cycles;
  double rate = measured_window.rate;
  double occupancy_sum = 0.0;
  for (size_t index = first; index <= last; ++index) {
    auto it = retired.find(addresses[index]);
    if (it == retired.end()) {
      env.fail(shape.name + ": request " + std::to_string(index) + " never retired");
      break;
    }
    occupancy_sum += static_cast<double>(it->second + kAcceptToRetire - issued_at[index]);
  }
  double occupancy = occupancy_sum / static_cast<double>(last - first + 1);

  int lead = lead_of(shape.banks, shape.banks.size());
  std::string first_held_text = first_held ? std::to_string(first_held) : std::string("none");
  std::printf("  %-14s seed %llu: lead %4d, held cycles predicted %4llu seen %4llu, first held before lookup %s,"
              " rate %.4f over %llu cycles, occupancy %.1f\n",
              shape.name.c_str(), static_cast<unsigned long long>(seed), lead,
              static_cast<unsigned long long>(predicted_total), static_cast<unsigned long long>(seen_total),
              first_held_text.c_str(), rate, static_cast<unsigned long long>(window), occupancy);

  for (size_t index = 1; index < seen.size(); ++index) {
    if (seen[index] != predicted[index]) {
      uint64_t previous = issued_at[index - 1];
      env.fail(shape.name + " seed " + std::to_string(seed) + ": lookup " + std::to_string(index) + " (bank " +
               std::to_string(shape.banks[index]) + ") predicted " + std::to_string(predicted[index]) +
               " held cycles before it and issue at cycle " + std::to_string(previous + 1 + predicted[index]) +
               ", seen " + std::to_string(seen[index]) + " and issue at cycle " + std::to_string(issued_at[index]));
      break;
    }
  }

  // Check the lead rules on the issue cycles seen. The lead counts the held lookup itself.
  if (first_held && lead_of(shape.banks, first_held + 1) <= kFreeLead) {
    env.fail(shape.name + ": held before lookup " + std::to_string(first_held) + " with no bank more than " +
             std::to_string(kFreeLead) + " lookups ahead of the other three");
  }
  size_t lead_first = 0;
  size_t lead_last = 0;
  int lead_bank = 0;
  if (find_unheld_lead(shape.banks, seen, lead_first, lead_last, lead_bank)) {
    env.fail(shape.name + ": lookups " + std::to_string(lead_first) + " to " + std::to_string(lead_last) +
             " lead by " + std::to_string(kHeldLead) + " or more in bank " + std::to_string(lead_bank) +
             " and were never held");
  }

  // Check the rate of a repeating pattern against the figure, allowing one request over the window. Short runs must
  // reach it, long runs must not pass it.
  if (shape.share > 0.5) {
    double figure = std::min(1.0 / (2.0 * shape.share), kTrackers / occupancy);
    double resolution = 1.0 / static_cast<double>(window);
    if (shape.share_rate_is_ceiling) {
      double ceiling = figure + resolution;
      std::printf("  %-14s rate %.4f, figure %.4f, ceiling %.4f\n", shape.name.c_str(), rate, figure, ceiling);
      if (rate > ceiling) {
        env.fail(shape.name + ": rate " + std::to_string(rate) + " above the ceiling " + std::to_string(ceiling));
      }
    } else {
      double pass_line = figure - resolution;
      std::printf("  %-14s rate %.4f, figure %.4f, pass line %.4f\n", shape.name.c_str(), rate, figure, pass_line);
      if (rate < pass_line) {
        env.fail(shape.name + ": rate " + std::to_string(rate) + " below the pass line " + std::to_string(pass_line));
      }
    }
  }
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", shape.name.c_str());
  return ok;
}

bool throughput_hold(uint64_t seed) {
  if (!check_examples()) {
    std::printf("FAIL predictor against the examples of the hold rule\n");
    return false;
  }
  const char* only = Verilated::commandArgsPlusMatch("shape=");
  std::string wanted = only && *only ? std::string(only + std::strlen("+shape=")) : std::string();
  bool ok = true;
  int ran = 0;
  for (const Shape& shape : all_shapes(seed)) {
    if (!wanted.empty() && ("," + wanted + ",").find("," + shape.name + ",") == std::string::npos) continue;
    std::printf("shape %s\n", shape.name.c_str());
    ok &= run_shape(seed, shape);
    ++ran;
  }
  if (!ran) {
    std::printf("no shape matches '%s'\n", wanted.c_str());
    return false;
  }
  return ok;
}

}  // namespace

std::vector<RaceTest> bank_hold_tests() { return {{"throughput_hold", throughput_hold}}; }

}  // namespace bzd
