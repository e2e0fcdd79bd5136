// Brazos-DIR compression test

#include <algorithm>
#include <array>
#include <cstdio>
#include <numeric>
#include <string>
#include <vector>

#include "bzd_env.h"
#include "bzd_regs.h"
#include "bzd_reset_tests.h"

namespace bzd {

namespace {

// Twice the entry count, in whole regions of eight blocks
constexpr int kFootprintBlocks = 2 * kWays * kSets;
constexpr int kRegionLog = 3;
constexpr int kRegionBlocks = 1 << kRegionLog;
constexpr int kFootprintRegions = kFootprintBlocks / kRegionBlocks;
constexpr uint32_t kUpperBase = 0x100;
constexpr uint64_t kIssueCycles = 1000000;

struct Result {
  bool ran = false;
  uint64_t port = 0;
  uint32_t reg = 0;
  uint32_t model = 0;
  size_t held = 0;
  uint64_t cycles = 0;
};

// Block n of the footprint is block n % 8 of region n / 8. At region size 8 the regions spread over all sets, four
// to a set. In block-only mode the same home-local block number is split into set and upper fields again, so both
// runs touch 32,768 distinct blocks of this home.
Addr footprint_address(int home, int block, int rlog) {
  int region = block / kRegionBlocks;
  int index = block % kRegionBlocks;
  uint32_t upper = kUpperBase + static_cast<uint32_t>(region / kSets);
  int set = region % kSets;
  if (rlog == kRegionLog) return make_address(upper, set, home, index, kRegionLog, false);
  uint64_t local = ((uint64_t{upper} * kSets + static_cast<uint64_t>(set)) << kRegionLog) | static_cast<uint64_t>(index);
  return make_address(static_cast<uint32_t>(local / kSets), static_cast<int>(local % kSets), home, 0, 0, false);
}

// One owner per region, 32 regions per core, and GetM or GetS for each block, all from the seed
struct Trace {
  std::vector<std::vector<int>> blocks = std::vector<std::vector<int>>(kCores);
  std::vector<bool> store = std::vector<bool>(kFootprintBlocks);

