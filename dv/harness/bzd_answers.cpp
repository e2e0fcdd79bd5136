// Answers that reach the slice before their snoop

#include "bzd_answers.h"

#include <cstdio>
#include <set>
#include <string>
#include <tuple>

#include "bzd_regs.h"

namespace bzd {

namespace {

// Cycles before a snoop credit returns, so that every snoop after the eighth waits this long for one
constexpr int kSlowCredits = 150;

// Sharers of the block whose GetM sends more Invs than there are snoop credits
constexpr int kSharers = 12;

// Cycles allowed for a held case to drain. Each needs about 2,000, and a design that accepts a held answer
// never drains, so the limit keeps that failure short.
constexpr uint64_t kHeldDrainLimit = 10000;

// Extra delay of a reader's CompAck, within the screening bound, to keep it out of response in while the LLC
// port is stopped
constexpr int kLateCompAck = 300;

// Hostile answers sent with the tracker and generation of a live transaction, from a core that its snoop has not
// reached yet. Each must arrive while that snoop is still in the slice and must be rejected.
class EarlyAnswers {
 public:
  explicit EarlyAnswers(Env& env) : env_(env) {
    env.watch_snoops([this](const Message& msg) {
      left_.insert({msg.tracker, msg.gen, msg.dst});
      if (on_snoop) on_snoop(msg);
    });
    env.watch_responses([this](const Message& msg, bool accepted) { response(msg, accepted); });
  }

  std::function<void(const Message&)> on_snoop;

  void send(int opcode, int core, int tracker, int gen, Addr addr, uint16_t mask) {
    Message msg;
    msg.opcode = opcode;
    msg.src = core;
    msg.dst = env_.knobs.home_id;
    msg.tracker = tracker;
    msg.gen = gen;
    msg.addr = addr;
    msg.mask = mask;
    msg.data_sent = opcode == OP_FWDACK;
    msg.has_data = opcode == OP_FWDDATA;
    std::printf("  cycle %llu: early %s from core %d for tracker %d generation %d\n",
                (unsigned long long)env_.cycle(), opcode_name(opcode), core, tracker, gen);
    env_.mesh.send(Channel::ResponseIn, msg, 1);
    sent_.push_back({msg, false});
  }

  // Every answer must have arrived before its snoop left and been rejected
  void check(int expected) {
    int early = 0;
    for (const Sent& each : sent_) {
      if (!each.arrived) env_.fail("early " + each.msg.str() + " never reached response in");
      if (each.early) ++early;
    }
    std::printf("  %zu early answers sent, %d arrived ahead of their snoop\n", sent_.size(), early);
    if (static_cast<int>(sent_.size()) != expected || early != expected) {
      env_.fail("expected " + std::to_string(expected) + " answers to arrive ahead of their snoops");
    }
  }

 private:
  struct Sent {
    Message msg;
    bool arrived = false;
    bool early = false;
  };

  void response(const Message& msg, bool accepted) {
    for (Sent& each : sent_) {
      const Message& sent = each.msg;
      if (each.arrived || sent.opcode != msg.opcode || sent.src != msg.src || sent.tracker != msg.tracker ||
          sent.gen != msg.gen || sent.addr != msg.addr) {
        continue;
      }
      each.arrived = true;
      each.early = !left_.count({msg.tracker, msg.gen, msg.src});
      std::printf("  cycle %llu: %s %s its snoop left, %s by the model\n", (unsigned long long)env_.cycle(),
                  opcode_name(msg.opcode), each.early ? "arrived before" : "arrived after",
                  accepted ? "accepted" : "rejected");
      if (each.early && accepted) env_.fail("the model accepted " + msg.str() + " ahead of its snoop");
      return;
    }
  }

