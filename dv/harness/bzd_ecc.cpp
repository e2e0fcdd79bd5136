// Directory ECC injection and recovery tests

#include "bzd_ecc.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "bzd_regs.h"

namespace bzd {

namespace {

// Source of every ECC record, which no node sends
constexpr uint32_t kLogSource = 0;

// Extra mesh delay that keeps one core's acknowledgement or CompAck back, well inside the screening bound
constexpr int kHoldBack = 300;

// Delays of a GetM on S whose tracker outlives the hold of a recovery: a sharer's InvAck and then the CompAck come
// late, each within the screening bound of 511 cycles
constexpr int kLateInvAck = 440;
constexpr int kLateCompAck = 400;

// Extra delay of a PutAck, within the 511 cycles that a cache may take to receive it
constexpr int kLatePutAck = 400;

// Cycles from a recovery's decision before its first BackInv may leave
constexpr uint64_t kRecoveryHold = 512;

// Registers that an ECC case reads before and after its lookups
struct EccRegisters {
  uint32_t corrected = 0;
  uint32_t uncorrectable = 0;
  uint32_t dirinv = 0;
  uint32_t info = 0;
  uint32_t count = 0;
  uint64_t addr = 0;
  uint32_t irq_status = 0;
  bool irq = false;
};

EccRegisters read_ecc_registers(Env& env) {
  EccRegisters regs;
  regs.corrected = env.read_reg(BZD_CNT_CORR_OFFSET);
  regs.uncorrectable = env.read_reg(BZD_CNT_UNCORR_OFFSET);
  regs.dirinv = env.read_reg(BZD_CNT_DIRINV_OFFSET);
  regs.info = env.read_reg(BZD_ERR_INFO_OFFSET);
  regs.count = env.read_reg(BZD_ERR_COUNT_OFFSET);
  regs.addr = env.read_reg(BZD_ERR_ADDR_LO_OFFSET) |
              (uint64_t{env.read_reg(BZD_ERR_ADDR_HI_OFFSET) & BZD_ERR_ADDR_HI_MASK} << 32);
  regs.irq_status = env.read_reg(BZD_IRQ_STATUS_OFFSET);
  regs.irq = env.irq();
  return regs;
}

// Clear the error log and the interrupt status, in the slice and in the model. Every field of the log, way and
// region included, must read 0 afterwards.
void clear_log(Env& env) {
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  env.write_reg(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK);
  env.model.clear_error_log();
  env.model.clear_irq_status(BZD_IRQ_ALL_MASK);
  uint32_t info = env.read_reg(BZD_ERR_INFO_OFFSET);
  uint32_t low = env.read_reg(BZD_ERR_ADDR_LO_OFFSET);
  uint32_t high = env.read_reg(BZD_ERR_ADDR_HI_OFFSET);
  uint32_t count = env.read_reg(BZD_ERR_COUNT_OFFSET);
  if (info || low || high || count) {
    env.fail("after the log was cleared: ERR_INFO " + hex(info) + ", ERR_ADDR_HI:LO " + hex(high) + ":" + hex(low) +
             ", ERR_COUNT " + std::to_string(count) + ", expected all 0");
  }
}

// What a case expects of the counters and the log since its snapshot, from the counting rules of the
// specification. A negative figure is not checked, and with at_least the figures are lower bounds.
struct EccExpect {
  int corrected = 0;
  int uncorrectable = 0;
  int dirinv = 0;
  int first_type = 0;
  int logged = 0;
  bool at_least = false;
  bool from_model = true;
};

void expect_ecc(Env& env, const EccRegisters& before, const EccExpect& want, const char* when) {
  EccRegisters now = read_ecc_registers(env);
  int corrected = static_cast<int>(now.corrected - before.corrected);
  int uncorrectable = static_cast<int>(now.uncorrectable - before.uncorrectable);
  int dirinv = static_cast<int>(now.dirinv - before.dirinv);
  int type = static_cast<int>((now.info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  uint32_t source = (now.info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT;
  std::printf("  %s: CNT_CORR +%d, CNT_UNCORR +%d, CNT_DIRINV +%d, ERR_INFO 0x%x (type %d), ERR_COUNT %u, "
              "IRQ_STATUS 0x%x, irq %d\n",
              when, corrected, uncorrectable, dirinv, now.info, type, now.count, now.irq_status, now.irq);
  auto check = [&](const char* name, int seen, int expected) {
    if (expected < 0) return;
    bool ok = want.at_least ? seen >= expected : seen == expected;
    if (!ok) {
      const char* bound = want.at_least ? ", at least " : ", expected ";
      env.fail(std::string(when) + ": " + name + " " + std::to_string(seen) + bound + std::to_string(expected));
    }
  };
  check("CNT_CORR step", corrected, want.corrected);
  check("CNT_UNCORR step", uncorrectable, want.uncorrectable);
  check("CNT_DIRINV step", dirinv, want.dirinv);
  check("ERR_COUNT", static_cast<int>(now.count), want.logged);
  if (want.logged == 0) return;

  // The first record of the log, each field against the model's record
  if (!(now.info & BZD_ERR_INFO_VALID_MASK) || type != want.first_type || source != kLogSource ||
      (now.info & kErrInfoZeroBits)) {
    env.fail(std::string(when) + ": ERR_INFO " + hex(now.info) + ", expected type " + std::to_string(want.first_type) +
             " source 0 and no bit outside the fields");
  }
  const ErrorLog& log = env.model.error_log();
  int way = static_cast<int>((now.info & BZD_ERR_INFO_WAY_MASK) >> BZD_ERR_INFO_WAY_SHIFT);
  bool region = now.info & BZD_ERR_INFO_REGION_MASK;
  if (want.from_model) {
    std::printf("  %s: model record type %d source %d way %d region %d address %s, slice way %d region %d address "
                "%s\n",
                when, log.type, log.source, log.way, log.region, hex(log.addr).c_str(), way, region,
                hex(now.addr).c_str());
    if (!log.valid || type != log.type || static_cast<int>(source) != log.source || way != log.way ||
        region != log.region || now.addr != log.addr) {
      env.fail(std::string(when) + ": the first record reads type " + std::to_string(type) + " source " +
               std::to_string(source) + " way " + std::to_string(way) + " region " + std::to_string(region) +
               " address " + hex(now.addr) + ", the model's is type " + std::to_string(log.type) + " source " +
               std::to_string(log.source) + " way " + std::to_string(log.way) + " region " +
               std::to_string(log.region) + " address " + hex(log.addr));
    }
  }
  // Every error after the first sets the overflow bit
  bool overflow = now.info & BZD_ERR_INFO_OVERFLOW_MASK;
  if (want.logged > 1 && !overflow) {
    env.fail(std::string(when) + ": ERR_INFO " + hex(now.info) + " lacks the overflow bit after " +
             std::to_string(want.logged) + " errors");
  }
  if (want.logged == 1 && !want.at_least && overflow) {
    env.fail(std::string(when) + ": ERR_INFO " + hex(now.info) + " sets the overflow bit after one error");
  }

  uint32_t bits = 0;
  if (want.corrected > 0) bits |= BZD_IRQ_CORRECTED_MASK;
  if (want.uncorrectable > 0) bits |= BZD_IRQ_UNCORRECTABLE_MASK;
  if ((now.irq_status & bits) != bits) {
    env.fail(std::string(when) + ": IRQ_STATUS " + hex(now.irq_status) + " lacks " + hex(bits));
  }
  uint32_t enabled = BZD_IRQ_EN_RESET & bits;
  if (enabled && !now.irq) env.fail(std::string(when) + ": irq is low with an enabled class in IRQ_STATUS");
}

// The first record names the entry the case injected into: its way, its format, and the block address of a block
// entry, the first block of a region entry at the applied region size, or only the set for a lost key
void expect_record(Env& env, const char* when, int type, int way, bool region, Addr addr, bool entry_known = true) {
  EccRegisters now = read_ecc_registers(env);
  int seen_type = static_cast<int>((now.info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  uint32_t source = (now.info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT;
  int seen_way = static_cast<int>((now.info & BZD_ERR_INFO_WAY_MASK) >> BZD_ERR_INFO_WAY_SHIFT);
  bool seen_region = now.info & BZD_ERR_INFO_REGION_MASK;
  std::printf("  %s: record type %d source %u way %d region %d address %s, expected type %d way %d region %d "
              "address %s\n",
              when, seen_type, source, seen_way, seen_region, hex(now.addr).c_str(), type, way, region,
              entry_known ? hex(addr).c_str() : "unspecified");
  bool ok = (now.info & BZD_ERR_INFO_VALID_MASK) && seen_type == type && source == kLogSource && seen_way == way;
  if (entry_known) ok = ok && seen_region == region && now.addr == addr;
  if (type == BZD_ELOG_UE_KEY && (now.addr & ~Addr{BZD_ERR_ADDR_LO_SET_MASK})) ok = false;
  if (!ok) env.fail(std::string(when) + ": the first record does not name the injected entry");
}

// Recovery BackInvs and their answers as the ports show them, and the lookups that report a lost entry
class RecoveryWatch {
 public:
  struct Recovery {
    int tracker = 0;
    int gen = 0;
    Addr addr = 0;
    uint16_t mask = 0;
    CoreSet cores;
    int backinvs = 0;
    bool mixed = false;
    uint64_t first = 0;
    uint64_t last = 0;
    int invacks = 0;
    CoreSet answered;
    uint64_t last_invack = 0;
    int wbdata = 0;

    bool complete() const {
      return backinvs == kCores && cores.count() == static_cast<size_t>(kCores) && !mixed && invacks == kCores &&
             answered.count() == static_cast<size_t>(kCores);
    }
  };

  explicit RecoveryWatch(Env& env) : env_(env) {
    env.watch_decisions([this](const Decision& d) { decision(d); });
    env.watch_snoops([this](const Message& msg) { snoop(msg); });
    env.watch_responses([this](const Message& msg, bool accepted) { response(msg, accepted); });
  }

  std::function<void(const Decision&)> on_decision;
  std::function<void(const Message&, bool)> on_response;

  int recover_traces = 0;
  int uncontained_traces = 0;
  int both_traces = 0;
  int key_decided_traces = 0;
  int key_flush_traces = 0;
  uint64_t first_recover = 0;
  uint64_t snoops = 0;
  std::map<std::pair<int, int>, Recovery> backinvs;
  std::vector<Recovery> finished;

  // The BackInvs of one recovery must name the entry, reach every core once and be answered once by each
  const Recovery* check(Addr addr, uint16_t mask, int wbdata, const char* what) {
    const Recovery* found = nullptr;
    for (const auto& [key, rec] : backinvs) {
      if (rec.addr != addr) continue;
      if (found) env_.fail(std::string(what) + ": BackInvs of two trackers name " + hex(addr));
      found = &rec;
    }
    if (!found) {
      env_.fail(std::string(what) + ": no recovery BackInv names " + hex(addr));
      return nullptr;
    }
    const Recovery& rec = *found;
    std::printf("  recovery of %s: %d BackInvs to %zu cores with mask %s, tracker %d generation %d, cycles %llu to "
                "%llu, %d InvAcks (last in cycle %llu), %d WbData\n",
                hex(addr).c_str(), rec.backinvs, rec.cores.count(), hex(rec.mask).c_str(), rec.tracker, rec.gen,
                (unsigned long long)rec.first, (unsigned long long)rec.last, rec.invacks,
                (unsigned long long)rec.last_invack, rec.wbdata);
    if (rec.backinvs != kCores || rec.cores.count() != static_cast<size_t>(kCores) || rec.mixed) {
      env_.fail(std::string(what) + ": the recovery did not send exactly one BackInv to every core");
    }
    if (recover_traces && rec.first < first_recover + kRecoveryHold) {
      env_.fail(std::string(what) + ": a recovery BackInv left in cycle " + std::to_string(rec.first) +
                ", sooner than " + std::to_string(kRecoveryHold) + " cycles after the recovery's lookup in cycle " +
                std::to_string(first_recover));
    }
    if (rec.mask != mask) env_.fail(std::string(what) + ": recovery mask " + hex(rec.mask) + ", expected " + hex(mask));
    if (rec.invacks != kCores || rec.answered.count() != static_cast<size_t>(kCores)) {
      env_.fail(std::string(what) + ": " + std::to_string(rec.invacks) + " InvAcks accepted from " +
                std::to_string(rec.answered.count()) + " cores");
    }
    if (wbdata >= 0 && rec.wbdata != wbdata) {
      env_.fail(std::string(what) + ": " + std::to_string(rec.wbdata) + " WbData accepted, expected " +
                std::to_string(wbdata));
    }
    return found;
  }

 private:
  void decision(const Decision& d) {
    if (d.recover || d.uncontained) {
      const char* found = d.recover && d.uncontained ? "a recovery and an uncontained key loss"
                          : d.recover                ? "a recovery"
                                                     : "an uncontained key loss";
      const char* request = !is_request(d.opcode) ? (d.evict ? ", flush step with an eviction" : ", flush step")
                            : d.parked            ? ", its request waits"
                                                  : ", its request is decided";
      std::printf("  cycle %llu: lookup of set %d by %s from core %d reports %s%s\n", (unsigned long long)env_.cycle(),
                  d.set, opcode_name(d.opcode), d.src, found, request);
      if (d.recover && is_request(d.opcode) && !d.parked) {
        env_.fail("the lookup that started a recovery also decided its request: " + d.str());
      }
    }
    if (d.recover && !recover_traces++) first_recover = env_.cycle();
    if (d.uncontained) ++uncontained_traces;
    if (d.recover && d.uncontained) ++both_traces;
    if (d.uncontained && !d.recover && is_request(d.opcode) && !d.parked) ++key_decided_traces;
    if (d.uncontained && !is_request(d.opcode)) ++key_flush_traces;
    if (on_decision) on_decision(d);
  }

  // Long runs reuse tracker and generation, so BackInvs of an eviction are skipped, and a recovery that every
  // core has answered is set aside before a later one takes its tracker and generation.
  void snoop(const Message& msg) {
    ++snoops;
    if (msg.opcode != OP_BACKINV || env_.model.eviction_binding(msg.tracker, msg.gen)) return;
    auto key = std::make_pair(msg.tracker, msg.gen);
    auto old = backinvs.find(key);
    if (old != backinvs.end() && old->second.invacks == kCores) {
      finished.push_back(old->second);
      backinvs.erase(old);
    }
    bool fresh = !backinvs.count(key);
    Recovery& rec = backinvs[key];
    if (fresh) {
      rec.tracker = msg.tracker;
      rec.gen = msg.gen;
      rec.addr = msg.addr;
      rec.mask = msg.mask;
      rec.first = env_.cycle();
    } else if (rec.addr != msg.addr || rec.mask != msg.mask) {
      rec.mixed = true;
    }
    if (rec.cores[msg.dst]) rec.mixed = true;
    rec.cores[msg.dst] = true;
    ++rec.backinvs;
    rec.last = env_.cycle();
  }

  // Count answers only while the recovery still awaits some, and only those that echo its address and mask. A
  // finished recovery stays here under its tracker and generation, and an eviction that later takes the same pair
  // is answered under it too, so its InvAcks must not count.
  void response(const Message& msg, bool accepted) {
    auto found = backinvs.find({msg.tracker, msg.gen});
    if (accepted && found != backinvs.end() && found->second.invacks < kCores) {
      Recovery& rec = found->second;
      if (msg.opcode == OP_INVACK && msg.addr == rec.addr && msg.mask == rec.mask) {
        ++rec.invacks;
        rec.answered[msg.src] = true;
        rec.last_invack = env_.cycle();
      }
      bool in_mask = group_base(msg.addr) == group_base(rec.addr) && (block_bit(msg.addr) & rec.mask);
      if (msg.opcode == OP_WBDATA && in_mask) ++rec.wbdata;
    }
    if (on_response) on_response(msg, accepted);
  }

  Env& env_;
};

// Setup steps

// A block entry S over the given cores: the first load makes a region entry and the second demotes it
Addr make_shared(Env& env, int set, uint32_t upper, const std::vector<int>& cores) {
  Addr block = env.address(set, upper, 1);
  for (int core : cores) {
    env.caches[core]->load(block);
    env.drain();
  }
  if (env.model.record(block).state != DirState::S) env.fail("setup: block is " + env.model.record(block).str());
  return block;
}

// A region entry of one owner, with the first blocks of the region written
std::vector<Addr> make_region(Env& env, int owner, int set, uint32_t upper, int blocks) {
  std::vector<Addr> written;
  for (int block = 0; block < blocks; ++block) {
    written.push_back(env.address(set, upper, block));
    env.caches[owner]->store(written.back());
    env.drain();
  }
  BlockRecord rec = env.model.record(written[0]);
  if (rec.state != DirState::R || rec.owner != owner) env.fail("setup: region block is " + rec.str());
  return written;
}

// A miss into the set from a core of its own, for a region that nothing else uses
void lookup_elsewhere(Env& env, int core, int set, uint32_t upper) {
  env.caches[core]->load(env.address(set, upper, 0));
  env.drain();
}

int locate(Env& env, int set, Addr addr, bool region, int owner) {
  int way = env.find_way(set, addr, region, owner);
  if (way < 0) env.fail("setup: no way of set " + std::to_string(set) + " holds the entry of " + hex(addr));
  return way;
}

// Wait until the set's write records have reached the macros
void settle(Env& env, int set) {
  env.run_until([&] { return env.set_quiet(set, kInjectQuietCycles); }, 2000, "the set to settle");
}

// A corrected way must read clean and hold the same entry
void expect_scrubbed(Env& env, int set, int way, const WayContents& entry, const char* when) {
  settle(env, set);
  WayContents now = env.peek_way(set, way);
  bool same = now.valid == entry.valid && now.region == entry.region && now.addr == entry.addr &&
              now.owner == entry.owner && now.presence == entry.presence && now.sharers == entry.sharers &&
              now.em == entry.em;
  if (!entry.valid) same = !now.valid;
  std::printf("  %s, set %d way %d reads %s\n", when, set, way, now.str().c_str());
  if (!now.clean()) env.fail(std::string(when) + ": the corrected way was not written back");
  if (!same) env.fail(std::string(when) + ": the way no longer holds " + entry.str());
}

// A lost way must have been invalidated. A request that waited behind the loss may have taken the way since.
void expect_invalidated(Env& env, int set, int way, const WayContents& entry, bool reusable, const char* when) {
  settle(env, set);
  WayContents now = env.peek_way(set, way);
  std::printf("  %s, set %d way %d reads %s\n", when, set, way, now.str().c_str());
  if (!now.clean()) env.fail(std::string(when) + ": the lost way still reads with an error");
  bool same = now.valid && now.region == entry.region && now.addr == entry.addr && now.owner == entry.owner;
  if (same || (now.valid && !reusable)) env.fail(std::string(when) + ": the lost way was not invalidated");
}

// Blocks must be gone from a core, and the LLC must hold their last store
void expect_given_up(Env& env, int core, const std::vector<Addr>& blocks, const char* what) {
  for (Addr addr : blocks) {
    expect_state(env, core, addr, LineState::I, what);
    expect_memory(env, addr, what);
  }
}

const char* word_name(ArrayWord word) {
  switch (word) {
    case ArrayWord::KeyA: return "key copy A";
    case ArrayWord::KeyB: return "key copy B";
    default: return "the body";
  }
}

// Single-bit errors: corrected, counted once, written back, and a later lookup counts nothing

bool single_bit(uint64_t seed, bool region, ArrayWord word) {
  std::string what = std::string("single-bit error in ") + word_name(word) + " of a " + (region ? "region" : "block") +
                     " entry";
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "ecc_single");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 210;
  int owner = region ? 4 : -1;
  Addr addr = region ? make_region(env, owner, set, 0x31, 2)[0] : make_shared(env, set, 0x31, {2, 3});
  int way = locate(env, set, addr, region, owner);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Single, word);

  // Lookups three or more cycles apart: the first counts and writes back, the second counts nothing
  lookup_elsewhere(env, 20, set, 0x40);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1}, "after the first lookup");
  expect_record(env, "after the first lookup", BZD_ELOG_CORRECTED, way, region,
                region ? region_base(addr, env.model.mode().rlog) : addr);
  expect_scrubbed(env, set, way, entry, "after the first lookup");
  lookup_elsewhere(env, 21, set, 0x41);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1}, "after the second lookup");

  // The corrected entry still tracks its blocks
  if (region) {
    env.caches[22]->load(addr);
    env.drain();
    expect_state(env, owner, addr, LineState::S, "owner after the forward");
  } else {
    env.caches[22]->store(addr);
    env.drain();
    expect_state(env, 2, addr, LineState::I, "sharer after the GetM");
    expect_state(env, 3, addr, LineState::I, "sharer after the GetM");
  }
  if (watch.recover_traces || watch.uncontained_traces) env.fail("a corrected error was reported as lost");
  return finish_race(env, Covers(), what);
}

// Two bits in one key copy: the entry is found through the other copy and the error counts as corrected

bool key_copy(uint64_t seed, ArrayWord copy) {
  std::string what = std::string("two bits in ") + word_name(copy) + " of a region entry with dirty blocks";
  std::printf("-- %s\n", what.c_str());
  Env env(race_knobs(), seed, "ecc_key_copy");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 220;
  int owner = 5;
  std::vector<Addr> blocks = make_region(env, owner, set, 0x32, 3);
  int way = locate(env, set, blocks[0], true, owner);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::KeyCopy, copy);

