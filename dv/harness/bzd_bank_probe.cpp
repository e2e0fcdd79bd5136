// Array bank probe streams

#include "bzd_bank_probe.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bzd_cover.h"
#include "bzd_env.h"
#include "verilated.h"

namespace bzd {

namespace {

constexpr int kBanks = 4;
constexpr int kStreamLength = 4000;

// Excess of one bank over the others that never holds request in, and the excess beyond which every lookup of
// the bank costs a cycle
constexpr int kFreeExcess = 11;
constexpr int kHeldExcess = 15;

// Window and occupancy of the throughput tests
constexpr size_t kWindowMargin = 500;
constexpr size_t kPoolRequests = 64;
constexpr uint64_t kIssueToDecision = 4;
constexpr uint64_t kAcceptToRetire = 2;

// Regions of one set that a stream may use, one way short of the set so that nothing is evicted
constexpr int kRegionsPerSet = kWays - 1;

int bank_of(int set) { return (set ^ (set >> 2) ^ (set >> 4) ^ (set >> 6) ^ (set >> 8)) & 3; }

struct Shape {
  std::string name;
  std::vector<int> banks;

  // Share of bank 0 that the stream sustains, or 0 when it has none
  double share = 0.0;
};

uint64_t digest(const std::vector<int>& banks) {
  uint64_t hash = 1469598103934665603ull;
  for (int bank : banks) {
    hash ^= static_cast<uint64_t>(bank);
    hash *= 1099511628211ull;
  }
  return hash;
}

// Banks other than the hot ones, in turn
struct Others {
  std::vector<int> banks;
  size_t next = 0;
  int take() { return banks[next++ % banks.size()]; }
};

Others others_of(const std::vector<int>& hot) {
  Others others;
  for (int bank = 0; bank < kBanks; ++bank) {
    if (std::find(hot.begin(), hot.end(), bank) == hot.end()) others.banks.push_back(bank);
  }
  return others;
}

// Runs of R in bank 0 and R in the other banks in turn
Shape alternating(int run) {
  Shape shape{"alt_R" + std::to_string(run), {}};
  Others others = others_of({0});
  for (int index = 0; index < kStreamLength; ++index) {
    shape.banks.push_back((index / run) % 2 == 0 ? 0 : others.take());
  }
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
      shape.banks.push_back(static_cast<int>(value % kBanks));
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
      next = (next + 1) % kBanks;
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
  for (int run : {8, 12, 14, 15, 16, 20, 32}) shapes.push_back(alternating(run));
  shapes.push_back(share(5, 9));
  shapes.push_back(share(9, 17));
  shapes.push_back(share(2, 3));
  for (int segment : {48, 300}) shapes.push_back(hot_in_turn(segment));
  for (int run : {12, 16, 20}) shapes.push_back(two_bank(run));
  for (int length : {30, 45, 60, 90}) shapes.push_back(bursts(length, seed));
  shapes.push_back(round_robin_with("run15_rr", run_of(15)));
  shapes.push_back(round_robin_with("run16_rr", run_of(16)));
  shapes.push_back(round_robin_with("run14_xx00_rr", join({run_of(14), {1, 2}, run_of(2)})));
  shapes.push_back(round_robin_with("near12_rr", join({{0, 0, 2, 0, 2}, run_of(11), {3, 2}, run_of(3)})));
  shapes.push_back(round_robin_with("near12b_rr", {3, 0, 0, 2, 1, 1, 0, 0, 1, 1, 3, 0, 0, 0, 0, 1, 2, 1, 0, 0, 0, 0,
                                                   2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 2, 0, 0}));
  for (int variant = 0; variant < 6; ++variant) shapes.push_back(biased(variant, seed));
  shapes.push_back(pair_hot(seed));
  return shapes;
}

// Largest m - (n - m) over every stretch, for one bank
int excess_of(const std::vector<int>& banks, int bank, size_t end) {
  int level = 0;
  int best = 0;
  for (size_t index = 0; index < end && index < banks.size(); ++index) {
    level = std::max(level, 0) + (banks[index] == bank ? 1 : -1);
    best = std::max(best, level);
  }
  return best;
}

int excess_of(const std::vector<int>& banks, size_t end) {
  int best = 0;
  for (int bank = 0; bank < kBanks; ++bank) best = std::max(best, excess_of(banks, bank, end));
  return best;
}

Knobs probe_knobs() {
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
  Env env(probe_knobs(), seed, "bank_probe");
  env.reset();
  if (!env.wait_ready() || !env.apply_start_mode()) return false;

  // Sets of each bank in a fixed order
  std::vector<std::vector<int>> bank_sets(kBanks);
  for (int set = 0; set < kSets; ++set) bank_sets[static_cast<size_t>(bank_of(set))].push_back(set);
  std::vector<size_t> bank_next(kBanks, 0);
  std::vector<int> regions(kSets, 0);

  // Decision cycle of every request, by stream index
  std::map<Addr, size_t> index_of;
  std::vector<Addr> addresses;
  std::vector<uint64_t> decided(shape.banks.size(), 0);
  size_t decisions = 0;
  bool in_order = true;
  std::map<Addr, uint64_t> retired;
  env.model.on_retire([&](const RetireInfo& info) { retired[info.addr] = info.retired; });
  env.decision_hook = [&](const Decision& d) {
    if (d.parked || !is_request(d.opcode)) return;
    auto it = index_of.find(d.addr);
    if (it == index_of.end()) return;
    if (it->second != decisions) in_order = false;
    decided[it->second] = env.cycle();
    ++decisions;
  };

  // Offer a GetS header in every cycle, from the cores in turn, each for block 0 of a new region
  size_t issued = 0;
  int core = 0;
  while (issued < shape.banks.size() && !env.failed()) {
    for (int slot = 0; slot < 2 && issued < shape.banks.size(); ++slot) {
      if (env.mesh.request_port.size() >= 8) break;
      size_t bank = static_cast<size_t>(shape.banks[issued]);
      int set = bank_sets[bank][bank_next[bank]++ % bank_sets[bank].size()];
      int& count = regions[static_cast<size_t>(set)];
      if (count >= kRegionsPerSet) {
        env.fail(shape.name + ": set " + std::to_string(set) + " ran out of regions");
        break;
      }
      Addr a = env.address(set, static_cast<uint32_t>(0x1000 + count), 0);
      if (!env.caches[core]->load(a, 1)) {
        env.fail("core " + std::to_string(core) + " refused a load of the new block " + hex(a));
        break;
      }
      index_of[a] = issued;
      addresses.push_back(a);
      ++count;
      core = (core + 1) % kCores;
      ++issued;
    }
    env.step();
  }
  env.drain(200000);

  // Check that every request was decided once and in stream order, without evictions or forwards
  if (decisions != shape.banks.size()) {
    env.fail(shape.name + ": " + std::to_string(decisions) + " of " + std::to_string(shape.banks.size()) +
             " requests decided");
  }
  if (!in_order) env.fail(shape.name + ": requests decided out of stream order");
  if (env.model.cover(COV_BLOCK_EVICT_S) || env.model.cover(COV_BLOCK_EVICT_EM) ||
      env.model.cover(COV_REGION_EVICT) || env.model.cover(COV_FORWARD)) {
    env.fail(shape.name + ": the stream was not conflict-free");
  }
  if (env.failed()) {
    std::printf("FAIL %s\n", shape.name.c_str());
    return false;
  }

  // Count held cycles as the gaps between consecutive decisions
  uint64_t held = 0;
  std::vector<std::pair<size_t, uint64_t>> gaps;
  for (size_t index = 1; index < decided.size(); ++index) {
    uint64_t gap = decided[index] - decided[index - 1];
    if (gap > 1) {
      held += gap - 1;
      gaps.push_back({index, gap - 1});
    }
  }

  // Measure the rate over the window of the throughput tests
  size_t first = kWindowMargin - 1;
  size_t last = first + (decided.size() - kWindowMargin - first) / kPoolRequests * kPoolRequests;
  uint64_t window = decided[last] - decided[first];
  double rate = static_cast<double>(last - first) / static_cast<double>(window);

  // Measure the occupancy over the window, from issue into S1 to retirement
  double occupancy_sum = 0.0;
  for (size_t index = first; index <= last; ++index) {
    auto it = retired.find(addresses[index]);
    if (it == retired.end()) {
      env.fail(shape.name + ": request " + std::to_string(index) + " never retired");
      break;
    }
    occupancy_sum += static_cast<double>(it->second + kAcceptToRetire - (decided[index] - kIssueToDecision));
  }
  double occupancy = occupancy_sum / static_cast<double>(last - first + 1);

  int excess = excess_of(shape.banks, shape.banks.size());
  size_t first_hold = gaps.empty() ? 0 : gaps.front().first;
  std::printf("  shape %s digest %016llx excess %d held %llu rate %.4f window %llu occupancy %.1f first_hold %zu"
              " excess_before %d\n",
              shape.name.c_str(), static_cast<unsigned long long>(digest(shape.banks)), excess,
              static_cast<unsigned long long>(held), rate, static_cast<unsigned long long>(window), occupancy,
              first_hold, gaps.empty() ? excess : excess_of(shape.banks, first_hold));
  std::printf("  gaps %s:", shape.name.c_str());
  for (const auto& gap : gaps) std::printf(" %zu:%llu", gap.first, static_cast<unsigned long long>(gap.second));
  std::printf("\n");

  // Check the stream against the bank rule
  if (!gaps.empty() && excess_of(shape.banks, first_hold) <= kFreeExcess) {
    env.fail(shape.name + ": held before lookup " + std::to_string(first_hold) + " with no bank more than " +
             std::to_string(kFreeExcess) + " ahead of the others");
  }
  long floor_held = 0;
  for (int bank = 0; bank < kBanks; ++bank) {
    floor_held = std::max<long>(floor_held, excess_of(shape.banks, bank, shape.banks.size()) - kHeldExcess);
  }
  if (static_cast<long>(held) < floor_held) {
    env.fail(shape.name + ": held " + std::to_string(held) + " cycles, fewer than the " + std::to_string(floor_held) +
             " that the excess of its busiest bank costs");
  }
  if (shape.share > 0.5) {
    double target = 1.0 / (2.0 * shape.share);
    double resolution = 1.0 / static_cast<double>(window);
    if (rate < target - resolution || rate > target + resolution) {
      env.fail(shape.name + ": rate " + std::to_string(rate) + " is not 1/(2f) = " + std::to_string(target));
    }
  }
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", shape.name.c_str());
  return ok;
}

bool bank_probe(uint64_t seed) {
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

std::vector<RaceTest> bank_probe_tests() { return {{"bank_probe", bank_probe}}; }

}  // namespace bzd