  Env& env_;
  std::set<std::tuple<int, int, int>> left_;
  std::vector<Sent> sent_;
};

bool early_answers(uint64_t seed) {
  const char* what = "InvAck, FwdAck and FwdData ahead of their snoops";
  std::printf("-- %s\n", what);
  Knobs knobs = race_knobs();
  knobs.credit_delay = kSlowCredits;
  Env env(knobs, seed, "early_answers");
  if (!start_race(env)) return false;

  // Share one block among twelve cores, and give another block to core 60 in M
  Addr shared = env.address(120, 0x61, 1);
  for (int core = 0; core < kSharers; ++core) {
    env.caches[10 + core]->load(shared);
    env.drain();
  }
  if (env.model.record(shared).state != DirState::S) env.fail("setup: block is " + env.model.record(shared).str());
  Addr owned = env.address(121, 0x62, 3);
  env.caches[60]->store(owned);
  env.drain();
  if (env.model.record(owned).owner != 60) env.fail("setup: block is " + env.model.record(owned).str());

  // Let every snoop credit of the setup return
  env.run(2 * kSlowCredits);

  EarlyAnswers answers(env);
  std::set<int> snooped;
  int getm_tracker = -1;
  int forward_tracker = -1;
  int forward_gen = -1;
  bool started = false;

  // Once the credits run out, answer for the sharers still waiting and start a GetS whose forward must wait too
  answers.on_snoop = [&](const Message& msg) {
    if (msg.opcode == OP_INV && msg.addr == shared) {
      snooped.insert(msg.dst);
      getm_tracker = msg.tracker;
      if (started || snooped.size() < static_cast<size_t>(kSnoopCredits)) return;
      started = true;
      for (int core = 10; core < 10 + kSharers; ++core) {
        if (!snooped.count(core)) answers.send(OP_INVACK, core, msg.tracker, msg.gen, shared, msg.mask);
      }
      env.caches[70]->load(owned);
    }
    if (msg.opcode == OP_FWDGETS && msg.addr == owned && (msg.tracker != forward_tracker || msg.gen != forward_gen)) {
      env.fail("the forward took tracker " + std::to_string(msg.tracker) + " generation " + std::to_string(msg.gen) +
               ", not the lowest free tracker " + std::to_string(forward_tracker) + " generation " +
               std::to_string(forward_gen));
    }
  };

  // The GetS takes the lowest free tracker, which its decision makes active before the forward can leave
  auto decided = env.decision_hook;
  env.decision_hook = [&](const Decision& d) {
    if (decided) decided(d);
    if (d.opcode != OP_GETS || d.addr != owned || d.parked || forward_tracker >= 0) return;
    forward_tracker = getm_tracker == 0 ? 1 : 0;

    // A tracker not used since reset carries generation 1 at its first use
    int last = env.model.last_generation(forward_tracker);
    forward_gen = ((last < 0 ? 0 : last) + 1) & 0xff;
    answers.send(OP_FWDACK, 60, forward_tracker, forward_gen, owned, 0);
    answers.send(OP_FWDDATA, 60, forward_tracker, forward_gen, owned, 0);
  };

  env.caches[90]->store(shared);
  env.drain();
  env.decision_hook = decided;
  answers.check(kSharers - kSnoopCredits + 2);
  expect_state(env, 90, shared, LineState::M, "writer after the early InvAcks");
  expect_state(env, 70, owned, LineState::S, "reader after the early forward answers");
  expect_state(env, 60, owned, LineState::S, "owner after the forward");
  return finish_race(env, Covers(), what);
}

// Answers that response in takes before their snoop leaves, while a Write of earlier data waits at the LLC port.
// The specification lets the slice screen them only after that Write, which is after their snoop has left, and
// still requires them to be judged by the cycle of their last flit.
class HeldAnswers {
 public:
  explicit HeldAnswers(Env& env) : env_(env), stall_bound_(env.knobs.llc_stall_bound) {
    env.watch_snoops([this](const Message& msg) { snoop(msg); });
    env.watch_responses([this](const Message& msg, bool accepted) { response(msg, accepted); });
  }