  // The first lookup hits the entry itself, which demotes one block and forwards it from the owner
  env.caches[23]->load(blocks[1]);
  env.drain();
  expect_state(env, owner, blocks[1], LineState::S, "owner after the forward");
  expect_state(env, 23, blocks[1], LineState::S, "requester after the forward");
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1}, "after the lookup that hits the entry");
  expect_record(env, "after the lookup that hits the entry", BZD_ELOG_CORRECTED, way, true, blocks[0]);
  entry.presence = static_cast<uint16_t>(entry.presence & ~(1u << (blocks[1] & 7)));
  expect_scrubbed(env, set, way, entry, "after the lookup that hits the entry");
  lookup_elsewhere(env, 24, set, 0x42);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1}, "after a second lookup");
  if (watch.recover_traces || watch.uncontained_traces) env.fail("a corrected key error was reported as lost");
  return finish_race(env, Covers(), what);
}

// Both key copies lost: the lookup invalidates the way and decides its own request, nothing is sent and the
// blocks stay untracked

bool key_lost(uint64_t seed) {
  const char* what = "two bits in both key copies of a region entry";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_key_lost");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 230;
  int owner = 5;
  Addr shared = make_shared(env, set, 0x33, {2, 3});
  std::vector<Addr> blocks = make_region(env, owner, set, 0x34, 2);
  int way = locate(env, set, blocks[0], true, owner);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  uint64_t snoops = watch.snoops;
  env.inject(set, way, EccFault::Key);

  // A GetS of the shared block needs no new way, so the lost way must stay invalid
  env.caches[6]->load(shared);
  env.drain();
  std::printf("  %d lookups reported the loss, %d of them decided their request, %llu snoops sent since the "
              "injection\n",
              watch.uncontained_traces, watch.key_decided_traces, (unsigned long long)(watch.snoops - snoops));
  if (watch.uncontained_traces != 1) env.fail("expected one lookup to report the lost key");
  if (watch.key_decided_traces != 1) env.fail("the lookup that reported the lost key did not decide its GetS");
  if (watch.snoops != snoops) env.fail("a snoop was sent for a lost key");
  expect_state(env, 6, shared, LineState::S, "requester beside the lost key");
  expect_ecc(env, before, {0, 1, 0, BZD_ELOG_UE_KEY, 1}, "after the lookup");
  expect_record(env, "after the lookup", BZD_ELOG_UE_KEY, way, false, static_cast<Addr>(set));
  expect_invalidated(env, set, way, entry, false, "after the lookup");
  std::string lost;
  for (Addr addr : env.model.uncontained_blocks()) lost += " " + hex(addr);
  std::printf("  uncontained blocks of the model:%s\n", lost.empty() ? " none" : lost.c_str());
  for (Addr addr : blocks) {
    expect_state(env, owner, addr, LineState::M, "owner of an untracked block");
    if (!env.exempt(addr)) env.fail("the model does not list " + hex(addr) + " among the uncontained blocks");
  }
  lookup_elsewhere(env, 20, set, 0x44);
  expect_ecc(env, before, {0, 1, 0, BZD_ELOG_UE_KEY, 1}, "after a later lookup");
  return finish_race(env, Covers(), what);
}