  explicit Trace(uint64_t seed) {
    std::mt19937_64 rng(seed * 7919 + 1);
    std::vector<int> owners(kFootprintRegions);
    for (int region = 0; region < kFootprintRegions; ++region) owners[static_cast<size_t>(region)] = region % kCores;
    std::shuffle(owners.begin(), owners.end(), rng);
    std::vector<std::vector<int>> regions(kCores);
    for (int region = 0; region < kFootprintRegions; ++region) {
      regions[static_cast<size_t>(owners[static_cast<size_t>(region)])].push_back(region);
    }
    for (int core = 0; core < kCores; ++core) {
      std::vector<int>& own = regions[static_cast<size_t>(core)];
      std::shuffle(own.begin(), own.end(), rng);
      for (int region : own) {
        std::array<int, kRegionBlocks> order;
        std::iota(order.begin(), order.end(), 0);
        std::shuffle(order.begin(), order.end(), rng);
        for (int index : order) blocks[static_cast<size_t>(core)].push_back(region * kRegionBlocks + index);
      }
    }
    for (int block = 0; block < kFootprintBlocks; ++block) store[static_cast<size_t>(block)] = rng() & 1;
  }
};

Knobs footprint_knobs() {
  Knobs knobs;
  knobs.mesh_jitter = 2;
  knobs.llc_latency_min = 8;
  knobs.llc_latency_max = 16;
  knobs.cache_lines = 2 * kFootprintBlocks / kCores;
  knobs.cache_outstanding = 2;
  knobs.watchdog = 50000;
  return knobs;
}

// Run the trace in one mode and count directory-induced invalidations at snoop out and in CNT_DIRINV
bool run_footprint(uint64_t seed, const Trace& trace, int rlog, Result& result) {
  const char* name = rlog == kRegionLog ? "compress_region8" : "compress_block";
  Env env(footprint_knobs(), seed, name);
  std::printf("%s: %d blocks in %d regions of %d blocks, region size %d\n", name, kFootprintBlocks,
              kFootprintRegions, kRegionBlocks, 1 << rlog);
  env.reset();
  if (!env.wait_ready()) return false;
  if (rlog != kRegionLog) {
    Mode mode;
    mode.rlog = rlog;
    std::printf("  mode change to region size %d through MODE, STATUS flushed and CONTROL commit\n", 1 << rlog);
    if (!env.change_mode(mode)) {
      std::printf("FAIL %s: the mode change did not complete, so the block-only half did not run\n", name);
      return false;
    }
  }
  env.snoop_hook = [&](const Message& msg) {
    if (msg.opcode == OP_INV || msg.opcode == OP_BACKINV) ++result.port;
  };

  // Issue every core's blocks in its own order. A failed check does not stop the trace, so the counts stay whole.
  std::vector<size_t> next(kCores, 0);
  size_t issued = 0;
  size_t report = 4096;
  uint64_t start = env.cycle();
  uint64_t limit = start + kIssueCycles;
  while (issued < static_cast<size_t>(kFootprintBlocks) && env.cycle() < limit) {
    for (int core = 0; core < kCores; ++core) {
      const std::vector<int>& own = trace.blocks[static_cast<size_t>(core)];
      size_t& position = next[static_cast<size_t>(core)];
      Cache& cache = *env.caches[static_cast<size_t>(core)];
      if (position == own.size() || cache.outstanding() >= env.knobs.cache_outstanding) continue;
      int block = own[position];
      Addr addr = footprint_address(env.knobs.home_id, block, rlog);
      bool done = trace.store[static_cast<size_t>(block)] ? cache.store(addr) : cache.load(addr);
      if (done) {
        ++position;
        ++issued;
      }
    }
    env.step();
    if (issued >= report) {
      std::printf("  %zu blocks requested by cycle %llu, %llu decided, %llu directory invalidations so far\n", issued,
                  static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(env.stats.decided),
                  static_cast<unsigned long long>(result.port));
      report += 4096;
    }
  }
  if (issued < static_cast<size_t>(kFootprintBlocks)) {
    env.fail("only " + std::to_string(issued) + " blocks were requested in " + std::to_string(kIssueCycles) + " cycles");
  }
  env.drain(400000);
  result.cycles = env.cycle() - start;

  // Count what the caches still hold, and the invalidations three ways
  for (const auto& cache : env.caches) result.held += cache->lines().size();
  result.reg = env.read_reg(BZD_CNT_DIRINV_OFFSET);
  result.model = env.model.counter(CNT_DIRINV);
  result.ran = issued == static_cast<size_t>(kFootprintBlocks);
  std::printf("  %llu cycles, %zu blocks still cached, directory-induced invalidations: snoop out %llu, CNT_DIRINV %u,"
              " model %u\n",
              static_cast<unsigned long long>(result.cycles), result.held,
              static_cast<unsigned long long>(result.port), result.reg, result.model);
  if (result.reg != result.port || result.model != result.port) {
    env.fail("snoop out, CNT_DIRINV and the model disagree on directory-induced invalidations");
  }
  if (rlog == kRegionLog && result.held != static_cast<size_t>(kFootprintBlocks)) {
    env.fail("the caches hold " + std::to_string(result.held) + " blocks instead of the whole footprint");
  }
  std::printf("  registers against the model\n");
  env.check_registers();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name);
  return ok;
}

bool compress(uint64_t seed) {
  Trace trace(seed);
  Result region;
  Result block;
  bool ok = run_footprint(seed, trace, kRegionLog, region);
  ok &= run_footprint(seed, trace, 0, block);

  std::printf("compression: directory-induced invalidations at region size 8: %s, in block-only mode: %s\n",
              region.ran ? std::to_string(region.port).c_str() : "not run",
              block.ran ? std::to_string(block.port).c_str() : "not run");
  if (!region.ran || region.port != 0) {
    std::printf("FAIL region size 8 must cause no directory-induced invalidation\n");
    ok = false;
  }
  if (!block.ran || block.port == 0) {
    std::printf("FAIL block-only mode must cause some directory-induced invalidations\n");
    ok = false;
  }
  return ok;
}

}  // namespace

std::vector<RaceTest> compress_tests() { return {{"compress", compress}}; }

}  // namespace bzd
