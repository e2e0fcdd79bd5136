// Answers that reach the slice before their snoop

#include "bzd_answers.h"

#include <cstdio>
#include <set>
#include <string>
#include <tuple>

namespace bzd {

namespace {

// Cycles before a snoop credit returns, so that every snoop after the eighth waits this long for one
constexpr int kSlowCredits = 150;

// Sharers of the block whose GetM sends more Invs than there are snoop credits
constexpr int kSharers = 12;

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

}  // namespace

std::vector<RaceTest> answer_tests() { return {{"early_answers", early_answers}}; }

}  // namespace bzd