// A lost key in a full set counts as locked: the lookup that invalidates it takes a victim for its own request

bool key_full_set(uint64_t seed) {
  const char* what = "lost key in a full set";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_key_full_set");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 232;
  std::vector<Addr> bases;
  for (int owner = 0; owner < kWays; ++owner) {
    bases.push_back(make_region(env, 40 + owner, set, static_cast<uint32_t>(0x70 + owner), 1)[0]);
  }
  if (env.model.set_occupancy(set) != kWays) env.fail("setup: set " + std::to_string(set) + " is not full");
  int way = locate(env, set, bases[3], true, 43);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  uint64_t snoops = watch.snoops;
  bool evicted = false;
  watch.on_decision = [&](const Decision& d) {
    if (d.uncontained && is_request(d.opcode) && !d.parked) evicted = d.evict || d.fold;
  };
  env.inject(set, way, EccFault::Key);

  // A store of a new region needs a way, and the lost way is not free to the lookup that invalidates it
  Addr fresh = env.address(set, 0x90, 0);
  env.caches[70]->store(fresh);
  env.drain();
  std::printf("  %d lookups reported the loss, %d decided their request, with an eviction %d, %llu snoops sent\n",
              watch.uncontained_traces, watch.key_decided_traces, evicted,
              (unsigned long long)(watch.snoops - snoops));
  if (watch.uncontained_traces != 1) env.fail("expected one lookup to report the lost key");
  if (watch.key_decided_traces != 1) env.fail("the lookup that reported the lost key did not decide its GetM");
  if (!evicted) env.fail("the lookup beside the lost key did not take a victim for its new entry");
  expect_ecc(env, before, {0, 1, -1, BZD_ELOG_UE_KEY, 1}, "after the store");
  expect_record(env, "after the store", BZD_ELOG_UE_KEY, way, false, static_cast<Addr>(set));
  expect_invalidated(env, set, way, entry, false, "after the store");
  expect_state(env, 70, fresh, LineState::M, "requester beside the lost key");
  expect_state(env, 43, bases[3], LineState::M, "owner of an untracked block");
  if (!env.exempt(bases[3])) env.fail("the model does not list " + hex(bases[3]) + " among the uncontained blocks");
  return finish_race(env, Covers(), what);
}

// A lost body and a lost key in one set: one lookup recovers the body and invalidates the key, and its request
// waits for the recovery

bool key_beside_body(uint64_t seed) {
  const char* what = "lost body and lost key in one set";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_key_beside_body");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 234;
  std::vector<Addr> bases;
  std::vector<int> ways;
  for (int owner = 0; owner < 3; ++owner) {
    bases.push_back(make_region(env, 60 + owner, set, static_cast<uint32_t>(0x30 + owner), 1)[0]);
    ways.push_back(locate(env, set, bases.back(), true, 60 + owner));
  }
  WayContents lost_key = env.peek_way(set, ways[0]);
  WayContents lost_body = env.peek_way(set, ways[2]);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  bool waited = false;
  watch.on_decision = [&](const Decision& d) {
    if (d.recover && d.uncontained) waited = d.parked || !is_request(d.opcode);
  };
  env.inject(set, ways[2], EccFault::Body);
  env.inject(set, ways[0], EccFault::Key);

  Addr waiter = env.address(set, 0x38, 0);
  env.caches[20]->load(waiter);
  env.drain();
  std::printf("  %d lookups with both, %d recoveries, %d lost keys reported\n", watch.both_traces,
              watch.recover_traces, watch.uncontained_traces);
  if (watch.both_traces != 1 || watch.recover_traces != 1 || watch.uncontained_traces != 1) {
    env.fail("expected one lookup to recover the body and invalidate the key together");
  }
  if (!waited) env.fail("the request of the lookup that recovered was decided in that lookup");
  watch.check(bases[2], region_group_mask(bases[2], 3), 1, what);
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_KEY, 2}, "after the recovery");
  expect_record(env, "after the recovery", BZD_ELOG_UE_KEY, ways[0], false, static_cast<Addr>(set));
  expect_invalidated(env, set, ways[0], lost_key, true, "the lost key after the recovery");
  expect_invalidated(env, set, ways[2], lost_body, true, "the lost body after the recovery");
  expect_given_up(env, 62, {bases[2]}, "owner after the recovery");
  expect_state(env, 60, bases[0], LineState::M, "owner of an untracked block");
  expect_state(env, 61, bases[1], LineState::M, "owner of the way without an error");
  expect_state(env, 20, waiter, LineState::E, "requester after the recovery");
  return finish_race(env, Covers(), what);
}