  // Send one answer from core for a tracker, generation and address. For a region victim, block names the bit of
  // the BackInv that it answers, else -1.
  void send(int opcode, int core, int tracker, int gen, Addr addr, uint16_t mask, int block) {
    Held held;
    held.msg.opcode = opcode;
    held.msg.src = core;
    held.msg.dst = env_.knobs.home_id;
    held.msg.tracker = tracker;
    held.msg.gen = gen;
    held.msg.addr = addr;
    held.msg.mask = mask;
    held.msg.data_sent = opcode == OP_FWDACK;
    held.msg.has_data = opcode == OP_FWDDATA || opcode == OP_WBDATA;
    held.msg.data.fill(0x5a5a5a5a5a5a5a5aull);
    held.block = block;
    std::printf("  cycle %llu: early %s from core %d for tracker %d generation %d, address %s\n",
                (unsigned long long)env_.cycle(), opcode_name(opcode), core, tracker, gen, hex(addr).c_str());
    env_.mesh.send(Channel::ResponseIn, held.msg, 1);
    held_.push_back(held);
  }

  // Stop the LLC port, so that a Write waits there and everything behind its data waits at response in
  void stall_llc() {
    env_.knobs.llc_ready_rate = 0.0;
    stall_bound_ = env_.knobs.llc_stall_bound;
    env_.knobs.llc_stall_bound = -1;
    std::printf("  cycle %llu: LLC port stopped\n", (unsigned long long)env_.cycle());
  }
  void release_llc() {
    env_.knobs.llc_ready_rate = 1.0;
    env_.knobs.llc_stall_bound = stall_bound_;
    released_ = env_.cycle();
    std::printf("  cycle %llu: LLC port released\n", (unsigned long long)env_.cycle());
  }

  // Data accepted on response in whose Write the stopped port holds
  uint64_t stalled_data = 0;
  std::function<void(const Message&)> on_snoop;
  std::function<void(const Message&, bool)> on_response;

  // Every answer must have arrived behind the held data and before its snoop, the snoop must have left before the
  // port was released, and the model must have rejected it
  bool check(const char* what) {
    bool reached = true;
    for (const Held& held : held_) {
      std::printf("  %s from core %d: last flit in cycle %llu, its snoop in cycle %llu, data held since cycle %llu, "
                  "port released in cycle %llu, %s by the model\n",
                  opcode_name(held.msg.opcode), held.msg.src, (unsigned long long)held.arrived,
                  (unsigned long long)held.snoop, (unsigned long long)stalled_data, (unsigned long long)released_,
                  held.accepted ? "accepted" : "rejected");
      // A port released in the cycle of the snoop transfers its Write in the next cycle at the earliest
      bool ordered = stalled_data && held.arrived > stalled_data && held.snoop > held.arrived && released_ >= held.snoop;
      if (!held.arrived || !ordered) reached = false;
      if (held.arrived && held.accepted) env_.fail(std::string(what) + ": the model accepted " + held.msg.str());
    }
    if (!reached) env_.fail(std::string(what) + ": not every answer was held at response in across its snoop");
    return reached;
  }

  size_t count() const { return held_.size(); }

  // The answer that response in took first, which the log keeps
  const Message* first() const {
    const Held* found = nullptr;
    for (const Held& held : held_) {
      if (held.arrived && (!found || held.arrived < found->arrived || (held.arrived == found->arrived && held.order < found->order))) {
        found = &held;
      }
    }
    return found ? &found->msg : nullptr;
  }

 private:
  struct Held {
    Message msg;
    int block = -1;
    uint64_t arrived = 0;
    uint64_t order = 0;
    uint64_t snoop = 0;
    bool accepted = false;
  };