// A lost key above the lost body of a region entry, met by one lookup. The key's record comes first although its
// way is higher, and the recovery decided beside it is a second error: ERR_COUNT 2 with the overflow bit.

bool log_both(uint64_t seed) {
  const char* what = "log of a lost key and a lost body decided by one lookup";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_log_both");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 238;
  struct Placed {
    int way;
    Addr base;
    int owner;
    bool operator<(const Placed& other) const { return way < other.way; }
  };
  std::vector<Placed> entries;
  for (int owner = 64; owner < 67; ++owner) {
    Addr base = make_region(env, owner, set, static_cast<uint32_t>(0x33 + owner - 64), 1)[0];
    entries.push_back({locate(env, set, base, true, owner), base, owner});
  }
  std::sort(entries.begin(), entries.end());
  const Placed& body = entries.front();
  const Placed& key = entries.back();
  std::printf("  lost body in way %d (core %d), lost key in way %d (core %d)\n", body.way, body.owner, key.way,
              key.owner);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, body.way, EccFault::Body);
  env.inject(set, key.way, EccFault::Key);

  lookup_elsewhere(env, 22, set, 0x3c);
  std::printf("  %d lookups with both, %d recoveries, %d lost keys reported\n", watch.both_traces,
              watch.recover_traces, watch.uncontained_traces);
  if (watch.both_traces != 1 || watch.recover_traces != 1 || watch.uncontained_traces != 1) {
    env.fail("expected one lookup to recover the body and invalidate the key together");
  }
  watch.check(body.base, region_group_mask(body.base, 3), 1, what);

  // The key's record, the overflow of the second error, and the uncorrectable class alone
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_KEY, 2}, "after the lookup and its recovery");
  expect_record(env, "after the lookup and its recovery", BZD_ELOG_UE_KEY, key.way, false, static_cast<Addr>(set));
  EccRegisters now = read_ecc_registers(env);
  std::printf("  ERR_INFO %s, ERR_COUNT %u, IRQ_STATUS %s, irq %d; expected overflow, 2, %s, 1\n",
              hex(now.info).c_str(), now.count, hex(now.irq_status).c_str(), now.irq,
              hex(BZD_IRQ_UNCORRECTABLE_MASK).c_str());
  if (!(now.info & BZD_ERR_INFO_OVERFLOW_MASK)) env.fail("the recovery beside the lost key did not set the overflow bit");
  if (now.irq_status != BZD_IRQ_UNCORRECTABLE_MASK || !now.irq) {
    env.fail("IRQ_STATUS " + hex(now.irq_status) + " and irq " + std::to_string(now.irq) + ", expected " +
             hex(BZD_IRQ_UNCORRECTABLE_MASK) + " and 1");
  }
  expect_given_up(env, body.owner, {body.base}, "owner of the lost body after the recovery");
  expect_state(env, key.owner, key.base, LineState::M, "owner of the lost key's untracked block");
  expect_state(env, entries[1].owner, entries[1].base, LineState::M, "owner of the way without an error");
  return finish_race(env, Covers(), what);
}

// Lost keys met by the flush walk are invalidated beside its evictions or left for later lookups, which
// invalidate them after the mode change

bool key_flush(uint64_t seed) {
  const char* what = "lost keys in the flush walk";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_key_flush");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 236;
  std::vector<Addr> bases;
  std::vector<int> ways;
  for (int owner = 0; owner < 3; ++owner) {
    bases.push_back(make_region(env, 80 + owner, set, static_cast<uint32_t>(0x40 + owner), 2)[0]);
    ways.push_back(locate(env, set, bases.back(), true, 80 + owner));
  }
  std::vector<WayContents> entries;
  for (int way : ways) entries.push_back(env.peek_way(set, way));
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, ways[0], EccFault::Key);
  env.inject(set, ways[1], EccFault::Key);

  Mode next = env.model.mode();
  next.rlog = 2;
  if (!env.change_mode(next)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  int by_walk = watch.key_flush_traces;
  std::printf("  %d lost keys invalidated by the flush walk, %d left in the set\n", by_walk, 2 - by_walk);
  if (by_walk < 1) env.fail("the flush step that evicted the other entry of the set did not invalidate a lost key");
  if (watch.uncontained_traces != by_walk) env.fail("a request lookup reported a lost key during the mode change");
  expect_given_up(env, 82, {bases[2], bases[2] + 1}, "owner of the evicted region");

  // A request into the set after the mode change invalidates what the walk left and is decided beside it
  Addr fresh = env.address(set, 0x48, 0);
  env.caches[21]->load(fresh);
  env.drain();
  std::printf("  %d lost keys reported in all, %d by decided requests\n", watch.uncontained_traces,
              watch.key_decided_traces);
  if (watch.uncontained_traces != 2) env.fail("expected two lookups in all to report a lost key");
  if (watch.key_decided_traces != 2 - by_walk) env.fail("the request after the mode change did not report the key");
  expect_ecc(env, before, {0, 2, -1, BZD_ELOG_UE_KEY, -1, true}, "after the mode change and a request");
  expect_record(env, "after the mode change and a request", BZD_ELOG_UE_KEY,
                std::min(ways[0], ways[1]), false, static_cast<Addr>(set));
  expect_invalidated(env, set, ways[0], entries[0], true, "the first lost key");
  expect_invalidated(env, set, ways[1], entries[1], true, "the second lost key");
  expect_state(env, 80, bases[0], LineState::M, "owner of an untracked block");
  expect_state(env, 81, bases[1], LineState::M, "owner of an untracked block");
  return finish_race(env, Covers(), what);
}

// Lost body of a block entry: one BackInv to every core, sharers and the dirty owner give the block up

bool body_block(uint64_t seed, bool dirty) {
  const char* what = dirty ? "two body bits of a block entry in EM whose owner holds it dirty"
                           : "two body bits of a block entry in S with four sharers";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_body_block");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = dirty ? 250 : 240;
  std::vector<int> holders = {2, 3, 4, 5};
  Addr block = env.address(set, 0x35, 2);
  if (dirty) {
    holders = {6};
    make_block_owner(env, 6, 7, block);
  } else {
    block = make_shared(env, set, 0x35, holders);
  }
  int way = locate(env, set, block, false, -1);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Body);

  lookup_elsewhere(env, 20, set, 0x46);
  if (watch.recover_traces != 1) env.fail("expected one lookup to start a recovery");
  watch.check(block, block_bit(block), dirty ? 1 : 0, what);
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the recovery");
  expect_record(env, "after the recovery", BZD_ELOG_UE_BODY, way, false, block);
  expect_invalidated(env, set, way, entry, true, "after the recovery");
  for (int core : holders) expect_given_up(env, core, {block}, "holder after the recovery");

  // The block is untracked now, so a GetS gets E with the last store
  env.caches[9]->load(block);
  env.drain();
  expect_state(env, 9, block, LineState::E, "requester after the recovery");
  return finish_race(env, Covers(), what);
}

// Full dirty 16-block region with a lost body: one BackInv per core with the whole region, sixteen WbData, and
// a request to the region that waits for the 128th InvAck

bool full_region(uint64_t seed) {
  const char* what = "two body bits of a full dirty 16-block region entry";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_full_region");
  if (!start_race(env)) return false;
  env.caches[1]->load(env.address(7, 0x10, 0));
  env.drain();
  Mode mode = env.model.mode();
  mode.rlog = 4;
  if (!env.change_mode(mode)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  RecoveryWatch watch(env);
  int set = 130;
  int owner = 8;
  std::vector<Addr> blocks = make_region(env, owner, set, 0x63, 16);
  int way = locate(env, set, blocks[0], true, owner);
  WayContents entry = env.peek_way(set, way);
  if (entry.presence != 0xffff) env.fail("setup: presence " + hex(entry.presence));
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);

  // Core 127 answers late, so the lock is held for a while. Another core asks for a block of the region as soon as
  // the recovery starts.
  env.knobs.extra_to_home[127] = kHoldBack;
  int waiter = 21;
  Addr waited = blocks[5];
  bool asked = false;
  int waits = 0;
  uint64_t served = 0;
  watch.on_decision = [&](const Decision& d) {
    if (d.recover && !asked) {
      env.caches[waiter]->load(waited, 1);
      asked = true;
    }
    if (d.src == waiter && d.addr == waited && d.opcode == OP_GETS) {
      if (d.parked) ++waits;
      else served = env.cycle();
    }
  };
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 20, set, 0x70);
  env.knobs.extra_to_home[127] = 0;

  const RecoveryWatch::Recovery* rec = watch.check(blocks[0], 0xffff, 16, what);
  if (rec) {
    std::printf("  the request to the region waited %d times and was decided in cycle %llu\n", waits,
                (unsigned long long)served);
    if (!served || served <= rec->last_invack) {
      env.fail("the request to the region was decided in cycle " + std::to_string(served) +
               ", not after the 128th InvAck in cycle " + std::to_string(rec->last_invack));
    }
    if (waits == 0) env.fail("the request to the region never waited for the recovery");
  }
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the recovery");
  expect_record(env, "after the recovery", BZD_ELOG_UE_BODY, way, true, blocks[0]);
  expect_given_up(env, owner, blocks, "owner after the recovery");
  expect_state(env, waiter, waited, LineState::E, "requester after the recovery");
  return finish_race(env, Covers(), what);
}

// Errors on several ways of one set: a lookup takes the lowest lost way, and the retried request the next one

bool several_ways(uint64_t seed) {
  const char* what = "lost bodies in three ways of one set";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_several_ways");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 260;
  struct Placed {
    int way;
    Addr base;
    int owner;
    bool operator<(const Placed& other) const { return way < other.way; }
  };
  std::vector<Placed> entries;
  for (int owner = 10; owner < 14; ++owner) {
    Addr base = make_region(env, owner, set, static_cast<uint32_t>(0x50 + owner), 1)[0];
    entries.push_back({locate(env, set, base, true, owner), base, owner});
  }
  std::sort(entries.begin(), entries.end());
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);

  // Inject from the highest way down, so the order of injection is not the order of recovery
  for (size_t index = entries.size() - 1; index >= 1; --index) env.inject(set, entries[index].way, EccFault::Body);
  lookup_elsewhere(env, 20, set, 0x60);
  if (watch.recover_traces != 3) env.fail("expected three lookups to start a recovery, one each");

  // Trackers are taken lowest free first, so the recoveries' tracker ids follow their order
  int previous = -1;
  for (size_t index = 1; index < entries.size(); ++index) {
    const Placed& placed = entries[index];
    const RecoveryWatch::Recovery* rec = watch.check(placed.base, region_group_mask(placed.base, 3), 1, what);
    expect_given_up(env, placed.owner, {placed.base}, "owner after the recovery");
    if (!rec) continue;
    std::printf("  way %d recovered by tracker %d\n", placed.way, rec->tracker);
    if (rec->tracker <= previous) {
      env.fail("the recovery of way " + std::to_string(placed.way) + " took tracker " + std::to_string(rec->tracker) +
               ", not above the lower way's " + std::to_string(previous));
    }
    previous = rec->tracker;
  }
  expect_ecc(env, before, {0, 3, 3 * kCores, BZD_ELOG_UE_BODY, 3, true}, "after the recoveries");
  expect_record(env, "after the recoveries", BZD_ELOG_UE_BODY, entries[1].way, true, entries[1].base);
  expect_state(env, entries[0].owner, entries[0].base, LineState::M, "owner of the way without an error");
  return finish_race(env, Covers(), what);
}

// A lost body on an entry that another tracker locks: the recovery waits for that tracker before its BackInvs.
// With grant set, the tracker is a GetM that extended core 1's region entry and whose data is still on its way.

bool locked_entry(uint64_t seed, bool grant) {
  const char* what = grant ? "recovery beside a grant in flight" : "lost body on an entry locked by a GetM";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, grant ? "ecc_grant_in_flight" : "ecc_locked_entry");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = grant ? 280 : 270;
  int requester = grant ? 1 : 4;
  Addr block = 0;
  Addr entry_addr = 0;
  std::vector<Addr> dirty;
  if (grant) {
    entry_addr = make_region(env, requester, set, 0x38, 1)[0];
    block = env.address(set, 0x38, 1);
    dirty = {entry_addr, block};

    // The LLC holds the data of the extension back
    env.knobs.llc_latency_min = env.knobs.llc_latency_max = kHoldBack;
    env.caches[requester]->store(block, 2);
  } else {
    block = entry_addr = make_shared(env, set, 0x37, {2, 3});
    dirty = {block};

    // The GetM waits for a late InvAck and then for a late CompAck, so its tracker outlives the recovery's hold
    env.knobs.extra_to_home[2] = kLateInvAck;
    env.caches[requester]->store(block, 2);
  }
  env.run_until([&] { return env.model.record(block).state != (grant ? DirState::I : DirState::S); }, 400,
                "the GetM's decision");
  if (!grant) env.knobs.extra_to_home[requester] = kLateCompAck;
  env.run(20);
  env.knobs.llc_latency_min = env.knobs.llc_latency_max = race_knobs().llc_latency_min;
  settle(env, set);
  if (!env.model.block_locked(block)) env.fail("setup: the GetM's tracker has already retired");
  if (grant && !env.caches[requester]->busy(block)) env.fail("setup: the requester already has its data");
  int way = locate(env, set, entry_addr, grant, grant ? requester : -1);
  WayContents entry = env.peek_way(set, way);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);

  // Note whether the GetM is still open when the first lookup of the set after the injection is decided
  uint64_t compack = 0;
  bool looked = false;
  bool pending_at_recovery = false;
  watch.on_response = [&](const Message& msg, bool accepted) {
    if (accepted && msg.opcode == OP_COMPACK && msg.src == requester && msg.addr == block) compack = env.cycle();
  };
  watch.on_decision = [&](const Decision& d) {
    if (d.set != set || looked) return;
    looked = true;
    pending_at_recovery = !compack && (!grant || env.caches[requester]->busy(block));
  };
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 20, set, 0x49);
  env.knobs.extra_to_home[requester] = 0;
  env.knobs.extra_to_home[2] = 0;

  uint16_t mask = grant ? region_group_mask(entry_addr, 3) : block_bit(block);
  const RecoveryWatch::Recovery* rec = watch.check(grant ? region_base(entry_addr, 3) : block, mask,
                                                   static_cast<int>(dirty.size()), what);
  std::printf("  CompAck of core %d accepted in cycle %llu, the GetM still open at the first lookup: %d\n",
              requester, (unsigned long long)compack, pending_at_recovery);
  if (!pending_at_recovery) env.fail("the case was not reached: the GetM had retired before the first lookup");
  if (rec && (!compack || rec->first <= compack)) {
    env.fail("a recovery BackInv left in cycle " + std::to_string(rec->first) + ", before core " +
             std::to_string(requester) + "'s CompAck was accepted in cycle " + std::to_string(compack));
  }
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the recovery");
  expect_record(env, "after the recovery", BZD_ELOG_UE_BODY, way, grant, grant ? region_base(entry_addr, 3) : block);
  expect_invalidated(env, set, way, entry, true, "after the recovery");
  expect_given_up(env, requester, dirty, "requester after the recovery");

  // The block is untracked after the recovery, so a later GetS gets E and the requester's store
  env.caches[3]->load(block);
  env.drain();
  expect_state(env, 3, block, LineState::E, "later reader");
  return finish_race(env, Covers(), what);
}

// A PutM decided before a recovery of its region, with its PutAck still in the mesh, while another core takes the
// block in M and stores. The writer's block entry keeps that block out of the recovery mask, so the stale copy in
// the owner's writeback buffer is never snooped and the writer keeps its store.

bool putm_across_recovery(uint64_t seed) {
  const char* what = "PutM with its PutAck in flight across a recovery of its region";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_putm_recovery");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 320;
  int owner = 1;
  int writer = 3;
  std::vector<Addr> blocks = make_region(env, owner, set, 0x3b, 2);
  Addr block = blocks[1];

  // Evict with the PutAck late and the snoops on time, then let another core write the block
  env.knobs.extra_response_out[owner] = kLatePutAck;
  env.caches[owner]->evict(block, 2);
  env.run_until([&] { return env.model.record(block).state == DirState::I; }, 200, "the PutM's decision");
  env.caches[writer]->store(block, 2);
  env.run_until([&] { return env.caches[writer]->state(block) == LineState::M; }, 200, "the writer's store");
  settle(env, set);
  int way = locate(env, set, blocks[0], true, owner);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);

  bool buffered = false;
  watch.on_decision = [&](const Decision& d) {
    if (d.recover) buffered = env.caches[owner]->busy(block);
  };
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 20, set, 0x4c);
  env.knobs.extra_response_out[owner] = 0;
  std::printf("  the owner's writeback buffer still held the block at the recovery's lookup: %d\n", buffered);
  if (!buffered) env.fail("the case was not reached: the PutAck had arrived before the recovery's lookup");

  // The writer's block entry keeps its block out of the mask, so one WbData comes, for the owner's other block
  uint16_t mask = region_group_mask(blocks[0], 3) & static_cast<uint16_t>(~block_bit(block));
  watch.check(blocks[0], mask, 1, what);
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the recovery");
  expect_record(env, "after the recovery", BZD_ELOG_UE_BODY, way, true, blocks[0]);
  expect_state(env, writer, block, LineState::M, "writer after the recovery");
  expect_given_up(env, owner, {blocks[0]}, "owner after the recovery");
  reload(env, 9, block);
  return finish_race(env, Covers(), what);
}

// A region recovery leaves out the blocks that other entries of the set track. Core o holds two blocks of the
// region through its region entry and shares the first with core p through a block entry, and its Upgrade of that
// block meets the lost body. Variant 1 adds a region entry of core q in the region, whose block is also left out.
// Variant 2 loses the key of that entry as well, so its block stays in the mask.