  void snoop(const Message& msg) {
    for (Held& held : held_) {
      if (held.snoop || msg.tracker != held.msg.tracker || msg.gen != held.msg.gen || msg.dst != held.msg.src) continue;
      if (held.block >= 0 && !((msg.mask >> held.block) & 1)) continue;
      held.snoop = env_.cycle();
    }
    if (on_snoop) on_snoop(msg);
  }

  void response(const Message& msg, bool accepted) {
    for (Held& held : held_) {
      const Message& sent = held.msg;
      if (held.arrived || sent.opcode != msg.opcode || sent.src != msg.src || sent.tracker != msg.tracker ||
          sent.gen != msg.gen || sent.addr != msg.addr || sent.mask != msg.mask) {
        continue;
      }
      held.arrived = env_.cycle();
      held.order = ++arrivals_;
      held.accepted = accepted;
      break;
    }
    if (on_response) on_response(msg, accepted);
  }

  Env& env_;
  std::vector<Held> held_;
  uint64_t released_ = 0;
  int stall_bound_;
  uint64_t arrivals_ = 0;
};

// Clear the error log and the interrupt status, in the slice and in the model
void clear_log(Env& env) {
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  env.write_reg(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK);
  env.model.clear_error_log();
  env.model.clear_irq_status(BZD_IRQ_ALL_MASK);
}

// Each held answer is rejected as not expected: the counter, the first record and the interrupt, read over APB
void expect_rejected(Env& env, uint32_t rejected_before, const HeldAnswers& answers, const char* what) {
  uint32_t rejected = env.read_reg(BZD_CNT_REJECT_OFFSET) - rejected_before;
  uint32_t info = env.read_reg(BZD_ERR_INFO_OFFSET);
  uint64_t addr = env.read_reg(BZD_ERR_ADDR_LO_OFFSET) |
                  (uint64_t{env.read_reg(BZD_ERR_ADDR_HI_OFFSET) & BZD_ERR_ADDR_HI_MASK} << 32);
  uint32_t count = env.read_reg(BZD_ERR_COUNT_OFFSET);
  uint32_t status = env.read_reg(BZD_IRQ_STATUS_OFFSET);
  int type = static_cast<int>((info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  int source = static_cast<int>((info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT);
  uint32_t expected = static_cast<uint32_t>(answers.count());
  const Message* first = answers.first();
  std::printf("  CNT_REJECT +%u, ERR_INFO %s (type %d, source %d), address %s, ERR_COUNT %u, IRQ_STATUS %s, irq %d; "
              "expected +%u, type %d, source %d, address %s\n",
              rejected, hex(info).c_str(), type, source, hex(addr).c_str(), count, hex(status).c_str(), env.irq(),
              expected, BZD_ELOG_ACK, first ? first->src : -1, first ? hex(first->addr).c_str() : "none");
  if (rejected != expected) {
    env.fail(std::string(what) + ": CNT_REJECT rose by " + std::to_string(rejected) + ", expected " +
             std::to_string(expected));
  }
  bool record = first && (info & BZD_ERR_INFO_VALID_MASK) && type == static_cast<int>(BZD_ELOG_ACK) &&
                source == first->src && addr == first->addr &&
                !(info & (BZD_ERR_INFO_WAY_MASK | BZD_ERR_INFO_REGION_MASK | kErrInfoZeroBits));
  if (!record) env.fail(std::string(what) + ": the log does not hold the first held answer as type 6");
  if (count != expected) {
    env.fail(std::string(what) + ": ERR_COUNT " + std::to_string(count) + ", expected " + std::to_string(expected));
  }
  if (!(status & BZD_IRQ_REJECTED_MASK) || !env.irq()) {
    env.fail(std::string(what) + ": the rejected class is not raised in IRQ_STATUS and irq");
  }
}

// Request trackers: InvAcks to a GetM's Invs, or FwdData and FwdAck to a forward, each taken by response in before
// its snoop leaves and held there behind a FwdData whose Write waits at the LLC port. Response in holds only a few
// messages behind a waiting Write, so each run sends one pair.
bool held_request_answers(uint64_t seed, bool forward) {
  const char* what = forward ? "FwdData and FwdAck held at response in across their FwdGetS"
                             : "InvAcks held at response in across their Invs";
  std::printf("-- %s\n", what);
  Knobs knobs = race_knobs();
  knobs.credit_delay = kSlowCredits;
  Env env(knobs, seed, "held_answers");
  if (!start_race(env)) return false;

  // Share one block among nine cores, and give two more blocks to cores 60 and 61 in M
  const int first_sharer = 10;
  const int sharers = kSnoopCredits + 1;
  Addr shared = env.address(160, 0x71, 1);
  for (int core = first_sharer; core < first_sharer + sharers; ++core) {
    env.caches[core]->load(shared);
    env.drain();
  }
  if (env.model.record(shared).state != DirState::S) env.fail("setup: block is " + env.model.record(shared).str());
  Addr owned = env.address(161, 0x72, 3);
  env.caches[60]->store(owned);
  Addr stalled = env.address(162, 0x73, 2);
  env.caches[61]->store(stalled);
  env.drain();
  env.run(2 * kSlowCredits);
  clear_log(env);
  uint32_t rejected_before = env.read_reg(BZD_CNT_REJECT_OFFSET);

  // A forward to dirty core 61 brings FwdData, whose Write the port, stopped when the forward leaves, holds. The
  // reader's CompAck comes late to leave room at response in.
  HeldAnswers answers(env);
  int stall_tracker = -1;
  answers.on_snoop = [&](const Message& msg) {
    if (msg.opcode != OP_FWDGETS || msg.addr != stalled) return;
    stall_tracker = msg.tracker;
    answers.stall_llc();
    env.knobs.extra_to_home[71] = kLateCompAck;
  };
  answers.on_response = [&](const Message& msg, bool accepted) {
    if (msg.opcode == OP_FWDDATA && msg.addr == stalled && accepted && !answers.stalled_data) {
      answers.stalled_data = env.cycle();
    }
  };
  env.caches[71]->load(stalled);
  env.run_until([&] { return answers.stalled_data != 0; }, 400, "FwdData of the stopped Write");

  // Hold the snooped sharers' own InvAcks back, so the early answers reach response in ahead of them
  for (int core = first_sharer; core < first_sharer + sharers; ++core) env.knobs.extra_to_home[core] = 40;

  // The GetM's Invs use the credits left, and two wait for the credits that return after 150 cycles
  std::set<int> snooped;
  int getm_tracker = -1;
  int getm_gen = -1;
  uint64_t last_inv = 0;
  answers.on_snoop = [&](const Message& msg) {
    if (msg.opcode != OP_INV || msg.addr != shared) return;
    snooped.insert(msg.dst);
    getm_tracker = msg.tracker;
    getm_gen = msg.gen;
    last_inv = env.cycle();
  };
  int forward_tracker = -1;
  int forward_gen = -1;
  env.watch_decisions([&](const Decision& d) {
    if (!forward || d.opcode != OP_GETS || d.addr != owned || d.parked || forward_tracker >= 0) return;

    // The GetS takes the lowest free tracker, and a tracker not used since reset carries generation 1
    for (int tracker = 0; tracker < kTrackers && forward_tracker < 0; ++tracker) {
      if (tracker != stall_tracker && tracker != getm_tracker) forward_tracker = tracker;
    }
    int last = env.model.last_generation(forward_tracker);
    forward_gen = ((last < 0 ? 0 : last) + 1) & 0xff;
    answers.send(OP_FWDDATA, 60, forward_tracker, forward_gen, owned, 0, -1);
    answers.send(OP_FWDACK, 60, forward_tracker, forward_gen, owned, 0, -1);
  });
  env.caches[90]->store(shared);
  env.run_until([&] { return !snooped.empty() && env.cycle() > last_inv + 4; }, 400, "the Invs that have credits");
  std::printf("  %zu of %d Invs left before the credits ran out\n", snooped.size(), sharers);
  for (int core = first_sharer; core < first_sharer + sharers && !forward; ++core) {
    if (!snooped.count(core)) answers.send(OP_INVACK, core, getm_tracker, getm_gen, shared, 0, -1);
  }
  if (forward) env.caches[70]->load(owned);

  // Release the port once every snoop that an early answer names has left
  auto all_left = [&] {
    if (snooped.size() != static_cast<size_t>(sharers)) return false;
    if (!forward) return true;
    if (forward_tracker < 0) return false;
    for (const Message& msg : env.seen_snoops) {
      if (msg.opcode == OP_FWDGETS && msg.addr == owned && msg.tracker == forward_tracker) return true;
    }
    return false;
  };
  env.run_until(all_left, 1000, "the snoops of the early answers");
  env.run(2);
  answers.release_llc();
  for (int core = first_sharer; core < first_sharer + sharers; ++core) env.knobs.extra_to_home[core] = 0;
  env.knobs.extra_to_home[71] = 0;
  if (!forward) env.caches[70]->load(owned);
  env.drain(kHeldDrainLimit);

  answers.check(what);
  expect_rejected(env, rejected_before, answers, what);
  expect_state(env, 90, shared, LineState::M, "writer after the held InvAcks");
  expect_state(env, 70, owned, LineState::S, "reader after the held forward answers");
  expect_state(env, 60, owned, LineState::S, "owner after the forward");
  expect_state(env, 71, stalled, LineState::S, "reader of the held Write");
  expect_memory(env, owned, "block of the held forward answers");
  expect_memory(env, stalled, "block of the held Write");
  return finish_race(env, Covers(), what, kHeldDrainLimit);
}

// Region victim: the owner's WbData and InvAck for a block whose BackInv is still paced, held at response in
// behind the WbData of the block before it
bool held_region_answers(uint64_t seed) {
  const char* what = "owner WbData and InvAck of a region victim held at response in across their BackInv";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "held_region_answers");
  if (!start_race(env)) return false;
  const int pace = 60;
  env.write_reg(BZD_PACE_OFFSET, pace);
  env.model.set_pace(pace);

  int set = 170;
  int owner = 9;
  std::vector<Addr> blocks;
  for (int block = 0; block < 4; ++block) {
    blocks.push_back(env.address(set, 0x68, block));
    env.caches[owner]->store(blocks.back());
  }
  env.drain();
  lock_free_ways(env, set, 40, 0x100);
  clear_log(env);
  uint32_t rejected_before = env.read_reg(BZD_CNT_REJECT_OFFSET);

  // Stop the port at the first BackInv, and answer for another block behind the first block's WbData. The pacing
  // order of the blocks is free, so the port is released when that block's BackInv has left.
  HeldAnswers answers(env);
  int backinvs = 0;
  Message first_backinv;
  Addr target = 0;
  uint64_t target_snoop = 0;
  uint64_t legal_arrived = 0;
  bool legal_accepted = false;
  answers.on_snoop = [&](const Message& msg) {
    if (msg.opcode != OP_BACKINV || msg.dst != owner || group_base(msg.addr) != group_base(blocks[0])) return;
    if (++backinvs == 1) {
      first_backinv = msg;
      target = (msg.mask & block_bit(blocks[0])) ? blocks[1] : blocks[0];
      answers.stall_llc();
    }
    if (backinvs > 1 && (msg.mask & block_bit(target))) {
      target_snoop = env.cycle();
      answers.release_llc();
    }
  };
  answers.on_response = [&](const Message& msg, bool accepted) {
    // The owner's own InvAck for the first block waits behind that block's WbData, across the next BackInv
    if (backinvs && !legal_arrived && msg.opcode == OP_INVACK && msg.src == owner && msg.mask == first_backinv.mask) {
      legal_arrived = env.cycle();
      legal_accepted = accepted;
    }
    if (answers.stalled_data || !backinvs || msg.opcode != OP_WBDATA || msg.src != owner || !accepted ||
        !(first_backinv.mask & block_bit(msg.addr))) {
      return;
    }
    answers.stalled_data = env.cycle();
    int bit = static_cast<int>(target & 15);
    answers.send(OP_WBDATA, owner, first_backinv.tracker, first_backinv.gen, target, 0, bit);
    answers.send(OP_INVACK, owner, first_backinv.tracker, first_backinv.gen, first_backinv.addr, block_bit(target), bit);
  };
  env.caches[90]->load(env.address(set, 0x200, 0), 2);
  env.drain(kHeldDrainLimit);

  std::printf("  %d BackInvs to the owner\n", backinvs);
  if (backinvs != static_cast<int>(blocks.size())) env.fail("expected one BackInv per block of the region victim");
  answers.check(what);
  std::printf("  owner's InvAck for the first block: last flit in cycle %llu, %s by the model, held behind the "
              "data since cycle %llu across the BackInv of another block in cycle %llu\n",
              (unsigned long long)legal_arrived, legal_accepted ? "accepted" : "rejected",
              (unsigned long long)answers.stalled_data, (unsigned long long)target_snoop);
  if (!legal_accepted || legal_arrived <= answers.stalled_data || legal_arrived >= target_snoop) {
    env.fail(std::string(what) + ": the owner's InvAck for the first block was not held across another BackInv and "
             "accepted");
  }
  expect_rejected(env, rejected_before, answers, what);
  for (Addr addr : blocks) {
    expect_state(env, owner, addr, LineState::I, "owner after its region eviction");
    expect_memory(env, addr, "region victim with held answers");
  }
  env.caches[101]->load(target);
  env.drain(kHeldDrainLimit);
  return finish_race(env, Covers(), what, kHeldDrainLimit);
}

// Block victim: an InvAck from the owner after its BackInv has left, but with a zero mask, does not echo the mask
bool zero_mask_invack(uint64_t seed) {
  const char* what = "zero-mask InvAck to a block victim's BackInv";
  std::printf("-- %s\n", what);
  Env env(race_knobs(), seed, "zero_mask_invack");
  if (!start_race(env)) return false;
  int set = 180;
  int owner = 9;
  Addr block = env.address(set, 0x69, 2);
  make_block_owner(env, owner, 8, block);
  lock_free_ways(env, set, 40, 0x100);
  clear_log(env);
  uint32_t rejected_before = env.read_reg(BZD_CNT_REJECT_OFFSET);

  HeldAnswers answers(env);
  int backinvs = 0;
  answers.on_snoop = [&](const Message& msg) {
    if (msg.opcode != OP_BACKINV || msg.dst != owner || msg.addr != block) return;
    if (++backinvs > 1) return;
    answers.send(OP_INVACK, owner, msg.tracker, msg.gen, msg.addr, 0, -1);
  };
  env.caches[90]->load(env.address(set, 0x200, 0), 2);
  env.drain(kHeldDrainLimit);

  std::printf("  %d BackInvs to the owner\n", backinvs);
  if (backinvs != 1) env.fail("expected one BackInv to the owner of the block victim");
  expect_rejected(env, rejected_before, answers, what);
  expect_state(env, owner, block, LineState::I, "owner after its block eviction");
  expect_memory(env, block, "block victim");
  return finish_race(env, Covers(), what, kHeldDrainLimit);
}

}  // namespace

std::vector<RaceTest> answer_tests() {
  return {
      {"early_answers", early_answers},
      {"held_answers",
       [](uint64_t seed) {
         return held_request_answers(seed, false) & held_request_answers(seed, true) & held_region_answers(seed);
       }},
      {"zero_mask_invack", zero_mask_invack},
  };
}

}  // namespace bzd