bool region_tracked(uint64_t seed, int variant) {
  const char* names[] = {"region recovery beside a block entry of the region",
                         "region recovery beside a block entry and another owner's region entry",
                         "region recovery beside a block entry and a region entry with a lost key"};
  const char* what = names[variant];
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_region_tracked");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 360;
  int o = 5;
  int p = 6;
  int q = 7;
  uint32_t upper = 0x3e;
  Addr shared = env.address(set, upper, 0);
  Addr own = env.address(set, upper, 1);
  Addr other = env.address(set, upper, 4);
  Addr base = region_base(shared, 3);

  // Take two blocks in o's region entry, dirty the second and share the first with p
  env.caches[o]->load(shared);
  env.drain();
  env.caches[o]->load(own);
  env.drain();
  env.caches[o]->store(own);
  env.drain();
  BlockRecord rec = env.model.record(own);
  if (rec.state != DirState::R || rec.owner != o) env.fail("setup: second block is " + rec.str());
  env.caches[p]->load(shared);
  env.drain();
  if (env.model.record(shared).state != DirState::S) env.fail("setup: shared block is " + env.model.record(shared).str());
  expect_state(env, o, shared, LineState::S, "setup");

  // Give q its own region entry of the region
  int q_way = -1;
  if (variant > 0) {
    env.caches[q]->load(other);
    env.drain();
    rec = env.model.record(other);
    if (rec.state != DirState::R || rec.owner != q) env.fail("setup: q's block is " + rec.str());
    q_way = locate(env, set, base, true, q);
  }
  settle(env, set);
  int way = locate(env, set, base, true, o);
  std::printf("  o's region entry in way %d, q's in way %d\n", way, q_way);

  uint16_t mask = region_group_mask(base, 3) & static_cast<uint16_t>(~block_bit(shared));
  if (variant == 1) mask &= static_cast<uint16_t>(~block_bit(other));

  // Note the recovering lookup, o's copy at the last recovery InvAck and the Upgrade's Inv and grant
  bool upgrade_parked = false;
  int echo_errors = 0;
  int recovery_invacks = 0;
  uint64_t last_invack = 0;
  LineState o_at_last = LineState::I;
  uint64_t inv_to_p = 0;
  watch.on_decision = [&](const Decision& d) {
    if (d.recover && d.src == o && d.opcode == OP_UPGRADE && d.addr == shared && d.parked) upgrade_parked = true;
  };
  env.watch_snoops([&](const Message& msg) {
    if (msg.opcode == OP_INV && msg.dst == p && msg.addr == shared && !inv_to_p) inv_to_p = env.cycle();
  });
  watch.on_response = [&](const Message& msg, bool accepted) {
    if (msg.opcode != OP_INVACK || !accepted) return;
    auto found = watch.backinvs.find({msg.tracker, msg.gen});
    if (found == watch.backinvs.end() || found->second.addr != base) return;
    if (msg.mask != found->second.mask || msg.addr != base) ++echo_errors;
    if (++recovery_invacks == kCores) {
      last_invack = env.cycle();
      o_at_last = env.caches[o]->state(shared);
    }
  };

  env.inject(set, way, EccFault::Body);
  if (variant == 2) env.inject(set, q_way, EccFault::Key);
  env.caches[o]->store(shared);
  env.drain();

  watch.check(base, mask, 1, what);
  std::printf("  Upgrade parked by the recovering lookup: %d, %d echo mismatches, o held the shared block in %s at "
              "the last InvAck (cycle %llu), Inv to p in cycle %llu\n",
              upgrade_parked, echo_errors, o_at_last == LineState::S ? "S" : "another state",
              (unsigned long long)last_invack, (unsigned long long)inv_to_p);
  if (!upgrade_parked) env.fail("the Upgrade's lookup did not start the recovery and wait");
  if (echo_errors) env.fail("recovery InvAcks did not echo the BackInv's address and mask");
  if (o_at_last != LineState::S) env.fail("o lost its S copy of the shared block to the recovery");
  if (!inv_to_p || inv_to_p <= last_invack) env.fail("the Upgrade's Inv to p did not follow the recovery");
  expect_state(env, o, shared, LineState::M, "o after its Upgrade");
  expect_state(env, p, shared, LineState::I, "p after the Upgrade");
  expect_given_up(env, o, {own}, "o's region block after the recovery");
  if (variant == 1) expect_state(env, q, other, LineState::E, "q, whose region entry was left out");
  if (variant == 2) expect_state(env, q, other, LineState::I, "q, whose region entry lost its key");

  // Read the stored blocks back from a fresh core
  reload(env, 9, shared);
  reload(env, 9, own);
  return finish_race(env, Covers(), what);
}

// A sharer of a block entry S sends WbData with new data for its block while a recovery of the region waits for the
// sharer's InvAck. The block is outside the recovery's mask, so the WbData must be rejected, and a later GetS from a
// third core must read the old data from the LLC. The owner's WbData for its dirty block is inside the mask and
// must still be written.

bool hostile_wbdata(uint64_t seed) {
  const char* what = "hostile recovery WbData for a block left out of the mask";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_hostile_wbdata");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 370;
  int owner = 5;
  int sharer = 6;
  int reader = 9;
  uint32_t upper = 0x3f;
  Addr shared = env.address(set, upper, 0);
  Addr dirty = env.address(set, upper, 1);
  Addr base = region_base(shared, 3);

  // Take two blocks in the owner's region entry, dirty the second and share the first
  env.caches[owner]->load(shared);
  env.drain();
  env.caches[owner]->store(dirty);
  env.drain();
  env.caches[sharer]->load(shared);
  env.drain();
  BlockRecord rec = env.model.record(dirty);
  if (rec.state != DirState::R || rec.owner != owner) env.fail("setup: dirty block is " + rec.str());
  if (env.model.record(shared).state != DirState::S) env.fail("setup: shared block is " + env.model.record(shared).str());
  expect_memory(env, shared, "setup");
  BlockData old_data = env.llc.read(shared);
  settle(env, set);
  int way = locate(env, set, base, true, owner);
  uint16_t mask = region_group_mask(base, 3) & static_cast<uint16_t>(~block_bit(shared));
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);

  // Hold the sharer's own answers back, and send the hostile WbData as soon as its BackInv has left
  env.knobs.extra_to_home[sharer] = kHoldBack;
  Message hostile;
  hostile.opcode = OP_WBDATA;
  hostile.src = sharer;
  hostile.dst = env.knobs.home_id;
  hostile.addr = shared;
  hostile.has_data = true;
  hostile.data.fill(0xbadda7abadda7aull);
  uint64_t sent = 0;
  uint64_t arrived = 0;
  bool hostile_accepted = false;
  bool awaited = false;
  uint64_t legal = 0;
  bool legal_accepted = false;
  env.watch_snoops([&](const Message& msg) {
    if (sent || msg.opcode != OP_BACKINV || msg.dst != sharer || msg.addr != base) return;
    if (env.model.eviction_binding(msg.tracker, msg.gen)) return;
    hostile.tracker = msg.tracker;
    hostile.gen = msg.gen;
    sent = env.cycle();
    std::printf("  cycle %llu: hostile WbData for %s from core %d, tracker %d generation %d\n",
                (unsigned long long)sent, hex(shared).c_str(), sharer, msg.tracker, msg.gen);
    env.mesh.send(Channel::ResponseIn, hostile, 1);
  });

  // A third core asks for the block as soon as the hostile data has reached response in
  watch.on_response = [&](const Message& msg, bool accepted) {
    if (msg.opcode != OP_WBDATA) return;
    if (msg.src == sharer && msg.addr == shared && !arrived) {
      arrived = env.cycle();
      hostile_accepted = accepted;
      awaited = env.model.awaits(shared, sharer);
      env.caches[reader]->load(shared);
    }
    if (msg.src == owner && msg.addr == dirty && !legal) {
      legal = env.cycle();
      legal_accepted = accepted;
    }
  };

  env.inject(set, way, EccFault::Body);
  env.caches[20]->load(env.address(set, 0x4d, 0));
  env.run_until([&] { return watch.recover_traces > 0; }, 2000, "the recovering lookup");
  env.run(16);

  // The recovery's own record, then a clear log for the rejection
  expect_ecc(env, before, {0, 1, -1, BZD_ELOG_UE_BODY, 1}, "at the recovery's lookup");
  expect_record(env, "at the recovery's lookup", BZD_ELOG_UE_BODY, way, true, base);
  if (sent) env.fail("a recovery BackInv left before the log was cleared");
  clear_log(env);
  uint32_t rejected_before = env.read_reg(BZD_CNT_REJECT_OFFSET);
  env.drain();
  env.knobs.extra_to_home[sharer] = 0;

  const RecoveryWatch::Recovery* recovery = watch.check(base, mask, 1, what);
  std::printf("  hostile WbData: sent in cycle %llu, arrived in cycle %llu, %s by the model, sharer still awaited %d; "
              "owner's WbData in cycle %llu, %s by the model\n",
              (unsigned long long)sent, (unsigned long long)arrived, hostile_accepted ? "accepted" : "rejected",
              awaited, (unsigned long long)legal, legal_accepted ? "accepted" : "rejected");
  if (!sent || !arrived) env.fail("the hostile WbData was not sent after the sharer's BackInv");
  if (hostile_accepted) env.fail("the model accepted the hostile WbData");
  if (!awaited || (recovery && arrived >= recovery->last_invack)) {
    env.fail("the case was not reached: the hostile WbData did not arrive while the recovery awaited the sharer");
  }
  if (!legal || !legal_accepted) env.fail("the owner's WbData for its dirty block was not accepted by the model");

  // Rejected as not expected: one count, the first record, the rejected class
  uint32_t rejected = env.read_reg(BZD_CNT_REJECT_OFFSET) - rejected_before;
  EccRegisters now = read_ecc_registers(env);
  int type = static_cast<int>((now.info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  int source = static_cast<int>((now.info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT);
  const ErrorLog& log = env.model.error_log();
  std::printf("  CNT_REJECT +%u, ERR_INFO %s (type %d, source %d), address %s, ERR_COUNT %u, IRQ_STATUS %s, irq %d; "
              "expected +1, type %u, source %d, address %s, ERR_COUNT 1, IRQ_STATUS %s, irq 1\n",
              rejected, hex(now.info).c_str(), type, source, hex(now.addr).c_str(), now.count,
              hex(now.irq_status).c_str(), now.irq, BZD_ELOG_ACK, sharer, hex(shared).c_str(),
              hex(BZD_IRQ_REJECTED_MASK).c_str());
  if (rejected != 1) env.fail("CNT_REJECT rose by " + std::to_string(rejected) + ", expected 1");
  bool record = (now.info & BZD_ERR_INFO_VALID_MASK) && type == static_cast<int>(BZD_ELOG_ACK) && source == sharer &&
                now.addr == shared &&
                !(now.info & (BZD_ERR_INFO_OVERFLOW_MASK | BZD_ERR_INFO_WAY_MASK | BZD_ERR_INFO_REGION_MASK |
                              kErrInfoZeroBits));
  if (!record) env.fail("the log does not hold the hostile WbData alone as type 6");
  if (!log.valid || log.type != type || log.source != source || log.addr != now.addr) {
    env.fail("the first record differs from the model's, type " + std::to_string(log.type) + " source " +
             std::to_string(log.source) + " address " + hex(log.addr));
  }
  if (now.count != 1) env.fail("ERR_COUNT " + std::to_string(now.count) + ", expected 1");
  if (now.irq_status != BZD_IRQ_REJECTED_MASK || !now.irq) {
    env.fail("IRQ_STATUS " + hex(now.irq_status) + " and irq " + std::to_string(now.irq) + ", expected " +
             hex(BZD_IRQ_REJECTED_MASK) + " and 1");
  }

  // The LLC keeps the old data of the block, and the owner's dirty block is written
  if (env.llc.read(shared) != old_data) env.fail("the LLC took the data of the rejected WbData for " + hex(shared));
  expect_memory(env, shared, "block of the hostile WbData");
  expect_state(env, reader, shared, LineState::S, "third core after its GetS");
  expect_state(env, sharer, shared, LineState::S, "sharer, whose block was left out");
  expect_state(env, owner, shared, LineState::S, "owner, whose shared block was left out");
  expect_given_up(env, owner, {dirty}, "owner's dirty block after the recovery");
  reload(env, 10, dirty);
  return finish_race(env, Covers(), what);
}

// A lost body found by a flush step of a mode change

bool flush_step(uint64_t seed) {
  const char* what = "lost body found by a flush step";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_flush_step");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 300;
  int owner = 8;
  std::vector<Addr> blocks = make_region(env, owner, set, 0x39, 3);
  make_shared(env, set + 1, 0x39, {2, 3});
  int way = locate(env, set, blocks[0], true, owner);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Body);

  Mode next = env.model.mode();
  next.rlog = 2;
  if (!env.change_mode(next)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  if (watch.recover_traces != 1) env.fail("expected one flush step to start a recovery");
  watch.check(region_base(blocks[0], 3), region_group_mask(blocks[0], 3), 3, what);
  expect_ecc(env, before, {0, 1, -1, BZD_ELOG_UE_BODY, 1}, "after the mode change");
  expect_record(env, "after the mode change", BZD_ELOG_UE_BODY, way, true, region_base(blocks[0], 3));
  expect_given_up(env, owner, blocks, "owner after the flush");
  for (Addr addr : blocks) env.caches[20]->load(addr);
  env.drain();
  return finish_race(env, Covers(), what);
}

// A lost body in an invalid way holds nothing and counts as corrected

bool invalid_body(uint64_t seed) {
  const char* what = "two body bits of an invalid way";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_invalid_body");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);
  int set = 310;
  make_region(env, 4, set, 0x3a, 1);
  int way = 9;
  WayContents entry = env.peek_way(set, way);
  if (entry.valid) env.fail("setup: way 9 is valid");
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 20, set, 0x4a);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1, false, false}, "after the first lookup");

  // The entry layout gives no region flag or address for an invalid way, so only its way is checked
  expect_record(env, "after the first lookup", BZD_ELOG_CORRECTED, way, false, 0, false);
  expect_scrubbed(env, set, way, entry, "after the first lookup");
  lookup_elsewhere(env, 21, set, 0x4b);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1, false, false}, "after the second lookup");
  if (watch.recover_traces || watch.uncontained_traces) env.fail("an invalid way was reported as lost");

  // The model keeps no invalid ways, so clear what this case checked above before the register check
  env.write_reg(BZD_CNT_CORR_OFFSET, 0);
  env.model.clear_counter(CNT_CORR);
  clear_log(env);
  return finish_race(env, Covers(), what);
}

// Log fields of each kind of ECC record, one error per phase with the log cleared between phases

// Upper field that reaches bit 41 of the block address, so ERR_ADDR_HI is exercised
constexpr uint32_t kHighUpper = 0x1F5A3C7;

// A region entry of one owner holding only the last block of its region, so the record must clear the block index
Addr make_tail_region(Env& env, int owner, int set, uint32_t upper) {
  Addr block = env.address(set, upper, (1 << env.model.mode().rlog) - 1);
  env.caches[owner]->store(block);
  env.drain();
  BlockRecord rec = env.model.record(block);
  if (rec.state != DirState::R || rec.owner != owner) env.fail("setup: region block is " + rec.str());
  return block;
}

// Apply a mode through the whole sequence. The outcome is judged by the mode applied, not by the run, which may
// have failed in an earlier phase.
bool switch_mode(Env& env, const Mode& next) {
  std::printf("  mode change to a region of %d blocks, hashed %d in cycle %llu\n", 1 << next.rlog, next.hash,
              (unsigned long long)env.cycle());
  env.write_mode(next);
  env.run_until([&] { return (env.read_reg(BZD_STATUS_OFFSET) & BZD_STATUS_FLUSHED_MASK) != 0; }, 400000,
                "STATUS flushed");
  if (!env.model.flushed()) env.fail("STATUS shows flushed before FlushDone reached the slice");
  env.commit_mode();
  const Mode& now = env.model.mode();
  return now.rlog == next.rlog && now.hash == next.hash && env.model.request_in_open();
}

// Fill the first free ways of a set with private regions of other cores, so the next entry takes a way above them
void fill_ways(Env& env, int set, int count) {
  for (int index = 0; index < count; ++index) {
    lookup_elsewhere(env, 100 + index, set, static_cast<uint32_t>(0x80 + index));
  }
}

// One corrected error in an entry placed above fill other entries, seen by a lookup of another request in its set
void corrected_phase(Env& env, const char* when, int set, int fill, bool region, EccFault fault, ArrayWord word,
                     int core) {
  std::printf("  phase: %s\n", when);
  int rlog = env.model.mode().rlog;
  fill_ways(env, set, fill);
  Addr addr = region ? make_tail_region(env, core, set, kHighUpper) : make_shared(env, set, kHighUpper, {core, core + 1});
  int way = locate(env, set, addr, region, region ? core : -1);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, fault, word);
  lookup_elsewhere(env, core + 2, set, 0x51);
  expect_ecc(env, before, {1, 0, 0, BZD_ELOG_CORRECTED, 1}, when);
  expect_record(env, when, BZD_ELOG_CORRECTED, way, region, region ? region_base(addr, rlog) : addr);
}

bool log_fields(uint64_t seed) {
  const char* what = "fields of corrected-error records in plain and hashed modes and in a flush step";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_log_fields");
  if (!start_race(env)) return false;
  RecoveryWatch watch(env);

  // Reset mode: a region of 8 blocks, plain mapping
  corrected_phase(env, "block entry, body bit", 400, 3, false, EccFault::Single, ArrayWord::Body, 10);
  corrected_phase(env, "region entry, key copy A bit", 401, 6, true, EccFault::Single, ArrayWord::KeyA, 20);
  corrected_phase(env, "region entry, two bits in key copy B", 402, 9, true, EccFault::KeyCopy, ArrayWord::KeyB, 30);

  // Hashed mapping with a region of 16 blocks
  Mode hashed = env.model.mode();
  hashed.rlog = 4;
  hashed.hash = true;
  if (!switch_mode(env, hashed)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  corrected_phase(env, "hashed, region entry of 16 blocks, key copy B bit", 403, 12, true, EccFault::Single,
                  ArrayWord::KeyB, 40);
  corrected_phase(env, "hashed, block entry, key copy A bit", 404, 5, false, EccFault::Single, ArrayWord::KeyA, 50);

  // A corrected error that the flush walk finds first is logged at the region size applied during the walk
  std::printf("  phase: corrected error found by a flush step\n");
  int set = 405;
  int owner = 60;
  fill_ways(env, set, 10);
  Addr block = make_tail_region(env, owner, set, kHighUpper);
  int way = locate(env, set, block, true, owner);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  uint64_t steps = 0;
  watch.on_decision = [&](const Decision& d) {
    if (d.set == set && !is_request(d.opcode)) ++steps;
  };
  env.inject(set, way, EccFault::Single, ArrayWord::Body);
  Mode plain = hashed;
  plain.rlog = 2;
  plain.hash = false;
  if (!switch_mode(env, plain)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  std::printf("  %llu flush steps in set %d\n", (unsigned long long)steps, set);
  if (!steps) env.fail("no flush step looked up the set with the corrected error");

  // Flush steps of one set can follow each other closely, so the error may be counted more than once
  expect_ecc(env, before, {1, 0, -1, BZD_ELOG_CORRECTED, 1, true}, "after the flush");
  expect_record(env, "after the flush", BZD_ELOG_CORRECTED, way, true, region_base(block, hashed.rlog));
  expect_given_up(env, owner, {block}, "owner after the flush");
  if (watch.recover_traces || watch.uncontained_traces) env.fail("a corrected error was reported as lost");
  return finish_race(env, Covers(), what);
}

// Lost bodies and a lost key in hashed mode with a region of 16 blocks, one per phase

bool log_lost(uint64_t seed) {
  const char* what = "fields of lost-body and lost-key records in hashed mode";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "ecc_log_lost");
  if (!start_race(env)) return false;
  Mode hashed = env.model.mode();
  hashed.rlog = 4;
  hashed.hash = true;
  if (!switch_mode(env, hashed)) {
    std::printf("FAIL %s: the mode change did not complete\n", what);
    return false;
  }
  RecoveryWatch watch(env);

  // Lost body of a region entry with two dirty blocks, neither the first of the region
  std::printf("  phase: lost body of a region entry\n");
  int set = 410;
  int owner = 40;
  fill_ways(env, set, 5);
  std::vector<Addr> blocks = {env.address(set, kHighUpper, 3), env.address(set, kHighUpper, 12)};
  for (Addr addr : blocks) {
    env.caches[owner]->store(addr);
    env.drain();
  }
  int way = locate(env, set, blocks[0], true, owner);
  clear_log(env);
  EccRegisters before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 41, set, 0x52);
  watch.check(region_base(blocks[0], 4), region_group_mask(blocks[0], 4), 2, what);
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the region's recovery");
  expect_record(env, "after the region's recovery", BZD_ELOG_UE_BODY, way, true, region_base(blocks[0], 4));
  expect_given_up(env, owner, blocks, "owner after the recovery");

  // Lost body of a block entry whose owner holds it dirty
  std::printf("  phase: lost body of a block entry\n");
  set = 412;
  fill_ways(env, set, 10);
  Addr block = env.address(set, kHighUpper, 7);
  make_block_owner(env, 42, 43, block);
  way = locate(env, set, block, false, -1);
  clear_log(env);
  before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Body);
  lookup_elsewhere(env, 44, set, 0x53);
  watch.check(block, block_bit(block), 1, what);
  expect_ecc(env, before, {0, 1, kCores, BZD_ELOG_UE_BODY, 1}, "after the block's recovery");
  expect_record(env, "after the block's recovery", BZD_ELOG_UE_BODY, way, false, block);
  expect_given_up(env, 42, {block}, "owner after the recovery");

  // Lost key of a region entry: the record holds the set alone and no region flag
  std::printf("  phase: lost key of a region entry\n");
  set = 411;
  fill_ways(env, set, 14);
  Addr lost = make_tail_region(env, 45, set, kHighUpper);
  way = locate(env, set, lost, true, 45);
  clear_log(env);
  before = read_ecc_registers(env);
  env.inject(set, way, EccFault::Key);
  lookup_elsewhere(env, 46, set, 0x54);
  expect_ecc(env, before, {0, 1, 0, BZD_ELOG_UE_KEY, 1}, "after the lost key");
  expect_record(env, "after the lost key", BZD_ELOG_UE_KEY, way, false, static_cast<Addr>(set));
  expect_state(env, 45, lost, LineState::M, "owner of an untracked block");
  return finish_race(env, Covers(), what);
}

// Injections into quiet sets of random traffic

// Cycles without a decision of a set before random traffic injects into it
constexpr uint64_t kRandomQuietCycles = 48;

class EccRandom {
 public:
  explicit EccRandom(Env& env) : env_(env), watch_(env) {}

  void step() {
    if (env_.cycle() < next_ || env_.model.draining() || env_.model.flushed()) return;
    next_ = env_.cycle() + 50;
    int start = env_.random(0, kSets - 1);
    for (int offset = 0; offset < kSets; ++offset) {
      int set = (start + offset) % kSets;
      if (env_.model.set_occupancy(set) == 0 || !env_.set_quiet(set, kRandomQuietCycles)) continue;
      int first_way = env_.random(0, kWays - 1);
      for (int count = 0; count < kWays; ++count) {
        int way = (first_way + count) % kWays;
        WayContents entry = env_.peek_way(set, way);
        if (!entry.valid || !entry.clean()) continue;
        EccFault fault = kFaults[injected_.size() % kFaults.size()];
        ArrayWord word = static_cast<ArrayWord>(env_.random(0, 2));
        if (fault == EccFault::KeyCopy && word == ArrayWord::Body) word = ArrayWord::KeyA;
        env_.inject(set, way, fault, word);
        injected_.push_back({set, way, fault, env_.cycle()});
        next_ = env_.cycle() + static_cast<uint64_t>(env_.random(150, 350));
        return;
      }
    }
  }

  // Every fault that a lookup saw must have been handled once: one recovery per lost body, one report per lost key
  void report() {
    int seen[4] = {};
    int made[4] = {};
    for (const Injected& each : injected_) {
      int kind = static_cast<int>(each.fault);
      ++made[kind];
      if (env_.last_decision(each.set) > each.cycle) ++seen[kind];
    }
    std::printf("  injected: %d single-bit (%d seen by a lookup), %d one-copy key (%d), %d body (%d), %d key (%d)\n",
                made[0], seen[0], made[1], seen[1], made[2], seen[2], made[3], seen[3]);
    int complete = 0;
    std::vector<RecoveryWatch::Recovery> all = watch_.finished;
    for (const auto& [key, rec] : watch_.backinvs) all.push_back(rec);
    for (const RecoveryWatch::Recovery& rec : all) {
      if (rec.complete()) ++complete;
    }
    std::printf("  %d lookups started a recovery, %d recoveries answered by every core, %d lookups reported a lost "
                "key\n",
                watch_.recover_traces, complete, watch_.uncontained_traces);
    if (watch_.recover_traces != seen[2]) env_.fail("lookups that started a recovery differ from the lost bodies seen");
    if (complete != seen[2]) env_.fail("recoveries answered by every core differ from the lost bodies seen");
    if (watch_.uncontained_traces != seen[3]) {
      env_.fail("lookups that reported a lost key differ from the lost keys seen");
    }
    for (int kind = 0; kind < 4; ++kind) {
      if (!seen[kind]) env_.fail("cover point not reached: a lookup that sees fault kind " + std::to_string(kind));
    }
    uint32_t corrected = env_.read_reg(BZD_CNT_CORR_OFFSET);
    uint32_t uncorrectable = env_.read_reg(BZD_CNT_UNCORR_OFFSET);
    if (corrected == 0) env_.fail("CNT_CORR is 0 after corrected errors were seen");
    if (uncorrectable < static_cast<uint32_t>(seen[2] + seen[3])) {
      env_.fail("CNT_UNCORR " + std::to_string(uncorrectable) + " is below the lost entries seen");
    }
  }

 private:
  struct Injected {
    int set;
    int way;
    EccFault fault;
    uint64_t cycle;
  };
  static constexpr std::array<EccFault, 6> kFaults = {EccFault::Single, EccFault::Body, EccFault::KeyCopy,
                                                       EccFault::Single, EccFault::Key, EccFault::Body};

  Env& env_;
  RecoveryWatch watch_;
  uint64_t next_ = 1000;
  std::vector<Injected> injected_;
};

}  // namespace

EccRandomHooks ecc_random_hooks() {
  auto state = std::make_shared<std::unique_ptr<EccRandom>>();
  EccRandomHooks hooks;
  hooks.each_cycle = [state](Env& env) {
    if (!*state) *state = std::make_unique<EccRandom>(env);
    (*state)->step();
  };
  hooks.at_end = [state](Env&) {
    if (*state) (*state)->report();
  };
  return hooks;
}

std::vector<RaceTest> ecc_tests() {
  return {
      {"ecc_single",
       [](uint64_t seed) {
         bool ok = true;
         for (bool region : {false, true}) {
           for (ArrayWord word : {ArrayWord::KeyA, ArrayWord::KeyB, ArrayWord::Body}) {
             ok &= single_bit(seed, region, word);
           }
         }
         return ok;
       }},
      {"ecc_key_copy", [](uint64_t seed) { return key_copy(seed, ArrayWord::KeyA) & key_copy(seed, ArrayWord::KeyB); }},
      {"ecc_invalid_body", invalid_body},
      {"ecc_key_lost",
       [](uint64_t seed) { return key_lost(seed) & key_full_set(seed) & key_beside_body(seed) & key_flush(seed); }},
      {"ecc_body_block", [](uint64_t seed) { return body_block(seed, false) & body_block(seed, true); }},
      {"ecc_full_region", full_region},
      {"ecc_several_ways", several_ways},
      {"ecc_locked_entry", [](uint64_t seed) { return locked_entry(seed, false); }},
      {"ecc_grant_in_flight", [](uint64_t seed) { return locked_entry(seed, true); }},
      {"ecc_putm_recovery", putm_across_recovery},
      {"ecc_flush_step", flush_step},
      {"ecc_region_tracked",
       [](uint64_t seed) { return region_tracked(seed, 0) & region_tracked(seed, 1) & region_tracked(seed, 2); }},
      {"ecc_log_fields", log_fields},
      {"ecc_log_lost", log_lost},
      {"ecc_log_both", log_both},
      {"ecc_hostile_wbdata", hostile_wbdata},
  };
}

}  // namespace bzd
