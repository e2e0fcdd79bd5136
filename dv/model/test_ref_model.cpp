// Reference model directed tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <tuple>
#include <string>
#include <vector>

#include "bzd_ref_model.h"

using namespace bzd;

namespace {

constexpr int kHome = 5;
int g_checks = 0;
int g_errors = 0;

void check(bool ok, const std::string& what) {
  ++g_checks;
  if (!ok) {
    ++g_errors;
    std::printf("  FAILED: %s\n", what.c_str());
  }
}

// One model with the slice's side played by hand
struct Bench {
  RefModel model;
  std::vector<std::string> failures;
  uint64_t cycle = 1000;
  int next_tracker = 0;
  int force_tracker = -1;
  int gens[kTrackers] = {};
  std::map<uint64_t, std::pair<int, int>> txn_binding;
  std::map<Addr, std::pair<int, int>> addr_binding;

  explicit Bench(Mode mode = Mode{}) : model(kHome, mode) {
    model.on_failure([this](const std::string& text) { failures.push_back(text); });
  }

  Addr addr(int set, uint32_t upper, int rbi = 0) const {
    return make_address(upper, set, kHome, rbi, model.mode().rlog, false);
  }

  Message request(int opcode, int src, Addr a, int txn) {
    Message msg;
    msg.opcode = opcode;
    msg.src = src;
    msg.dst = kHome;
    msg.txn = txn;
    msg.addr = a;
    if (opcode == OP_PUTM) {
      msg.has_data = true;
      for (int word = 0; word < kBlockWords; ++word) msg.data[word] = (a << 8) + static_cast<uint64_t>(word) + 0x77;
    }
    return msg;
  }

  Decision decision(const Message& msg, int hit) const {
    Decision d;
    d.opcode = msg.opcode;
    d.src = msg.src;
    d.txn = msg.txn;
    d.addr = msg.addr;
    d.set = map_address(msg.addr, model.mode().rlog, false).set;
    d.hit = hit;
    return d;
  }

  // Accept a request and decide it at once
  Message issue(int opcode, int src, Addr a, int txn, int hit, bool stale = false, bool demotion = false) {
    Message msg = request(opcode, src, a, txn);
    model.request(cycle++, msg);
    Decision d = decision(msg, hit);
    d.stale = stale;
    d.demotion = demotion;
    model.decide(cycle++, d);
    return msg;
  }

  // Tracker of a transaction, allocated on its first message with the next generation
  std::pair<int, int> binding(const Expected& exp) {
    auto it = txn_binding.find(exp.txn_id);
    if (it != txn_binding.end()) return it->second;
    int tracker = force_tracker >= 0 ? force_tracker : next_tracker++ % kTrackers;
    std::pair<int, int> tg{tracker, gens[tracker]};
    gens[tracker] = (gens[tracker] + 1) & 0xff;
    txn_binding[exp.txn_id] = tg;
    return tg;
  }

  struct Sent {
    std::vector<Message> snoops;
    std::vector<Message> responses;
    std::vector<LlcCommand> llc;
  };

  // Play the slice sending every expectation of the model
  Sent send_all() {
    Sent sent;
    for (const auto& exp : model.expectations(Port::Snoop)) {
      Message msg = exp.msg;
      std::tie(msg.tracker, msg.gen) = binding(exp);
      addr_binding[msg.addr] = {msg.tracker, msg.gen};
      model.snoop_out(cycle++, msg);
      sent.snoops.push_back(msg);
    }
    for (const auto& exp : model.expectations(Port::Response)) {
      Message msg = exp.msg;
      if (msg.opcode == OP_GRANTM) {
        std::tie(msg.tracker, msg.gen) = binding(exp);
        addr_binding[msg.addr] = {msg.tracker, msg.gen};
      }
      model.response_out(cycle++, msg);
      sent.responses.push_back(msg);
    }
    for (const auto& exp : model.expectations(Port::Llc)) {
      LlcCommand cmd = exp.cmd;
      if (cmd.op == LLC_READSEND) {
        std::tie(cmd.tracker, cmd.gen) = binding(exp);
        addr_binding[cmd.addr] = {cmd.tracker, cmd.gen};
      }
      model.llc_request(cycle++, cmd);
      sent.llc.push_back(cmd);
    }
    return sent;
  }

  Message ack_raw(int opcode, int src, int tracker, int gen, Addr a, uint16_t mask = 0, bool data_sent = false) {
    Message msg;
    msg.opcode = opcode;
    msg.src = src;
    msg.dst = kHome;
    msg.tracker = tracker;
    msg.gen = gen;
    msg.addr = a;
    msg.mask = mask;
    msg.data_sent = data_sent;
    model.response(cycle++, msg);
    return msg;
  }

  Message ack(int opcode, int src, Addr a, uint16_t mask = 0, bool data_sent = false) {
    auto tg = addr_binding[a];
    return ack_raw(opcode, src, tg.first, tg.second, a, mask, data_sent);
  }

  // Answer every snoop that was sent, owners sending their data
  void answer(const Sent& sent) {
    for (const auto& msg : sent.snoops) {
      int opcode = msg.opcode == OP_FWDGETS || msg.opcode == OP_FWDGETM ? OP_FWDACK : OP_INVACK;
      ack(opcode, msg.dst, msg.addr, msg.mask, true);
    }
  }

  // Run a request to completion
  void serve(int opcode, int src, Addr a, int txn, int hit, bool stale = false, bool demotion = false) {
    issue(opcode, src, a, txn, hit, stale, demotion);
    answer(send_all());
    send_all();
    if (opcode != OP_PUTS && opcode != OP_PUTE && opcode != OP_PUTM) ack(OP_COMPACK, src, a);
  }

  size_t count(Port port) const { return model.expectations(port).size(); }
  bool outstanding_expectations_zero() const { return model.outstanding_expectations() == 0; }

  LlcCommand read_send_like(Addr a, int core) const {
    LlcCommand cmd;
    cmd.op = LLC_READSEND;
    cmd.addr = a;
    cmd.core = core;
    cmd.grant = GRANT_M;
    return cmd;
  }
};

bool has_llc(const std::vector<LlcCommand>& cmds, int op, Addr a, int core, int grant) {
  for (const auto& cmd : cmds) {
    if (cmd.op == op && cmd.addr == a && (op != LLC_READSEND || (cmd.core == core && cmd.grant == grant))) return true;
  }
  return false;
}

bool has_msg(const std::vector<Message>& msgs, int opcode, int dst, Addr a) {
  for (const auto& msg : msgs) {
    if (msg.opcode == opcode && msg.dst == dst && msg.addr == a) return true;
  }
  return false;
}

std::string state(const Bench& bench, Addr a) { return bench.model.record(a).str(); }

// Bring block a to private to the owner, from I or by extension
void own(Bench& bench, int owner, Addr a, int txn) { bench.serve(OP_GETM, owner, a, txn, HIT_NONE); }

// Add a sharer, demoting or forwarding as the state requires
void share(Bench& bench, int core, Addr a, int txn) {
  DirState found = bench.model.record(a).state;
  int hit = found == DirState::R ? HIT_REGION : found == DirState::I ? HIT_NONE : HIT_BLOCK;
  bench.serve(OP_GETS, core, a, txn, hit, false, found == DirState::R);
}

void finish(const char* name, Bench& bench) {
  check(bench.model.quiet(), std::string(name) + ": model not quiet");
  for (const auto& text : bench.failures) check(false, std::string(name) + ": model reported " + text);
  for (const auto& text : bench.model.leftovers()) check(false, std::string(name) + ": " + text);
  std::printf("%-44s %s\n", name, bench.failures.empty() ? "ok" : "errors");
}

// GetS

void gets_on_invalid() {
  Bench bench;
  Addr a = bench.addr(3, 0x111, 2);
  bench.issue(OP_GETS, 9, a, 1, HIT_NONE);
  auto sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 9, GRANT_E), "GetS on I sends ReadSend E");
  check(state(bench, a) == "R{9}", "GetS on I tracks the block as private in a region entry, got " + state(bench, a));
  check(bench.model.active_transactions() == 1, "GetS keeps its tracker until CompAck");
  check(bench.model.block_locked(a), "block locked until CompAck");
  bench.ack(OP_COMPACK, 9, a);
  check(bench.model.set_occupancy(3) == 1, "one entry in the set");
  finish("GetS on I", bench);
}

void gets_on_invalid_plain() {
  Mode mode;
  mode.rlog = 0;
  Bench bench(mode);
  Addr a = bench.addr(7, 0x5);
  bench.issue(OP_GETS, 3, a, 1, HIT_NONE);
  auto sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 3, GRANT_E), "plain sparse GetS on I sends ReadSend E");
  check(state(bench, a) == "EM{3}", "plain sparse mode makes a block entry EM, got " + state(bench, a));
  bench.ack(OP_COMPACK, 3, a);
  finish("GetS on I, plain sparse", bench);
}

void gets_on_shared() {
  Bench bench;
  Addr a = bench.addr(3, 0x111, 2);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  check(state(bench, a) == "S{1,2}", "sharers after the forward, got " + state(bench, a));
  bench.issue(OP_GETS, 3, a, 1, HIT_BLOCK);
  auto sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 3, GRANT_S), "GetS on S sends ReadSend S");
  check(sent.snoops.empty(), "GetS on S sends no snoop");
  check(state(bench, a) == "S{1,2,3}", "GetS on S adds the sharer, got " + state(bench, a));
  bench.ack(OP_COMPACK, 3, a);
  bench.issue(OP_GETS, 3, a, 2, HIT_BLOCK);
  sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 3, GRANT_S), "GetS from a sharer is served with ReadSend S");
  check(state(bench, a) == "S{1,2,3}", "GetS from a sharer leaves the sharers");
  bench.ack(OP_COMPACK, 3, a);
  check(bench.model.counter(CNT_STALE) == 0, "GetS from a sharer is not stale");
  finish("GetS on S", bench);
}

void gets_on_owned_block(bool data_sent) {
  Mode mode;
  mode.rlog = 0;
  Bench bench(mode);
  Addr a = bench.addr(9, 0x33);
  own(bench, 4, a, 1);
  bench.issue(OP_GETS, 6, a, 7, HIT_BLOCK);
  auto sent = bench.send_all();
  check(sent.snoops.size() == 1 && sent.snoops[0].opcode == OP_FWDGETS && sent.snoops[0].dst == 4 &&
            sent.snoops[0].requester == 6 && sent.snoops[0].txn == 7,
        "GetS on EM{o} sends FwdGetS to o naming the requester");
  check(sent.llc.empty(), "GetS on EM{o} sends no ReadSend before the FwdAck");
  check(state(bench, a) == "S{4,6}", "GetS on EM{o} gives S{o,r}, got " + state(bench, a));
  bench.ack(OP_FWDACK, 4, a, 0, data_sent);
  auto follow = bench.model.expectations(Port::Llc);
  if (data_sent) {
    check(follow.empty(), "FwdAck with data sends nothing more");
  } else {
    check(follow.size() == 1 && follow[0].cmd.op == LLC_READSEND && follow[0].cmd.grant == GRANT_S &&
              follow[0].cmd.core == 6,
          "FwdAck without data sends ReadSend S to the requester");
    bench.send_all();
  }
  bench.ack(OP_COMPACK, 6, a);
  finish(data_sent ? "GetS on EM{o}, owner sends data" : "GetS on EM{o}, owner has no data", bench);
}

void gets_on_region_bit() {
  Bench bench;
  Addr a = bench.addr(3, 0x42, 1);
  Addr other = bench.addr(3, 0x42, 5);
  own(bench, 8, a, 1);
  own(bench, 8, other, 2);
  check(state(bench, other) == "R{8}", "second block extends the region entry");
  check(bench.model.set_occupancy(3) == 1, "extension uses no new way");
  bench.issue(OP_GETS, 12, a, 3, HIT_REGION, false, true);
  auto sent = bench.send_all();
  check(has_msg(sent.snoops, OP_FWDGETS, 8, a), "GetS on R{o} sends FwdGetS to o");
  check(state(bench, a) == "S{8,12}", "GetS on R{o} demotes to S{o,r}, got " + state(bench, a));
  check(state(bench, other) == "R{8}", "the rest of the region stays with its owner");
  check(bench.model.set_occupancy(3) == 2, "demotion takes a block entry");
  check(bench.model.counter(CNT_DEMOTE) == 1, "demotion counted");
  check(bench.model.counter(CNT_REGION) == 1, "region hit counted");
  bench.ack(OP_COMPACK, 12, a);
  bench.ack(OP_FWDACK, 8, a, 0, true);
  finish("GetS on R{o}", bench);
}

void get_from_owner() {
  Bench bench;
  Addr a = bench.addr(3, 0x42, 1);
  own(bench, 8, a, 1);
  bench.issue(OP_GETS, 8, a, 2, HIT_REGION, true);
  auto sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 8, GRANT_E), "GetS from the owner gets ReadSend E");
  bench.ack(OP_COMPACK, 8, a);
  bench.issue(OP_GETM, 8, a, 3, HIT_REGION, true);
  sent = bench.send_all();
  check(has_llc(sent.llc, LLC_READSEND, a, 8, GRANT_M), "GetM from the owner gets ReadSend M");
  bench.ack(OP_COMPACK, 8, a);
  check(state(bench, a) == "R{8}", "Get from the owner leaves the state");
  check(bench.model.counter(CNT_STALE) == 2, "both counted stale");
  check(bench.model.error_log().type == LOG_STALE_OWNER, "logged as type 9");
  check((bench.model.irq_status() >> IRQ_STALE) & 1, "stale class set in IRQ_STATUS");
  finish("GetS and GetM from the owner", bench);
}

// GetM

void getm_on_shared() {
  Bench bench;
  Addr a = bench.addr(5, 0x21, 3);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  share(bench, 3, a, 1);
  bench.issue(OP_GETM, 2, a, 5, HIT_BLOCK);
  auto sent = bench.send_all();
  check(sent.snoops.size() == 2 && has_msg(sent.snoops, OP_INV, 1, a) && has_msg(sent.snoops, OP_INV, 3, a),
        "GetM on S sends Inv to every sharer but the requester");
  check(sent.llc.empty(), "ReadSend M waits for the acknowledgements");
  check(state(bench, a) == "EM{2}", "GetM on S gives EM{r}, got " + state(bench, a));
  bench.ack(OP_INVACK, 1, a);
  check(bench.count(Port::Llc) == 0, "one acknowledgement still missing");
  bench.ack(OP_INVACK, 1, a);
  check(bench.model.counter(CNT_REJECT) == 1, "duplicate InvAck rejected");
  check(bench.model.error_log().type == LOG_ACK, "duplicate logged as type 6");
  bench.ack(OP_INVACK, 4, a);
  check(bench.model.counter(CNT_REJECT) == 2, "InvAck from a core never snooped rejected");
  bench.ack(OP_INVACK, 3, a);
  auto follow = bench.model.expectations(Port::Llc);
  check(follow.size() == 1 && follow[0].cmd.grant == GRANT_M && follow[0].cmd.core == 2,
        "last InvAck releases ReadSend M");
  bench.send_all();
  bench.ack(OP_COMPACK, 2, a);
  finish("GetM on S", bench);
}

void getm_on_owned_block() {
  Bench bench;
  Addr a = bench.addr(5, 0x21, 3);
  Addr b = bench.addr(5, 0x21, 4);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  bench.serve(OP_GETM, 1, a, 4, HIT_BLOCK);
  check(state(bench, a) == "EM{1}", "block entry EM{1}, got " + state(bench, a));
  int before = bench.model.set_occupancy(5);
  bench.issue(OP_GETM, 7, a, 9, HIT_BLOCK);
  auto sent = bench.send_all();
  check(has_msg(sent.snoops, OP_FWDGETM, 1, a), "GetM on EM{o} sends FwdGetM to o");
  check(state(bench, a) == "R{7}", "GetM on EM{o} tracks the block as private to r, got " + state(bench, a));
  check(bench.model.set_occupancy(5) == before, "the owner's way is reused");
  bench.ack(OP_FWDACK, 1, a, 0, false);
  auto follow = bench.model.expectations(Port::Llc);
  check(follow.size() == 1 && follow[0].cmd.grant == GRANT_M, "FwdAck without data gives ReadSend M");
  bench.send_all();
  bench.ack(OP_COMPACK, 7, a);
  bench.serve(OP_GETM, 7, b, 1, HIT_NONE);
  check(state(bench, b) == "R{7}" && bench.model.set_occupancy(5) == before, "same-owner extension");
  finish("GetM on EM{o}", bench);
}

void getm_on_region_bit() {
  Bench bench;
  Addr a = bench.addr(5, 0x99, 0);
  Addr b = bench.addr(5, 0x99, 1);
  own(bench, 1, a, 1);
  own(bench, 1, b, 2);
  bench.issue(OP_GETM, 2, a, 3, HIT_REGION);
  auto sent = bench.send_all();
  check(has_msg(sent.snoops, OP_FWDGETM, 1, a), "GetM on R{o} sends FwdGetM");
  check(state(bench, a) == "R{2}", "GetM on R{o} gives the block to r's region entry, got " + state(bench, a));
  check(state(bench, b) == "R{1}", "o keeps the rest of the region");
  check(bench.model.counter(CNT_DEMOTE) == 0, "GetM is no demotion");
  bench.ack(OP_COMPACK, 2, a);
  check(bench.model.active_transactions() == 1, "tracker waits for the FwdAck after an early CompAck");
  bench.ack(OP_FWDACK, 1, a, 0, true);
  check(bench.model.cover(COV_COMPACK_FIRST) == 1, "CompAck-first cover point");
  finish("GetM on R{o}, CompAck first", bench);
}

// Upgrade

void upgrade_cases() {
  Bench bench;
  Addr a = bench.addr(6, 0x7, 2);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  bench.issue(OP_UPGRADE, 2, a, 3, HIT_BLOCK);
  auto sent = bench.send_all();
  check(has_msg(sent.snoops, OP_INV, 1, a) && sent.responses.empty(), "Upgrade sends Inv first");
  bench.ack(OP_INVACK, 1, a);
  auto follow = bench.model.expectations(Port::Response);
  check(follow.size() == 1 && follow[0].msg.opcode == OP_GRANTM && follow[0].msg.dst == 2, "then GrantM");
  sent = bench.send_all();
  check(sent.responses.size() == 1 && sent.responses[0].grant == GRANT_M, "GrantM carries grant M");
  bench.ack(OP_COMPACK, 2, a);
  check(state(bench, a) == "EM{2}", "Upgrade gives EM{r}, got " + state(bench, a));

  // Upgrade from a core that is no longer a sharer
  bench.issue(OP_UPGRADE, 1, a, 4, HIT_BLOCK, true);
  sent = bench.send_all();
  check(has_msg(sent.snoops, OP_FWDGETM, 2, a), "stale Upgrade is served as GetM");
  bench.ack(OP_FWDACK, 2, a, 0, true);
  bench.ack(OP_COMPACK, 1, a);
  check(bench.model.counter(CNT_STALE) == 1 && bench.model.error_log().type == LOG_STALE_UPGRADE,
        "stale Upgrade counted as type 8");
  check(state(bench, a) == "R{1}", "stale Upgrade ends as GetM, got " + state(bench, a));
  finish("Upgrade", bench);
}

void upgrade_sole_sharer() {
  Mode mode;
  mode.rlog = 0;
  Bench bench(mode);
  Addr a = bench.addr(6, 0x7);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  bench.serve(OP_PUTS, 1, a, 2, HIT_BLOCK);
  check(state(bench, a) == "S{2}", "PutS removes the sharer, got " + state(bench, a));
  bench.issue(OP_UPGRADE, 2, a, 3, HIT_BLOCK);
  check(bench.count(Port::Response) == 1, "Upgrade with no other sharer gets GrantM at once");
  bench.send_all();
  bench.ack(OP_COMPACK, 2, a);
  finish("Upgrade from the only sharer", bench);
}

// Puts

void put_cases() {
  Bench bench;
  Addr a = bench.addr(4, 0x50, 0);
  Addr b = bench.addr(4, 0x50, 1);
  own(bench, 3, a, 1);
  own(bench, 3, b, 2);
  Message putm = bench.issue(OP_PUTM, 3, a, 3, HIT_REGION);
  auto sent = bench.send_all();
  check(has_llc(sent.llc, LLC_WRITE, a, 0, 0) && sent.llc[0].data == putm.data, "PutM writes its data to the LLC");
  check(has_msg(sent.responses, OP_PUTACK, 3, a), "PutM gets PutAck");
  check(state(bench, a) == "I" && state(bench, b) == "R{3}", "PutM clears the region bit");
  bench.issue(OP_PUTE, 3, b, 4, HIT_REGION);
  sent = bench.send_all();
  check(sent.llc.empty() && has_msg(sent.responses, OP_PUTACK, 3, b), "PutE gets PutAck only");
  check(bench.model.set_occupancy(4) == 0, "the empty region entry is freed");
  check(bench.model.counter(CNT_STALE) == 0, "matching Puts are not stale");

  // Puts that do not match
  own(bench, 3, a, 5);
  share(bench, 4, a, 1);
  check(state(bench, a) == "S{3,4}", "shared by 3 and 4");
  bench.issue(OP_PUTM, 4, a, 6, HIT_BLOCK, true);
  sent = bench.send_all();
  check(sent.llc.empty() && has_msg(sent.responses, OP_PUTACK, 4, a), "PutM from a sharer is acknowledged, data dropped");
  bench.issue(OP_PUTE, 3, a, 7, HIT_BLOCK, true);
  bench.send_all();
  bench.issue(OP_PUTS, 9, a, 8, HIT_BLOCK, true);
  bench.send_all();
  check(state(bench, a) == "S{3,4}", "non-matching Puts change nothing, got " + state(bench, a));
  check(bench.model.counter(CNT_STALE) == 3, "three stale Puts");
  check(bench.model.error_log().type == LOG_STALE_PUT && bench.model.error_log().source == 4,
        "first stale Put logged as type 7 with its source");
  bench.issue(OP_PUTS, 4, a, 9, HIT_BLOCK);
  bench.issue(OP_PUTS, 3, a, 10, HIT_BLOCK);
  bench.send_all();
  check(state(bench, a) == "I" && bench.model.set_occupancy(4) == 0, "last PutS frees the entry");
  finish("Puts", bench);
}

// Evictions and folds

void region_victim() {
  Bench bench;
  int set = 11;
  for (int way = 0; way < kWays; ++way) own(bench, way, bench.addr(set, 0x100 + way, 0), 1);
  own(bench, 0, bench.addr(set, 0x100, 3), 2);
  check(bench.model.set_occupancy(set) == kWays, "set full");
  Addr a = bench.addr(set, 0x300, 0);
  Message msg = bench.request(OP_GETS, 40, a, 1);
  bench.model.request(bench.cycle++, msg);
  Decision d = bench.decision(msg, HIT_NONE);
  d.evict = true;
  d.victim_region = true;
  d.victim_addr = bench.addr(set, 0x100, 0);
  d.victim_owner = 0;
  d.victim_mask = static_cast<uint16_t>(0x9 << (d.victim_addr & 15));
  bench.model.decide(bench.cycle++, d);
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 2, "one BackInv per present block");
  check(snoops.size() == 2 && snoops[0].msg.addr == d.victim_addr && snoops[1].msg.addr == d.victim_addr,
        "BackInvs name the region's first block");
  check(bench.model.counter(CNT_DIRINV) == 2, "both counted as directory-induced");
  check(state(bench, d.victim_addr) == "I", "the victim leaves the directory at the decision");
  check(bench.model.block_locked(bench.addr(set, 0x100, 7)), "the whole region is locked");

  // Paced BackInvs, the second one too early
  int tracker = 30;
  Message first = snoops[0].msg;
  first.tracker = tracker;
  bench.model.snoop_out(bench.cycle, first);
  Message second = snoops[1].msg;
  second.tracker = tracker;
  bench.model.snoop_out(bench.cycle + 3, second);
  check(bench.failures.size() == 1 && bench.failures[0].find("PACE") != std::string::npos,
        "BackInvs closer than PACE are caught");
  bench.failures.clear();
  bench.cycle += 4;
  auto rest = bench.send_all();
  check(has_llc(rest.llc, LLC_READSEND, a, 40, GRANT_E), "the request itself is served");
  bench.ack(OP_COMPACK, 40, a);
  BlockData dirty{};
  dirty[0] = 0xd1;
  Message wb;
  wb.opcode = OP_WBDATA;
  wb.src = 0;
  wb.tracker = tracker;
  wb.addr = bench.addr(set, 0x100, 3);
  wb.has_data = true;
  wb.data = dirty;
  bench.model.response(bench.cycle++, wb);
  auto writes = bench.model.expectations(Port::Llc);
  check(writes.size() == 1 && writes[0].cmd.op == LLC_WRITE && writes[0].cmd.data == dirty, "WbData becomes a Write");
  bench.send_all();
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, first.mask);
  check(bench.model.block_locked(d.victim_addr), "region stays locked until the last block");
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, second.mask);
  check(!bench.model.block_locked(d.victim_addr), "lock released after the last InvAck");
  finish("region victim with paced BackInvs", bench);
}

// Core 1 holds a region entry and a block entry EM{1} in the same region of a full set
Addr foldable_set(Bench& bench, int set) {
  Addr base = bench.addr(set, 0x200, 0);
  Addr blk = bench.addr(set, 0x200, 2);
  own(bench, 1, base, 1);
  share(bench, 2, blk, 1);
  share(bench, 3, blk, 1);
  check(state(bench, blk) == "S{2,3}", "block entry S{2,3}, got " + state(bench, blk));
  bench.serve(OP_GETM, 1, blk, 2, HIT_BLOCK);
  check(state(bench, blk) == "EM{1}", "block entry EM{1}, got " + state(bench, blk));
  for (int way = bench.model.set_occupancy(set); way < kWays; ++way) {
    own(bench, 20 + way, bench.addr(set, 0x400 + way, 0), 1);
  }
  check(bench.model.set_occupancy(set) == kWays, "set full");
  return blk;
}

// An owner's InvAck for a block of a region victim whose BackInv has not been sent is rejected
void region_victim_early_ack() {
  Bench bench;
  int set = 12;
  for (int way = 0; way < kWays; ++way) own(bench, way, bench.addr(set, 0x100 + way, 0), 1);
  own(bench, 0, bench.addr(set, 0x100, 3), 2);
  Addr a = bench.addr(set, 0x300, 0);
  Message msg = bench.request(OP_GETS, 40, a, 1);
  bench.model.request(bench.cycle++, msg);
  Decision d = bench.decision(msg, HIT_NONE);
  d.evict = true;
  d.victim_region = true;
  d.victim_addr = bench.addr(set, 0x100, 0);
  d.victim_owner = 0;
  d.victim_mask = static_cast<uint16_t>(0x9 << (d.victim_addr & 15));
  bench.model.decide(bench.cycle++, d);
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 2, "one BackInv per present block");
  if (snoops.size() != 2) return;

  // First BackInv out, then acknowledgements for the block whose BackInv is still to come
  int tracker = 31;
  Message first = snoops[0].msg;
  first.tracker = tracker;
  bench.model.snoop_out(bench.cycle, first);
  bench.cycle += 10;
  Message second = snoops[1].msg;
  second.tracker = tracker;
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, second.mask);
  check(bench.model.counter(CNT_REJECT) == 1, "early InvAck rejected");
  check(bench.model.error_log().type == LOG_ACK && bench.model.error_log().source == 0,
        "early InvAck logged as type 6 with its source");
  check(bench.model.awaits(bench.addr(set, 0x100, 3), 0), "the block of the early InvAck stays pending");
  size_t llc_before = bench.count(Port::Llc);
  bench.ack_raw(OP_WBDATA, 0, tracker, 0, bench.addr(set, 0x100, 3));
  check(bench.model.counter(CNT_REJECT) == 2 && bench.count(Port::Llc) == llc_before,
        "early WbData of the owner rejected and not written");
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, first.mask);
  check(bench.model.block_locked(d.victim_addr), "region stays locked while a BackInv is unsent");

  // An InvAck whose last flit arrives in the cycle of its BackInv is still early
  bench.model.snoop_out(bench.cycle, second);
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, second.mask);
  check(bench.model.counter(CNT_REJECT) == 3, "InvAck in the cycle of its BackInv rejected");
  bench.cycle += 10;
  bench.ack_raw(OP_INVACK, 0, tracker, 0, d.victim_addr, second.mask);
  check(bench.model.counter(CNT_REJECT) == 3, "InvAck after its BackInv accepted");
  check(!bench.model.block_locked(d.victim_addr), "lock released after the last InvAck");
  auto rest = bench.send_all();
  check(has_llc(rest.llc, LLC_READSEND, a, 40, GRANT_E), "the request itself is served");
  bench.ack(OP_COMPACK, 40, a);
  finish("early owner InvAck on a region victim", bench);
}

void fold_victim() {
  Bench bench;
  int set = 12;
  Addr blk = foldable_set(bench, set);
  Addr a = bench.addr(set, 0x500, 0);
  Message msg = bench.request(OP_GETM, 50, a, 1);
  bench.model.request(bench.cycle++, msg);
  Decision d = bench.decision(msg, HIT_NONE);
  d.fold = true;
  d.victim_addr = blk;
  d.victim_owner = 1;
  bench.model.decide(bench.cycle++, d);
  check(bench.count(Port::Snoop) == 0, "a fold sends no message");
  check(state(bench, blk) == "R{1}", "folded block is a region bit again, got " + state(bench, blk));
  check(bench.model.counter(CNT_MERGE) == 1, "fold counted as a merge");
  bench.send_all();
  bench.ack(OP_COMPACK, 50, a);
  finish("fold of a block victim", bench);
}

void evict_instead_of_fold_is_caught() {
  Bench bench;
  int set = 12;
  Addr blk = foldable_set(bench, set);
  Message msg = bench.request(OP_GETS, 50, bench.addr(set, 0x500, 0), 1);
  bench.model.request(bench.cycle++, msg);
  Decision d = bench.decision(msg, HIT_NONE);
  d.evict = true;
  d.victim_addr = blk;
  d.victim_owner = 1;
  bench.model.decide(bench.cycle++, d);
  check(bench.failures.size() == 1 && bench.failures[0].find("folds") != std::string::npos,
        "evicting a foldable victim is caught");
  std::printf("%-44s %s\n", "evict where a fold is due", "ok");
}

void lazy_merge_off_evicts() {
  Mode mode;
  mode.lazy = false;
  Bench bench(mode);
  int set = 12;
  Addr blk = foldable_set(bench, set);
  Addr a = bench.addr(set, 0x500, 0);
  Message msg = bench.request(OP_GETS, 50, a, 1);
  bench.model.request(bench.cycle++, msg);
  Decision d = bench.decision(msg, HIT_NONE);
  d.evict = true;
  d.victim_addr = blk;
  d.victim_owner = 1;
  bench.model.decide(bench.cycle++, d);
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 1 && snoops[0].msg.opcode == OP_BACKINV && snoops[0].msg.dst == 1 &&
            snoops[0].msg.addr == blk && snoops[0].msg.mask == block_bit(blk),
        "with lazy merge off the block victim EM{o} gets one BackInv with its bit");
  check(bench.model.counter(CNT_MERGE) == 0, "no merge");
  bench.send_all();
  bench.ack(OP_INVACK, 1, blk, block_bit(blk));
  bench.ack(OP_COMPACK, 50, a);
  finish("lazy merge off evicts the block victim", bench);
}

// Checks that must fire

void negative_cases() {
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    Message first = bench.request(OP_GETS, 1, a, 1);
    Message second = bench.request(OP_GETS, 2, a, 1);
    bench.model.request(bench.cycle++, first);
    bench.model.request(bench.cycle++, second);
    bench.model.decide(bench.cycle++, bench.decision(second, HIT_NONE));
    check(!bench.failures.empty() && bench.failures[0].find("ahead of the older") != std::string::npos,
          "out-of-order decision for one block is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    own(bench, 1, a, 1);
    Message msg = bench.request(OP_GETM, 2, bench.addr(2, 0x11, 0), 1);
    bench.model.request(bench.cycle++, msg);
    Decision d = bench.decision(msg, HIT_NONE);
    d.evict = true;
    d.victim_region = true;
    d.victim_addr = a;
    d.victim_owner = 1;
    d.victim_mask = block_bit(a);
    bench.model.decide(bench.cycle++, d);
    check(!bench.failures.empty() && bench.failures[0].find("free ways") != std::string::npos,
          "eviction with free ways is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    own(bench, 1, a, 1);
    share(bench, 2, a, 1);
    bench.issue(OP_GETM, 3, a, 2, HIT_BLOCK);
    bench.model.llc_request(bench.cycle++, bench.read_send_like(a, 3));
    check(!bench.failures.empty() && bench.failures[0].find("unexpected LLC") != std::string::npos,
          "ReadSend M before the InvAcks is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    own(bench, 1, a, 1);
    bench.issue(OP_GETS, 2, a, 5, HIT_REGION, false, false);
    check(!bench.failures.empty() && bench.failures[0].find("demotion") != std::string::npos,
          "missing demotion flag is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    Addr b = bench.addr(2, 0x20, 0);
    bench.force_tracker = 9;
    bench.serve(OP_GETS, 1, a, 1, HIT_NONE);
    bench.issue(OP_GETS, 1, b, 2, HIT_NONE);
    LlcCommand cmd = bench.model.expectations(Port::Llc)[0].cmd;
    cmd.tracker = 9;
    cmd.gen = 5;
    bench.model.llc_request(bench.cycle++, cmd);
    check(!bench.failures.empty() && bench.failures[0].find("increment of one") != std::string::npos,
          "a tracker generation that skips is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    own(bench, 1, a, 2);
    bench.issue(OP_PUTM, 1, a, 3, HIT_REGION);
    bench.issue(OP_GETS, 2, a, 1, HIT_NONE);
    auto exp = bench.model.expectations(Port::Llc);
    LlcCommand read = exp[1].cmd;
    read.tracker = 20;
    bench.model.llc_request(bench.cycle++, read);
    check(!bench.failures.empty() && bench.failures[0].find("overtook") != std::string::npos,
          "ReadSend overtaking the Write of the same block is caught");
  }
  {
    Bench bench;
    Addr a = bench.addr(2, 0x10, 0);
    own(bench, 1, a, 2);
    bench.issue(OP_GETM, 2, a, 3, HIT_REGION);
    bench.issue(OP_GETS, 3, a, 1, HIT_REGION);
    check(!bench.failures.empty() && bench.failures[0].find("locked") != std::string::npos,
          "a decision on a locked block is caught");
  }
  std::printf("%-44s %s\n", "checks that must fire", "ok");
}

// Ingress screening

void ingress_cases() {
  Bench bench;
  Message wrong_home = bench.request(OP_GETS, 1, make_address(0x10, 2, kHome + 1, 0, 3, false), 4);
  bench.model.request(bench.cycle++, wrong_home);
  auto err = bench.model.expectations(Port::Response);
  check(err.size() == 1 && err[0].msg.opcode == OP_ERROR && err[0].msg.err_code == ERRC_HOME && err[0].msg.txn == 4,
        "address of another home gets Error (3)");
  bench.send_all();
  Message reserved = bench.request(7, 2, bench.addr(2, 0x10), 5);
  bench.model.request(bench.cycle++, reserved);
  Message wrong_class = bench.request(OP_INVACK, 3, bench.addr(2, 0x10), 6);
  bench.model.request(bench.cycle++, wrong_class);
  err = bench.model.expectations(Port::Response);
  check(err.size() == 2 && err[0].msg.err_code == ERRC_RESERVED && err[1].msg.err_code == ERRC_CLASS,
        "reserved opcode and wrong class get Error (1) and (2)");
  bench.send_all();
  Message out_of_range = bench.request(OP_GETS, 200, bench.addr(2, 0x10), 7);
  bench.model.request(bench.cycle++, out_of_range);
  check(bench.count(Port::Response) == 0, "requester out of range is dropped");
  check(bench.model.counter(CNT_REJECT) == 4, "four rejected messages");
  check(bench.model.error_log().type == LOG_HOME && bench.model.error_log().logged == 4,
        "first error kept, later ones counted");
  check((bench.model.irq_status() & 1) == 1, "rejected class set in IRQ_STATUS");
  finish("ingress screening", bench);
}

// Tracker reuse and generation screening

void generation_screening() {
  Bench bench;
  Addr a = bench.addr(8, 0x10, 0);
  own(bench, 1, a, 1);
  share(bench, 2, a, 1);
  bench.force_tracker = 5;
  bench.issue(OP_GETM, 3, a, 2, HIT_BLOCK);
  bench.send_all();
  auto first_use = bench.addr_binding[a];
  bench.ack(OP_INVACK, 1, a);
  bench.ack(OP_INVACK, 2, a);
  bench.send_all();
  bench.ack(OP_COMPACK, 3, a);
  bench.force_tracker = -1;
  share(bench, 1, a, 2);
  bench.force_tracker = 5;
  bench.issue(OP_GETM, 2, a, 3, HIT_BLOCK);
  bench.send_all();
  auto second_use = bench.addr_binding[a];
  check(second_use.first == 5 && second_use.second == ((first_use.second + 1) & 0xff), "tracker 5 reused");

  // A late duplicate from the previous use of tracker 5
  bench.ack_raw(OP_INVACK, 1, 5, first_use.second, a);
  bench.ack_raw(OP_FWDACK, 1, 5, second_use.second, a);
  check(bench.model.counter(CNT_REJECT) == 2, "acks of an earlier generation or of the wrong kind are rejected");
  check(bench.count(Port::Llc) == 0, "and do not release the follow-up");
  bench.ack(OP_INVACK, 3, a);
  bench.ack(OP_INVACK, 1, a);
  check(bench.count(Port::Llc) == 1, "the right acks do");
  bench.send_all();
  bench.ack(OP_COMPACK, 2, a);
  finish("generation screening", bench);
}

// Mode sequence

// Send one flush snoop as the slice would, with a tracker of its own
Message send_flush_snoop(Bench& bench, const Expected& exp, int tracker, uint64_t at) {
  Message msg = exp.msg;
  msg.tracker = tracker;
  msg.gen = bench.gens[tracker];
  bench.model.snoop_out(at, msg);
  return msg;
}

Decision flush_step(int set, bool region, Addr victim, int owner) {
  Decision d;
  d.set = set;
  d.evict = true;
  d.victim_region = region;
  d.victim_addr = victim;
  d.victim_owner = owner;
  return d;
}

void mode_sequence() {
  Bench bench;
  Addr region_block = bench.addr(5, 0x120, 3);
  Addr shared = bench.addr(9, 0x130, 1);
  Addr owned = bench.addr(2, 0x140, 6);
  own(bench, 1, bench.addr(5, 0x120, 0), 1);
  own(bench, 1, region_block, 2);
  share(bench, 2, shared, 1);
  share(bench, 3, shared, 1);
  own(bench, 4, owned, 1);
  share(bench, 5, owned, 1);
  bench.serve(OP_GETM, 5, owned, 2, HIT_BLOCK);
  check(state(bench, owned) == "EM{5}", "block entry EM{5}, got " + state(bench, owned));

  // A request accepted before the MODE write holds the drain until it retires
  Addr late = bench.addr(40, 0x150, 0);
  Message msg = bench.request(OP_GETS, 7, late, 3);
  bench.model.request(bench.cycle++, msg);
  Mode next;
  next.rlog = 4;
  next.hash = true;
  check(bench.model.mode_write(bench.cycle++, next, false), "MODE write while running is accepted");
  check(bench.model.draining() && !bench.model.flushed(), "the drain runs");
  check(bench.model.pending_mode().rlog == 4 && bench.model.mode().rlog == 3, "the old mode applies until commit");
  bench.model.tick(bench.cycle += 10);
  check(bench.count(Port::Snoop) == 0, "no flush eviction while a request is undecided");
  bench.model.decide(bench.cycle++, bench.decision(msg, HIT_NONE));
  bench.send_all();
  bench.model.tick(bench.cycle += 10);
  check(bench.count(Port::Snoop) == 0, "no flush eviction while a tracker is active");
  bench.ack(OP_COMPACK, 7, late);
  bench.model.tick(bench.cycle += 10);

  // Refused and ignored while the walk runs
  check(!bench.model.mode_write(bench.cycle++, Mode{}, false), "MODE write during the sequence is refused");
  check(bench.model.counter(CNT_REFUSED) == 1, "refused write counted");
  check(bench.model.error_log().type == LOG_REFUSED && bench.model.error_log().source == 0 &&
            bench.model.error_log().addr == 0,
        "refused write logged as type 13 with source 0 and address 0");
  check(!bench.model.commit(bench.cycle++), "a commit during the walk is ignored");

  // Every entry is evicted: Inv per sharer, one BackInv for EM, one BackInv per present region block
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 6, "six flush snoops, got " + std::to_string(snoops.size()));
  check(bench.model.counter(CNT_DIRINV) == 6, "flush snoops count as directory-induced");
  check(bench.model.record(shared).state == DirState::I && bench.model.record(region_block).state == DirState::I,
        "flushed entries leave the directory");
  bool flush_waits = false;
  for (const auto& exp : bench.model.expectations(Port::Llc)) flush_waits |= exp.cmd.op == LLC_FLUSH;
  check(flush_waits, "the Flush is expected once the walk has started");

  // A step more than eight sets above the lowest set with an entry, then the walk in set order
  bench.model.decide(bench.cycle++, flush_step(11, false, bench.addr(11, 0x1, 0), 0));
  check(bench.failures.size() == 2, "a step far ahead of the walk and an unknown entry are caught");
  bench.failures.clear();
  bench.model.decide(bench.cycle++, flush_step(5, true, bench.addr(5, 0x120, 0), 1));
  bench.model.decide(bench.cycle++, flush_step(2, false, owned, 5));
  bench.model.decide(bench.cycle++, flush_step(9, false, shared, 0));
  check(bench.failures.empty(), "walk steps near the lowest set with an entry are accepted");

  // Snoops in reverse order, region BackInvs a PACE interval apart, each victim with its own tracker
  std::map<uint64_t, int> trackers;
  std::vector<Message> sent;
  uint64_t at = bench.cycle;
  for (auto it = snoops.rbegin(); it != snoops.rend(); ++it) {
    if (!trackers.count(it->txn_id)) trackers[it->txn_id] = 10 + static_cast<int>(trackers.size());
    sent.push_back(send_flush_snoop(bench, *it, trackers[it->txn_id], at));
    at += 8;
  }
  bench.cycle = at;
  check(bench.failures.empty(), "flush snoops in reverse order are accepted");

  // A dirty owner writes back, and the Flush may not leave before the last acknowledgement
  BlockData dirty{};
  dirty[3] = 0xf1;
  for (const auto& snoop : sent) {
    if (snoop.opcode != OP_BACKINV || snoop.dst != 1 || snoop.mask != block_bit(region_block)) continue;
    Message wb = bench.ack_raw(OP_WBDATA, 1, snoop.tracker, snoop.gen, region_block);
    (void)wb;
  }
  LlcCommand flush;
  flush.op = LLC_FLUSH;
  bench.model.llc_request(bench.cycle++, flush);
  check(bench.failures.size() == 1 && bench.failures[0].find("Flush") != std::string::npos,
        "a Flush ahead of the flush evictions is caught");
  bench.failures.clear();
  check(bench.model.flush_sent(), "the early Flush was matched");
  std::printf("%-44s %s\n", "mode sequence, early Flush", bench.failures.empty() ? "ok" : "errors");
}

void mode_sequence_complete() {
  Bench bench;
  Addr region_block = bench.addr(5, 0x120, 3);
  Addr shared = bench.addr(9, 0x130, 1);
  own(bench, 1, region_block, 1);
  share(bench, 2, shared, 1);
  share(bench, 3, shared, 1);
  Mode next;
  next.rlog = 0;
  next.lazy = false;
  check(bench.model.mode_write(bench.cycle++, next, false), "MODE write accepted");
  bench.model.tick(bench.cycle += 4);
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 3, "three flush snoops, got " + std::to_string(snoops.size()));

  // Acknowledge every snoop, with the region block written back
  std::map<uint64_t, int> trackers;
  for (const auto& exp : snoops) {
    if (!trackers.count(exp.txn_id)) trackers[exp.txn_id] = 20 + static_cast<int>(trackers.size());
    Message msg = send_flush_snoop(bench, exp, trackers[exp.txn_id], bench.cycle += 8);
    ++bench.cycle;
    if (msg.opcode == OP_BACKINV) {
      Message wb;
      wb.opcode = OP_WBDATA;
      wb.src = msg.dst;
      wb.tracker = msg.tracker;
      wb.gen = msg.gen;
      wb.addr = region_block;
      wb.has_data = true;
      wb.data[0] = 0xabc;
      bench.model.response(bench.cycle++, wb);
    }
    bench.ack_raw(OP_INVACK, msg.dst, msg.tracker, msg.gen, msg.addr, msg.mask);
  }

  // The Write, then the Flush with a nonzero field, then FlushDone
  for (const auto& exp : bench.model.expectations(Port::Llc)) {
    if (exp.cmd.op == LLC_WRITE) bench.model.llc_request(bench.cycle++, exp.cmd);
  }
  check(bench.failures.empty(), "flush evictions complete without errors");
  check(!bench.model.flush_sent(), "no Flush before its command");
  LlcCommand flush;
  flush.op = LLC_FLUSH;
  flush.addr = 0x40;
  bench.model.llc_request(bench.cycle++, flush);
  check(bench.failures.size() == 1, "a Flush with a nonzero address is caught");
  bench.failures.clear();
  check(!bench.model.flushed(), "not flushed before FlushDone");
  check(!bench.model.commit(bench.cycle++), "a commit before FlushDone is ignored");
  bench.model.flush_done(bench.cycle++);
  check(bench.model.flushed(), "flushed after FlushDone");

  // Request in stays stopped until the commit
  Message early = bench.request(OP_GETS, 9, bench.addr(3, 0x1, 0), 1);
  bench.model.request(bench.cycle++, early);
  check(bench.failures.size() == 1, "a request accepted while flushed is caught");
  bench.failures.clear();
  bench.model.decide(bench.cycle++, bench.decision(early, HIT_NONE));
  bench.send_all();
  bench.ack(OP_COMPACK, 9, early.addr);
  check(bench.model.commit(bench.cycle++), "the commit while flushed applies the mode");
  check(bench.model.mode().rlog == 0 && !bench.model.mode().lazy, "the new mode is applied");
  check(bench.model.counter(CNT_DIRINV) == 3, "three directory-induced invalidations");

  // A request that the new mapping sends elsewhere gets Error (wrong home)
  Addr moved = region_block;
  if (map_address(moved, 0, false).home == kHome) moved = region_block + 1;
  check(map_address(moved, 0, false).home != kHome, "setup: a block of the old home maps elsewhere now");
  bench.model.request(bench.cycle++, bench.request(OP_GETS, 6, moved, 4));
  auto errors = bench.model.expectations(Port::Response);
  check(errors.size() == 1 && errors[0].msg.opcode == OP_ERROR && errors[0].msg.err_code == ERRC_HOME,
        "a misrouted request after the commit is answered with Error 3");
  check(bench.model.error_log().type == LOG_HOME || bench.model.error_log().overflow, "the misroute is logged");
  bench.send_all();
  bench.model.reset();
  check(bench.model.mode().rlog == 3 && bench.model.mode().lazy && !bench.model.mode().hash,
        "reset returns to the reset mode");
  check(!bench.model.draining() && !bench.model.flushed() && bench.model.request_in_open(), "no sequence after reset");
  check(bench.model.counter(CNT_DIRINV) == 0 && !bench.model.error_log().valid, "registers reset");
  finish("mode sequence, complete", bench);
}

// Address map, against values worked out by hand from the Address map section

void address_map() {
  struct Case {
    Addr addr;
    int rlog;
    int home;
    int set;
    int rbi;
  };
  const Case hashed[] = {
      {0x2abcdef1234, 0, 0x53, 0x1bf, 0x0}, {0x2abcdef1234, 2, 0x14, 0x36f, 0x0}, {0x2abcdef1234, 4, 0x25, 0x2db, 0x4},
      {0x3ffffffffff, 0, 0x0f, 0x3e0, 0x0}, {0x3ffffffffff, 2, 0x03, 0x3f8, 0x3}, {0x3ffffffffff, 4, 0x00, 0x3fe, 0xf},
      {0x12345678, 0, 0x70, 0x1b4, 0x0},    {0x12345678, 2, 0x5c, 0x06d, 0x0},    {0x12345678, 4, 0x77, 0x21b, 0x8},
  };
  const Case plain[] = {
      {0x2abcdef1234, 0, 0x34, 0x224, 0x0}, {0x2abcdef1234, 4, 0x23, 0x1e2, 0x4}, {0x12345678, 2, 0x1e, 0x22b, 0x0}};
  int errors_before = g_errors;
  for (bool hash : {true, false}) {
    for (const Case& test : hash ? std::vector<Case>(std::begin(hashed), std::end(hashed))
                                 : std::vector<Case>(std::begin(plain), std::end(plain))) {
      AddressMap map = map_address(test.addr, test.rlog, hash);
      check(map.home == test.home && map.set == test.set && map.rbi == test.rbi,
            "address " + std::to_string(test.addr) + " region log " + std::to_string(test.rlog) +
                " maps to home " + std::to_string(map.home) + " set " + std::to_string(map.set));
      check(make_address(map.upper, map.set, map.home, map.rbi, test.rlog, hash) == test.addr,
            "the address is rebuilt from its upper field, set, home and block index");
    }
  }

  // Every block of a region shares home and set in both mappings
  for (int rlog = 0; rlog <= 4; ++rlog) {
    Addr base = region_base(0x2abcdef1234, rlog);
    AddressMap first = map_address(base, rlog, true);
    for (Addr block = base; block < base + (Addr{1} << rlog); ++block) {
      AddressMap map = map_address(block, rlog, true);
      check(map.home == first.home && map.set == first.set, "a region stays in one home and set");
    }
  }
  std::printf("%-44s %s\n", "address map, plain and hashed", g_errors == errors_before ? "ok" : "errors");
}

}  // namespace

// Uncorrectable errors and ECC counting

// Accept a request and decide it at a chosen cycle
void decide_at(Bench& bench, const Message& msg, const Decision& d, uint64_t decided) {
  bench.model.request(decided - 5, msg);
  bench.model.decide(decided, d);
  bench.cycle = std::max(bench.cycle, decided + 1);
}

// Decide a request that waits in the retry queue again
void redecide(Bench& bench, const Decision& d, uint64_t decided) {
  bench.model.decide(decided, d);
  bench.cycle = std::max(bench.cycle, decided + 1);
}

// Send only the LLC commands that the model expects
std::vector<LlcCommand> send_llc(Bench& bench) {
  std::vector<LlcCommand> sent;
  for (const auto& exp : bench.model.expectations(Port::Llc)) {
    LlcCommand cmd = exp.cmd;
    if (cmd.op == LLC_READSEND) {
      std::tie(cmd.tracker, cmd.gen) = bench.binding(exp);
      bench.addr_binding[cmd.addr] = {cmd.tracker, cmd.gen};
    }
    bench.model.llc_request(bench.cycle++, cmd);
    sent.push_back(cmd);
  }
  return sent;
}

Decision recovery(const Bench& bench, const Message& msg, bool region, Addr victim, uint16_t mask) {
  Decision d = bench.decision(msg, HIT_NONE);
  d.parked = true;
  d.recover = true;
  d.victim_region = region;
  d.victim_addr = victim;
  d.victim_mask = mask;
  return d;
}

Decision key_loss(const Bench& bench, const Message& msg) {
  Decision d = bench.decision(msg, HIT_NONE);
  d.uncontained = true;
  return d;
}

// Complete every request transaction of the listed requesters and blocks
void complete(Bench& bench, const std::vector<std::pair<int, Addr>>& requests) {
  bench.answer(bench.send_all());
  bench.send_all();
  for (const auto& [core, a] : requests) bench.ack(OP_COMPACK, core, a);
}

bool failed_with(const Bench& bench, const std::string& text) {
  for (const auto& failure : bench.failures) {
    if (failure.find(text) != std::string::npos) return true;
  }
  return false;
}

// Send the 128 BackInvs of a recovery after its hold, one cycle apart, and return them
std::vector<Message> send_recovery(Bench& bench, int tracker, Addr only = ~Addr{0}) {
  std::vector<Message> sent;
  bench.cycle += kRecoveryHold;
  for (const auto& exp : bench.model.expectations(Port::Snoop)) {
    if (exp.msg.opcode != OP_BACKINV || (only != ~Addr{0} && exp.msg.addr != only)) continue;
    Message msg = exp.msg;
    msg.tracker = tracker;
    msg.gen = bench.gens[tracker];
    bench.model.snoop_out(bench.cycle++, msg);
    sent.push_back(msg);
  }
  return sent;
}

// Three single errors in distinct ways and lookups four cycles apart add exactly three
void ecc_scrub_counts() {
  Bench bench;
  int set = 20;
  Addr a = bench.addr(set, 0x10, 0);
  Addr b = bench.addr(set, 0x11, 0);
  Addr c = bench.addr(set, 0x12, 0);
  own(bench, 1, a, 1);
  own(bench, 2, b, 1);
  own(bench, 3, c, 1);
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 2, a, true, 1, EccFault::Single);
  bench.model.inject(bench.cycle, set, 9, b, true, 2, EccFault::Single);
  bench.model.inject(bench.cycle, set, 5, c, true, 3, EccFault::KeyCopy);
  bench.cycle += 2;

  std::vector<std::pair<int, Addr>> served;
  uint64_t at = bench.cycle + 6;
  uint32_t expected[] = {1, 2, 3, 3};
  for (int step = 0; step < 4; ++step) {
    Addr fresh = bench.addr(set, 0x40 + static_cast<uint32_t>(step), 0);
    Message msg = bench.request(OP_GETS, 10 + step, fresh, 1);
    decide_at(bench, msg, bench.decision(msg, HIT_NONE), at);
    served.push_back({10 + step, fresh});
    check(bench.model.counter(CNT_CORR) == expected[step],
          "lookup " + std::to_string(step + 1) + " four cycles apart: CNT_CORR " +
              std::to_string(bench.model.counter(CNT_CORR)) + ", expected " + std::to_string(expected[step]));
    at += 4;
  }
  check(bench.model.counter(CNT_UNCORR) == 0, "no uncorrectable count for single errors");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_CORRECTED && log.source == 0 && log.overflow && log.logged == 3,
        "three corrected records, the first kept with type 10 and source 0");
  check(log.way == 2 && log.region && log.addr == a,
        "the first record names way 2, the written-back region entry, and its first block");
  check(((bench.model.irq_status() >> IRQ_CORRECTED) & 1) && !((bench.model.irq_status() >> IRQ_UNCORRECTABLE) & 1),
        "corrected class set in IRQ_STATUS, uncorrectable class clear");
  check(bench.model.record(a).str() == "R{1}" && bench.model.record(c).str() == "R{3}",
        "a corrected entry keeps its state");
  complete(bench, served);
  finish("single errors, lookups four cycles apart", bench);
}

// A way rewritten by a lookup still reads with its error in the two lookups issued after it
void ecc_close_lookups() {
  Bench bench;
  int set = 21;
  Addr a = bench.addr(set, 0x10, 0);
  own(bench, 1, a, 1);
  bench.model.inject(bench.cycle, set, 4, a, true, 1, EccFault::Single);
  bench.cycle += 2;
  std::vector<std::pair<int, Addr>> served;
  uint64_t at = bench.cycle + 6;
  for (int step = 0; step < 4; ++step) {
    Addr fresh = bench.addr(set, 0x40 + static_cast<uint32_t>(step), 0);
    Message msg = bench.request(OP_GETS, 10 + step, fresh, 1);
    bench.model.request(at - 6 + static_cast<uint64_t>(step), msg);
    served.push_back({10 + step, fresh});
  }
  for (int step = 0; step < 4; ++step) {
    Addr fresh = served[static_cast<size_t>(step)].second;
    Message msg = bench.request(OP_GETS, 10 + step, fresh, 1);
    bench.model.decide(at + static_cast<uint64_t>(step), bench.decision(msg, HIT_NONE));
  }
  bench.cycle = at + 5;
  check(bench.model.counter(CNT_CORR) == 3,
        "lookups issued one and two cycles after the write-back count the way again, CNT_CORR " +
            std::to_string(bench.model.counter(CNT_CORR)) + ", expected 3");
  complete(bench, served);
  finish("single error, lookups one cycle apart", bench);
}

// The scrub start is shared by all sets, and a decision that rewrites a way clears its error
void ecc_rotation_and_rewrite() {
  Bench bench;
  int other = 30;
  int set = 31;
  Addr o = bench.addr(other, 0x10, 0);
  Addr p = bench.addr(set, 0x10, 0);
  Addr q = bench.addr(set, 0x11, 0);
  own(bench, 1, o, 1);
  own(bench, 1, p, 2);
  own(bench, 2, q, 1);
  bench.model.inject(bench.cycle, other, 12, o, true, 1, EccFault::Single);
  bench.model.inject(bench.cycle, set, 2, p, true, 1, EccFault::Single);
  bench.model.inject(bench.cycle, set, 12, q, true, 2, EccFault::Single);
  bench.cycle += 2;

  // The other set moves the start to 13
  uint64_t at = bench.cycle + 6;
  Addr fresh = bench.addr(other, 0x40, 0);
  Message msg = bench.request(OP_GETS, 20, fresh, 1);
  decide_at(bench, msg, bench.decision(msg, HIT_NONE), at);
  check(bench.model.counter(CNT_CORR) == 1, "other set counted once");

  // PutE of q empties the entry in way 12, and the write-back wraps to way 2
  Message put = bench.request(OP_PUTE, 2, q, 2);
  decide_at(bench, put, bench.decision(put, HIT_REGION), at + 4);
  check(bench.model.counter(CNT_CORR) == 2, "PutE lookup counted once for two corrected ways");
  Addr later = bench.addr(set, 0x41, 0);
  Message next = bench.request(OP_GETS, 21, later, 1);
  decide_at(bench, next, bench.decision(next, HIT_NONE), at + 8);
  check(bench.model.counter(CNT_CORR) == 2,
        "both ways are clean after the decision rewrote one and the write-back the other, CNT_CORR " +
            std::to_string(bench.model.counter(CNT_CORR)));
  complete(bench, {{20, fresh}, {21, later}});
  finish("scrub rotation and decision rewrite", bench);
}

// An uncorrectable body on a full, dirty 16-block region
void recovery_full_region() {
  Mode mode;
  mode.rlog = 4;
  Bench bench(mode);
  int set = 40;
  Addr base = bench.addr(set, 0x20, 0);
  for (int index = 0; index < 16; ++index) own(bench, 3, base + static_cast<Addr>(index), index + 1);
  Addr y = bench.addr(set, 0x21, 0);
  own(bench, 4, y, 1);
  check(bench.model.set_occupancy(set) == 2, "one region entry and one more");
  uint32_t lookups = bench.model.counter(CNT_LOOKUP);
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 6, base + 7, true, 3, EccFault::Body);
  bench.cycle += 3;

  // The next lookup of the set recovers the entry and parks its request
  Addr z = bench.addr(set, 0x22, 0);
  Message gets = bench.request(OP_GETS, 9, z, 1);
  decide_at(bench, gets, recovery(bench, gets, true, base, 0xffff), bench.cycle + 6);
  check(bench.failures.empty(), "recovery decision accepted");
  auto snoops = bench.model.expectations(Port::Snoop);
  bool all = snoops.size() == 128;
  for (size_t index = 0; index < snoops.size() && all; ++index) {
    const Message& msg = snoops[index].msg;
    all = msg.opcode == OP_BACKINV && msg.addr == base && msg.mask == 0xffff && msg.dst == static_cast<int>(index);
  }
  check(all, "one BackInv per core with the region's first block and the whole region in the mask");
  check(bench.model.counter(CNT_DIRINV) == 128, "every recovery BackInv counts as a directory-induced invalidation");
  check(bench.model.counter(CNT_UNCORR) == 1 && bench.model.counter(CNT_CORR) == 0, "one uncorrectable lookup");
  check(bench.model.counter(CNT_LOOKUP) == lookups, "the recovery lookup decides no request");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_UE_BODY && log.source == 0 && log.way == 6 && log.region && log.addr == base,
        "logged as type 11 with source 0, way 6, the region flag and the region's first block");
  check((bench.model.irq_status() >> IRQ_UNCORRECTABLE) & 1, "uncorrectable class set in IRQ_STATUS");
  check(bench.model.pending_requests() == 1, "the request waits");
  check(bench.model.record(base + 7).state == DirState::I, "the region entry is gone");
  check(bench.model.block_locked(base + 15) && !bench.model.block_locked(y),
        "the whole region is locked, nothing else");
  check(bench.model.awaits(base + 3, 77), "every core is awaited for every block of the region");

  // A request for a locked block parks, one for another region is served
  Message locked = bench.request(OP_GETS, 10, base + 5, 1);
  Decision parked = bench.decision(locked, HIT_NONE);
  parked.parked = true;
  decide_at(bench, locked, parked, bench.cycle + 1);
  redecide(bench, bench.decision(gets, HIT_NONE), bench.cycle + 1);
  auto served = send_llc(bench);
  check(has_llc(served, LLC_READSEND, z, 9, GRANT_E), "the recovery lookup's request is served later");
  bench.ack(OP_COMPACK, 9, z);

  // Answers before the BackInv of their core are rejected
  int tracker = 50;
  Message early;
  early.opcode = OP_WBDATA;
  early.src = 3;
  early.tracker = tracker;
  early.gen = bench.gens[tracker];
  early.addr = base + 2;
  early.has_data = true;
  bench.model.snoop_out(bench.cycle++, [&] {
    Message first = snoops[0].msg;
    first.tracker = tracker;
    first.gen = bench.gens[tracker];
    return first;
  }());
  check(bench.failures.size() == 1 && failed_with(bench, "cycles after the recovery's decision"),
        "a recovery BackInv sooner than 512 cycles after the decision is caught");
  bench.failures.clear();
  uint32_t rejected = bench.model.counter(CNT_REJECT);
  bench.model.response(bench.cycle++, early);
  check(bench.model.counter(CNT_REJECT) == rejected + 1, "WbData before its core's BackInv rejected");
  check(bench.count(Port::Llc) == 0, "and not written");
  Message sent_zero = bench.ack_raw(OP_INVACK, 0, tracker, bench.gens[tracker], base, 0xffff);
  (void)sent_zero;
  check(bench.model.counter(CNT_REJECT) == rejected + 1, "InvAck after core 0's BackInv accepted");

  std::vector<Message> rest = send_recovery(bench, tracker);
  check(rest.size() == 127, "the other BackInvs sent");
  check(bench.failures.empty(), "no recovery BackInv waits for an older transaction here");

  // Core 3 writes back every block, then every core answers
  for (int index = 0; index < 16; ++index) {
    Message wb = early;
    wb.addr = base + static_cast<Addr>(index);
    wb.data[0] = 0x500 + static_cast<uint64_t>(index);
    bench.model.response(bench.cycle++, wb);
  }
  check(bench.count(Port::Llc) == 16, "sixteen Writes");
  send_llc(bench);
  bench.ack_raw(OP_INVACK, 5, tracker, bench.gens[tracker], base, 0x0001);
  check(bench.model.counter(CNT_REJECT) == rejected + 2, "InvAck with another mask rejected");
  for (int core = 1; core < kCores; ++core) {
    if (core == kCores - 1) {
      check(bench.model.block_locked(base + 5), "locked until the 128th InvAck");
    }
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], base, 0xffff);
  }
  check(!bench.model.block_locked(base + 5), "lock released after the 128th InvAck");
  bench.ack_raw(OP_INVACK, 9, tracker, bench.gens[tracker], base, 0xffff);
  check(bench.model.counter(CNT_REJECT) == rejected + 3, "a duplicate InvAck rejected");

  // The waiting request finds state I
  redecide(bench, bench.decision(locked, HIT_NONE), bench.cycle + 1);
  auto after = bench.send_all();
  check(has_llc(after.llc, LLC_READSEND, base + 5, 10, GRANT_E), "a request of the recovered region finds I");
  bench.ack(OP_COMPACK, 10, base + 5);
  finish("recovery of a full dirty region", bench);
}

// Recovery BackInvs wait for an older grant of the region, and other entries of the region stay
void recovery_behind_grant() {
  Bench bench;
  int set = 41;
  Addr p = bench.addr(set, 0x30, 0);
  Addr p2 = bench.addr(set, 0x30, 2);
  Addr other_owner = bench.addr(set, 0x30, 5);
  own(bench, 1, p, 1);
  own(bench, 2, other_owner, 1);
  bench.issue(OP_GETM, 1, p2, 2, HIT_REGION);
  bench.send_all();
  check(bench.model.active_transactions() == 1, "the extension waits for its CompAck");
  bench.model.inject(bench.cycle, set, 3, p, true, 1, EccFault::Body);
  bench.cycle += 2;

  Addr z = bench.addr(set, 0x31, 0);
  Message gets = bench.request(OP_GETS, 9, z, 1);
  Addr base = region_base(p, 3);
  uint16_t mask = region_group_mask(base, 3) & static_cast<uint16_t>(~block_bit(other_owner));
  decide_at(bench, gets, recovery(bench, gets, true, base, mask), bench.cycle + 6);
  check(bench.failures.empty(), "recovery of core 1's region entry accepted");
  check(bench.model.record(other_owner).str() == "R{2}", "core 2's region entry of the same region stays");
  auto blocks = bench.model.region_blocks();
  check(std::find(blocks.begin(), blocks.end(), other_owner) != blocks.end() &&
            std::find(blocks.begin(), blocks.end(), p2) == blocks.end(),
        "region bits of the recovered entry are gone, the other owner's stay");

  // A BackInv before the older CompAck is caught
  int tracker = 60;
  std::vector<Message> sent;
  auto snoops = bench.model.expectations(Port::Snoop);
  Message first = snoops[5].msg;
  first.tracker = tracker;
  first.gen = bench.gens[tracker];
  bench.cycle += kRecoveryHold;
  bench.model.snoop_out(bench.cycle++, first);
  check(bench.failures.size() == 1 && failed_with(bench, "before the older transaction"),
        "a recovery BackInv ahead of an older grant is caught");
  size_t failures = bench.failures.size();
  bench.ack(OP_COMPACK, 1, p2);
  bench.cycle++;
  send_recovery(bench, tracker);
  check(bench.failures.size() == failures, "BackInvs after the CompAck are accepted");
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], base, mask);
  }
  check(bench.model.active_transactions() == 0, "recovery retired");
  redecide(bench, bench.decision(gets, HIT_NONE), bench.cycle + 1);
  complete(bench, {{9, z}});
  bench.failures.erase(bench.failures.begin(), bench.failures.begin() + static_cast<long>(failures));
  finish("recovery behind an older grant", bench);
}

// Both key copies lost: the way is invalidated beside the decision, no snoop is sent, the blocks are uncontained
void key_loss_uncontained() {
  Bench bench;
  int set = 42;
  Addr b0 = bench.addr(set, 0x50, 0);
  Addr b1 = bench.addr(set, 0x50, 1);
  own(bench, 2, b0, 1);
  own(bench, 2, b1, 2);
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 11, b1, true, 2, EccFault::Key);
  bench.cycle += 2;

  uint64_t at = bench.cycle + 6;
  Addr c = bench.addr(set, 0x51, 0);
  Addr d = bench.addr(set, 0x52, 0);
  Message getm = bench.request(OP_GETM, 5, c, 1);
  decide_at(bench, getm, key_loss(bench, getm), at);
  check(bench.failures.empty(), "key loss decided beside its GetM");
  check(bench.count(Port::Snoop) == 0 && bench.count(Port::Llc) == 1, "no snoop for a lost key, one LLC read");
  check(bench.model.counter(CNT_UNCORR) == 1 && bench.model.counter(CNT_DIRINV) == 0, "counted once, no invalidation");
  check(bench.model.counter(CNT_LOOKUP) > 0 && bench.model.active_transactions() == 1, "the GetM was decided");
  const ErrorLog& log = bench.model.error_log();
  check(log.type == LOG_UE_KEY && log.source == 0 && log.way == 11 && !log.region &&
            log.addr == static_cast<Addr>(set),
        "logged as uncontained, type 12, with way 11 and the set in place of the address");
  auto lost = bench.model.uncontained_blocks();
  check(lost.size() == 2 && lost[0] == std::min(b0, b1) && lost[1] == std::max(b0, b1), "both blocks uncontained");
  check(bench.model.record(b0).state == DirState::I && bench.model.region_blocks() == std::vector<Addr>{c},
        "nothing tracks them");

  // The next lookup, one cycle later, still reads the lost key but decides as usual
  Message gets = bench.request(OP_GETS, 6, d, 1);
  decide_at(bench, gets, bench.decision(gets, HIT_NONE), at + 1);
  check(bench.failures.empty(), "the lookup one cycle after decides without reporting the key again");
  check(bench.model.counter(CNT_UNCORR) == 2, "the lookup one cycle after counts the way again");
  complete(bench, {{5, c}, {6, d}});
  finish("key copies lost, uncontained", bench);
}

// A lost key that is not reported, or a lookup that waits for it, is caught
void key_loss_negative() {
  {
    Bench bench;
    int set = 42;
    Addr b0 = bench.addr(set, 0x50, 0);
    own(bench, 2, b0, 1);
    bench.model.inject(bench.cycle, set, 11, b0, true, 2, EccFault::Key);
    bench.cycle += 2;
    Message gets = bench.request(OP_GETS, 6, bench.addr(set, 0x52, 0), 1);
    decide_at(bench, gets, bench.decision(gets, HIT_NONE), bench.cycle + 6);
    check(failed_with(bench, "does not invalidate the lost key"), "a lookup that ignores a lost key is caught");
  }
  {
    Bench bench;
    int set = 42;
    Addr b0 = bench.addr(set, 0x50, 0);
    own(bench, 2, b0, 1);
    bench.model.inject(bench.cycle, set, 11, b0, true, 2, EccFault::Key);
    bench.cycle += 2;
    Message gets = bench.request(OP_GETS, 6, b0, 1);
    decide_at(bench, gets, key_loss(bench, gets), bench.cycle + 6);
    check(bench.failures.empty(), "a GetS of a block of the lost entry decides as a miss");
    check(bench.count(Port::Snoop) == 0, "no snoop to the former owner of the lost entry");
  }
  std::printf("%-44s %s\n", "lost key, checks that fire", "ok");
}

// A lookup that invalidates a lost key writes back no corrected way, so the next lookup counts it again
void key_loss_takes_the_write_back() {
  Bench bench;
  int set = 47;
  Addr lost = bench.addr(set, 0x50, 0);
  Addr single = bench.addr(set, 0x51, 0);
  own(bench, 2, lost, 1);
  own(bench, 3, single, 1);
  bench.model.inject(bench.cycle, set, 2, lost, true, 2, EccFault::Key);
  bench.model.inject(bench.cycle, set, 5, single, true, 3, EccFault::Single);
  bench.cycle += 2;
  Message first = bench.request(OP_GETS, 6, bench.addr(set, 0x52, 0), 1);
  decide_at(bench, first, key_loss(bench, first), bench.cycle + 6);
  check(bench.model.counter(CNT_CORR) == 1 && bench.model.counter(CNT_UNCORR) == 1, "both errors counted");
  Message second = bench.request(OP_GETS, 7, bench.addr(set, 0x53, 0), 1);
  decide_at(bench, second, bench.decision(second, HIT_NONE), bench.cycle + 10);
  check(bench.model.counter(CNT_CORR) == 2 && bench.model.counter(CNT_UNCORR) == 1,
        "the corrected way is counted again and written back, the lost key is gone");
  Message third = bench.request(OP_GETS, 8, bench.addr(set, 0x54, 0), 1);
  decide_at(bench, third, bench.decision(third, HIT_NONE), bench.cycle + 10);
  check(bench.model.counter(CNT_CORR) == 2, "the set reads clean");
  complete(bench, {{6, first.addr}, {7, second.addr}, {8, third.addr}});
  finish("lost key takes the write-back", bench);
}

// A lost key in a full set is counted as locked, so a request that needs a way takes a victim beside it
void key_loss_full_set() {
  Mode plain;
  plain.rlog = 0;
  Bench bench(plain);
  int set = 46;
  std::vector<Addr> blocks;
  for (int way = 0; way < kWays; ++way) {
    blocks.push_back(bench.addr(set, 0x100 + static_cast<uint32_t>(way)));
    own(bench, way + 1, blocks.back(), 1);
  }
  check(bench.model.set_occupancy(set) == kWays, "set full");
  bench.model.inject(bench.cycle, set, 2, blocks[2], false, -1, EccFault::Key);
  bench.cycle += 2;
  {
    Bench copy = bench;
    copy.model.on_failure([&copy](const std::string& text) { copy.failures.push_back(text); });
    Message getm = copy.request(OP_GETM, 40, copy.addr(set, 0x200), 1);
    decide_at(copy, getm, key_loss(copy, getm), copy.cycle + 6);
    check(failed_with(copy, "names no victim"), "using the lost way for the new entry is caught");
  }
  {
    Bench copy = bench;
    copy.model.on_failure([&copy](const std::string& text) { copy.failures.push_back(text); });
    Message getm = copy.request(OP_GETM, 40, copy.addr(set, 0x200), 1);
    Decision d = key_loss(copy, getm);
    d.evict = true;
    d.victim_addr = blocks[2];
    d.victim_owner = 3;
    decide_at(copy, getm, d, copy.cycle + 6);
    check(failed_with(copy, "not a valid entry"), "evicting the lost way is caught");
  }
  Message getm = bench.request(OP_GETM, 40, bench.addr(set, 0x200), 1);
  Decision d = key_loss(bench, getm);
  d.evict = true;
  d.victim_addr = blocks[5];
  d.victim_owner = 6;
  decide_at(bench, getm, d, bench.cycle + 6);
  check(bench.failures.empty(), "a victim beside the lost key is accepted");
  check(bench.model.set_occupancy(set) == kWays - 1, "the lost way is free after the decision");
  Bench::Sent sent = bench.send_all();
  check(sent.snoops.size() == 1 && sent.snoops[0].addr == blocks[5], "one eviction snoop, none for the lost key");
  bench.answer(sent);
  bench.send_all();
  bench.ack(OP_COMPACK, 40, getm.addr);
  finish("lost key in a full set", bench);
}

// A set with a lost body and a lost key: one lookup recovers the body and invalidates the key
void body_and_key_together() {
  Mode plain;
  plain.rlog = 0;
  {
    Bench bench(plain);
    int set = 43;
    Addr x = bench.addr(set, 0x60);
    Addr y = bench.addr(set, 0x61);
    own(bench, 1, x, 1);
    own(bench, 2, y, 1);
    bench.model.inject(bench.cycle, set, 8, x, false, -1, EccFault::Body);
    bench.model.inject(bench.cycle, set, 3, y, false, -1, EccFault::Key);
    bench.cycle += 2;
    Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x62), 1);
    decide_at(bench, msg, recovery(bench, msg, false, x, block_bit(x)), bench.cycle + 6);
    check(failed_with(bench, "does not invalidate the lost key"), "a recovery that leaves the lost key is caught");
  }
  {
    Bench bench(plain);
    int set = 43;
    Addr x = bench.addr(set, 0x60);
    Addr y = bench.addr(set, 0x61);
    own(bench, 1, x, 1);
    own(bench, 2, y, 1);
    bench.model.inject(bench.cycle, set, 8, x, false, -1, EccFault::Body);
    bench.model.inject(bench.cycle, set, 3, y, false, -1, EccFault::Key);
    bench.cycle += 2;
    Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x62), 1);
    decide_at(bench, msg, key_loss(bench, msg), bench.cycle + 6);
    check(failed_with(bench, "does not recover the lost body"), "deciding beside a lost body is caught");
  }
  std::printf("%-44s %s\n", "lost body and key, checks that fire", "ok");

  Bench bench(plain);
  int set = 43;
  Addr x = bench.addr(set, 0x60);
  Addr y = bench.addr(set, 0x61);
  own(bench, 1, x, 1);
  own(bench, 2, y, 1);
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 8, x, false, -1, EccFault::Body);
  bench.model.inject(bench.cycle, set, 3, y, false, -1, EccFault::Key);
  bench.cycle += 2;
  Addr z = bench.addr(set, 0x62);
  Message msg = bench.request(OP_GETS, 9, z, 1);
  uint64_t at = bench.cycle + 6;
  Decision both = recovery(bench, msg, false, x, block_bit(x));
  both.uncontained = true;
  decide_at(bench, msg, both, at);
  check(bench.failures.empty(), "one lookup recovers the body and invalidates the key");
  check(bench.model.counter(CNT_UNCORR) == 1, "counted once");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_UE_KEY && log.way == 3 && !log.region && log.addr == static_cast<Addr>(set),
        "the lost key is the first record, with its way and set");
  check(log.overflow && log.logged == 2, "the recovery beside it is a second error, with overflow");
  check(bench.model.irq_status() == (1u << IRQ_UNCORRECTABLE), "only the uncorrectable class set in IRQ_STATUS");
  auto lost = bench.model.uncontained_blocks();
  check(lost.size() == 1 && lost[0] == y, "the lost key's block is uncontained");
  auto snoops = bench.model.expectations(Port::Snoop);
  check(snoops.size() == 128 && snoops[0].msg.mask == block_bit(x) && snoops[0].msg.addr == x,
        "block recovery BackInvs carry the block's bit");
  int tracker = 7;
  send_recovery(bench, tracker);
  Message wb;
  wb.opcode = OP_WBDATA;
  wb.src = 1;
  wb.tracker = tracker;
  wb.gen = bench.gens[tracker];
  wb.addr = x;
  wb.has_data = true;
  bench.model.response(bench.cycle++, wb);
  bench.send_all();
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], x, block_bit(x));
  }
  bench.model.decide(bench.cycle++, bench.decision(msg, HIT_NONE));
  complete(bench, {{9, z}});
  finish("lost body and key in one lookup", bench);
}

// A lookup that reads a lost body and a lost key while nearly every tracker is in use may park and change nothing.
// It still logs both errors, and its retry recovers the body and invalidates the key.
void body_and_key_without_tracker() {
  Mode plain;
  plain.rlog = 0;
  Bench bench(plain);
  int set = 43;
  Addr x = bench.addr(set, 0x60);
  Addr y = bench.addr(set, 0x61);
  own(bench, 1, x, 1);
  own(bench, 2, y, 1);

  // Hold all but five trackers with misses in other sets
  std::vector<std::pair<int, Addr>> misses;
  for (int index = 0; index < kTrackers - 5; ++index) {
    Addr a = bench.addr(200 + index, 0x70);
    bench.issue(OP_GETS, 20 + index, a, 1, HIT_NONE);
    misses.push_back({20 + index, a});
  }
  bench.send_all();

  // Park the lookup that reads both errors
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 8, x, false, -1, EccFault::Body);
  bench.model.inject(bench.cycle, set, 3, y, false, -1, EccFault::Key);
  bench.cycle += 2;
  Addr z = bench.addr(set, 0x62);
  Message msg = bench.request(OP_GETS, 9, z, 1);
  Decision wait = bench.decision(msg, HIT_NONE);
  wait.parked = true;
  decide_at(bench, msg, wait, bench.cycle + 6);
  check(bench.failures.empty(), "the lookup parks without a tracker for the recovery");
  check(bench.model.counter(CNT_UNCORR) == 1, "counted once");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_UE_KEY && log.way == 3 && log.overflow && log.logged == 2,
        "both errors logged, the lost key with the record");

  // Free the trackers and retry
  for (const auto& [core, a] : misses) bench.ack(OP_COMPACK, core, a);
  Decision both = recovery(bench, msg, false, x, block_bit(x));
  both.uncontained = true;
  both.retried = true;
  redecide(bench, both, bench.cycle + 6);
  check(bench.failures.empty(), "the retry recovers the body and invalidates the key");
  check(bench.model.counter(CNT_UNCORR) == 2 && log.logged == 4, "the retry counts and logs both errors again");
  int tracker = 7;
  send_recovery(bench, tracker);
  bench.send_all();
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], x, block_bit(x));
  }
  bench.model.decide(bench.cycle++, bench.decision(msg, HIT_NONE));
  complete(bench, {{9, z}});
  finish("lost body and key, no tracker for the recovery", bench);
}

// A lookup of the set one cycle behind the one that recovers the body and invalidates the key reads both ways as
// before, since that record has not applied. It parks and takes neither, and it still logs both errors.
void body_and_key_read_again() {
  Mode plain;
  plain.rlog = 0;
  Bench bench(plain);
  int set = 43;
  Addr x = bench.addr(set, 0x60);
  Addr y = bench.addr(set, 0x61);
  own(bench, 1, x, 1);
  own(bench, 2, y, 1);
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 8, x, false, -1, EccFault::Body);
  bench.model.inject(bench.cycle, set, 3, y, false, -1, EccFault::Key);
  bench.cycle += 2;

  // Decide the recovering lookup and the one behind it on consecutive cycles
  Addr z = bench.addr(set, 0x62);
  Addr w = bench.addr(set, 0x63);
  Message first = bench.request(OP_GETS, 9, z, 1);
  Message behind = bench.request(OP_GETS, 10, w, 1);
  uint64_t at = bench.cycle + 6;
  Decision both = recovery(bench, first, false, x, block_bit(x));
  both.uncontained = true;
  decide_at(bench, first, both, at);
  Decision wait = bench.decision(behind, HIT_NONE);
  wait.parked = true;
  decide_at(bench, behind, wait, at + 1);
  check(bench.failures.empty(), "the lookup behind the recovery parks and takes neither way");
  check(bench.model.counter(CNT_UNCORR) == 2, "both lookups count the uncorrectable ways");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_UE_KEY && log.way == 3 && log.overflow,
        "the first lost key keeps the record, with overflow");
  check(log.logged == 4, "each lookup logs the lost key and the lost body, ERR_COUNT " + std::to_string(log.logged) +
                             ", expected 4");

  // Finish the recovery and decide both requests
  int tracker = 7;
  send_recovery(bench, tracker);
  bench.send_all();
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], x, block_bit(x));
  }
  bench.model.decide(bench.cycle++, bench.decision(first, HIT_NONE));
  Decision retry = bench.decision(behind, HIT_NONE);
  retry.retried = true;
  bench.model.decide(bench.cycle++, retry);
  complete(bench, {{9, z}, {10, w}});
  check(bench.model.counter(CNT_UNCORR) == 2 && log.logged == 4, "the retries read the set clean");
  finish("lost body and key read again one cycle later", bench);
}

// A region recovery leaves out a block of a block entry S of the region. WbData for that block from a sharer that
// has its BackInv and has not answered is rejected and not written, and WbData for a block of the mask is written.
void recovery_writeback_outside_mask() {
  Bench bench;
  int set = 46;
  Addr shared = bench.addr(set, 0x40, 0);
  Addr dirty = bench.addr(set, 0x40, 1);
  Addr base = region_base(shared, 3);
  own(bench, 1, shared, 1);
  bench.serve(OP_GETM, 1, dirty, 2, HIT_REGION);
  share(bench, 2, shared, 1);
  check(state(bench, shared) == "S{1,2}", "block 0 shared by cores 1 and 2, not " + state(bench, shared));
  check(state(bench, dirty) == "R{1}", "block 1 in core 1's region entry, not " + state(bench, dirty));
  bench.model.clear_error_log();
  bench.model.inject(bench.cycle, set, 0, dirty, true, 1, EccFault::Body);
  bench.cycle += 2;

  Addr z = bench.addr(set, 0x41, 0);
  Message gets = bench.request(OP_GETS, 9, z, 1);
  uint16_t mask = region_group_mask(base, 3) & static_cast<uint16_t>(~block_bit(shared));
  decide_at(bench, gets, recovery(bench, gets, true, base, mask), bench.cycle + 6);
  check(bench.failures.empty(), "recovery with the block entry's block left out accepted");
  check(state(bench, shared) == "S{1,2}", "the block entry stays");
  int tracker = 12;
  send_recovery(bench, tracker);
  bench.model.clear_error_log();
  bench.model.clear_irq_status(~0u);
  uint32_t rejected = bench.model.counter(CNT_REJECT);

  // Core 2 has its BackInv and owes its InvAck, but block 0 is outside the mask
  Message hostile;
  hostile.opcode = OP_WBDATA;
  hostile.src = 2;
  hostile.dst = kHome;
  hostile.tracker = tracker;
  hostile.gen = bench.gens[tracker];
  hostile.addr = shared;
  hostile.has_data = true;
  hostile.data.fill(0xbadbadbadbadull);
  check(bench.model.awaits(shared, 2), "core 2 still owes the recovery its InvAck");
  bench.model.response(bench.cycle++, hostile);
  check(bench.model.counter(CNT_REJECT) == rejected + 1, "WbData outside the recovery mask rejected");
  check(bench.count(Port::Llc) == 0, "and not written");
  const ErrorLog& log = bench.model.error_log();
  check(log.valid && log.type == LOG_ACK && log.source == 2 && log.addr == shared && log.way == 0 && !log.region &&
            !log.overflow && log.logged == 1,
        "logged as type 6 with the sender and the block");
  check(bench.model.irq_status() == (1u << IRQ_REJECTED), "rejected class set in IRQ_STATUS");

  // Core 1 writes its dirty block back, inside the mask
  Message legal = hostile;
  legal.src = 1;
  legal.addr = dirty;
  legal.data.fill(0x1111);
  bench.model.response(bench.cycle++, legal);
  check(bench.model.counter(CNT_REJECT) == rejected + 1, "WbData inside the mask accepted");
  auto writes = bench.model.expectations(Port::Llc);
  check(writes.size() == 1 && writes[0].cmd.op == LLC_WRITE && writes[0].cmd.addr == dirty &&
            writes[0].cmd.data == legal.data,
        "and written to the LLC");
  send_llc(bench);
  for (int core = 0; core < kCores; ++core) bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], base, mask);
  check(bench.model.counter(CNT_REJECT) == rejected + 1, "every InvAck echoing the mask accepted");
  check(state(bench, shared) == "S{1,2}", "the block entry still tracks both sharers");

  // A third core reads block 0 from the LLC, which the rejected WbData never reached
  redecide(bench, bench.decision(gets, HIT_NONE), bench.cycle + 1);
  complete(bench, {{9, z}});
  bench.serve(OP_GETS, 3, shared, 1, HIT_BLOCK);
  check(state(bench, shared) == "S{1,2,3}", "a third sharer added, not " + state(bench, shared));
  finish("recovery WbData outside its mask", bench);
}

// Checks of the model that must fire, and the tracker shortage that excuses a lookup
void uncorrectable_negative() {
  {
    Bench bench;
    int set = 44;
    Addr a = bench.addr(set, 0x70, 0);
    own(bench, 1, a, 1);
    bench.model.inject(bench.cycle, set, 0, a, true, 1, EccFault::Body);
    bench.cycle += 2;
    Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x71, 0), 1);
    decide_at(bench, msg, bench.decision(msg, HIT_NONE), bench.cycle + 6);
    check(failed_with(bench, "does not recover the lost body"), "a decision that ignores an uncorrectable body is caught");
  }
  {
    Bench bench;
    int set = 44;
    Addr a = bench.addr(set, 0x70, 0);
    own(bench, 1, a, 1);
    bench.model.inject(bench.cycle, set, 0, a, true, 1, EccFault::Body);
    bench.cycle += 2;
    Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x71, 0), 1);
    decide_at(bench, msg, recovery(bench, msg, true, region_base(a, 3), 0x00ff), bench.cycle + 6);
    check(failed_with(bench, "names another entry"), "a recovery with a wrong mask is caught");
  }
  {
    Bench bench;
    int set = 44;
    Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x71, 0), 1);
    decide_at(bench, msg, key_loss(bench, msg), bench.cycle + 6);
    check(failed_with(bench, "knows no lost key"), "a lost way where nothing was injected is caught");
  }
  {
    Bench bench;
    bench.model.inject(bench.cycle, 44, 0, bench.addr(44, 0x70, 0), true, 1, EccFault::Single);
    check(failed_with(bench, "holds no region entry"), "an injection into an entry the model does not hold is caught");
  }
  std::printf("%-44s %s\n", "uncorrectable errors, checks that fire", "ok");

  // With nearly every tracker busy, a lookup may park and leave the way
  Bench bench;
  int set = 45;
  Addr a = bench.addr(set, 0x70, 0);
  own(bench, 1, a, 1);
  std::vector<std::pair<int, Addr>> busy;
  for (int index = 0; index < 61; ++index) {
    Addr fresh = bench.addr(100 + index, 0x80, 0);
    bench.issue(OP_GETS, index % kCores, fresh, 3, HIT_NONE);
    busy.push_back({index % kCores, fresh});
  }
  bench.send_all();
  bench.model.inject(bench.cycle, set, 0, a, true, 1, EccFault::Body);
  bench.cycle += 2;
  Message msg = bench.request(OP_GETS, 9, bench.addr(set, 0x71, 0), 1);
  Decision parked = bench.decision(msg, HIT_NONE);
  parked.parked = true;
  decide_at(bench, msg, parked, bench.cycle + 6);
  check(bench.failures.empty(), "a lookup that finds no free tracker may leave the uncorrectable way");
  for (const auto& [core, block] : busy) bench.ack(OP_COMPACK, core, block);
  redecide(bench, recovery(bench, msg, true, region_base(a, 3), region_group_mask(a, 3)), bench.cycle + 1);
  check(bench.failures.empty(), "a later lookup recovers it");
  int tracker = 9;
  send_recovery(bench, tracker);
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, tracker, bench.gens[tracker], region_base(a, 3), region_group_mask(a, 3));
  }
  redecide(bench, bench.decision(msg, HIT_NONE), bench.cycle + 1);
  complete(bench, {{9, msg.addr}});
  finish("recovery deferred by a tracker shortage", bench);
}

// Request trackers accept an answer only in a cycle after their snoop to that core left
void request_answers_after_snoop() {
  Bench bench;
  Addr a = bench.addr(46, 0x10, 0);
  own(bench, 1, a, 1);
  share(bench, 3, a, 1);
  check(state(bench, a) == "S{1,3}", "two sharers");
  bench.issue(OP_GETM, 2, a, 2, HIT_BLOCK);
  auto invs = bench.model.expectations(Port::Snoop);
  check(invs.size() == 2, "two Invs");
  int tracker = 12;
  int gen = bench.gens[tracker];
  Message to3 = invs[0].msg.dst == 3 ? invs[0].msg : invs[1].msg;
  Message to1 = invs[0].msg.dst == 1 ? invs[0].msg : invs[1].msg;
  to3.tracker = to1.tracker = tracker;
  to3.gen = to1.gen = gen;
  bench.txn_binding[invs[0].txn_id] = {tracker, gen};
  bench.model.snoop_out(bench.cycle++, to3);
  uint32_t rejected = bench.model.counter(CNT_REJECT);
  bench.ack_raw(OP_INVACK, 1, tracker, gen, a);
  check(bench.model.counter(CNT_REJECT) == rejected + 1 && bench.model.error_log().type == LOG_ACK,
        "InvAck before its Inv rejected as type 6");
  check(bench.model.awaits(a, 1), "and still awaited");
  bench.model.snoop_out(bench.cycle, to1);
  bench.ack_raw(OP_INVACK, 1, tracker, gen, a);
  check(bench.model.counter(CNT_REJECT) == rejected + 2, "InvAck in the cycle of its Inv rejected");
  bench.ack_raw(OP_INVACK, 1, tracker, gen, a);
  bench.ack_raw(OP_INVACK, 3, tracker, gen, a);
  check(bench.model.counter(CNT_REJECT) == rejected + 2 && bench.count(Port::Llc) == 1, "later InvAcks accepted");
  bench.addr_binding[a] = {tracker, gen};
  bench.send_all();
  bench.ack(OP_COMPACK, 2, a);

  // Forward: FwdData and FwdAck in the cycle of the FwdGetS are rejected
  bench.issue(OP_GETS, 4, a, 3, HIT_BLOCK);
  auto fwd = bench.model.expectations(Port::Snoop);
  check(fwd.size() == 1 && fwd[0].msg.opcode == OP_FWDGETS && fwd[0].msg.dst == 2, "FwdGetS to the owner");
  tracker = 13;
  gen = bench.gens[tracker];
  Message snoop = fwd[0].msg;
  snoop.tracker = tracker;
  snoop.gen = gen;
  bench.txn_binding[fwd[0].txn_id] = {tracker, gen};
  bench.model.snoop_out(bench.cycle, snoop);
  rejected = bench.model.counter(CNT_REJECT);
  Message data;
  data.opcode = OP_FWDDATA;
  data.src = 2;
  data.tracker = tracker;
  data.gen = gen;
  data.addr = a;
  data.has_data = true;
  bench.model.response(bench.cycle, data);
  bench.ack_raw(OP_FWDACK, 2, tracker, gen, a, 0, true);
  check(bench.model.counter(CNT_REJECT) == rejected + 2 && bench.count(Port::Llc) == 0,
        "FwdData and FwdAck in the cycle of the FwdGetS rejected");
  bench.model.response(bench.cycle++, data);
  bench.ack_raw(OP_FWDACK, 2, tracker, gen, a, 0, true);
  check(bench.model.counter(CNT_REJECT) == rejected + 2 && bench.count(Port::Llc) == 1, "later answers accepted");
  bench.addr_binding[a] = {tracker, gen};
  bench.send_all();
  bench.ack(OP_COMPACK, 4, a);
  finish("request answers after their snoop", bench);
}

// A flush step that finds an uncorrectable body recovers the entry in place of its eviction
void recovery_in_flush_walk() {
  Bench bench;
  int set = 50;
  Addr lost = bench.addr(set, 0x10, 1);
  Addr kept = bench.addr(set, 0x11, 2);
  own(bench, 1, lost, 1);
  own(bench, 2, kept, 1);
  bench.model.inject(bench.cycle, set, 4, lost, true, 1, EccFault::Body);
  bench.model.inject(bench.cycle, set, 7, kept, true, 2, EccFault::Single);
  bench.cycle += 2;
  Mode next;
  next.rlog = 2;
  check(bench.model.mode_write(bench.cycle++, next, false), "MODE write accepted");
  bench.model.tick(bench.cycle += 4);
  check(bench.count(Port::Snoop) == 2 && bench.model.counter(CNT_DIRINV) == 2, "two flush evictions planned");

  // The first step of the set recovers, the second evicts the other entry
  Decision step;
  step.set = set;
  step.recover = true;
  step.victim_region = true;
  step.victim_addr = region_base(lost, 3);
  step.victim_mask = region_group_mask(lost, 3);
  bench.model.decide(bench.cycle += 6, step);
  check(bench.failures.empty(), "recovering flush step accepted");
  check(bench.count(Port::Snoop) == 129 && bench.model.counter(CNT_DIRINV) == 129,
        "the eviction of the lost entry is replaced by 128 recovery BackInvs");
  check(bench.model.counter(CNT_UNCORR) == 1 && bench.model.counter(CNT_CORR) == 1, "both errors counted once");
  bench.model.decide(bench.cycle += 4, flush_step(set, true, region_base(kept, 3), 2));
  bench.model.decide(bench.cycle += 4, flush_step(set + 1, false, 0, 0));
  check(bench.model.counter(CNT_CORR) == 1 && bench.model.counter(CNT_UNCORR) == 1,
        "later steps read the set clean, CNT_CORR " + std::to_string(bench.model.counter(CNT_CORR)));
  check(bench.failures.size() == 1 && failed_with(bench, "does not hold"), "a step naming no entry is still caught");
  bench.failures.clear();

  // Every snoop answered after the recovery's hold, then the Flush
  bench.cycle += kRecoveryHold;
  std::map<uint64_t, int> trackers;
  int recovery_tracker = -1;
  int eviction_tracker = -1;
  for (const auto& exp : bench.model.expectations(Port::Snoop)) {
    if (!trackers.count(exp.txn_id)) trackers[exp.txn_id] = 20 + static_cast<int>(trackers.size());
    Message msg = send_flush_snoop(bench, exp, trackers[exp.txn_id], bench.cycle++);
    (msg.mask == region_group_mask(lost, 3) ? recovery_tracker : eviction_tracker) = msg.tracker;
  }
  check(trackers.size() == 2, "one tracker for the recovery, one for the eviction");
  for (int core = 0; core < kCores; ++core) {
    bench.ack_raw(OP_INVACK, core, recovery_tracker, bench.gens[recovery_tracker], region_base(lost, 3),
                  region_group_mask(lost, 3));
  }
  bench.ack_raw(OP_INVACK, 2, eviction_tracker, bench.gens[eviction_tracker], region_base(kept, 3), block_bit(kept));
  check(bench.model.active_transactions() == 0, "every flush transaction retired");
  LlcCommand flush;
  flush.op = LLC_FLUSH;
  bench.model.llc_request(bench.cycle++, flush);
  bench.model.flush_done(bench.cycle++);
  check(bench.model.commit(bench.cycle++), "the mode commits");
  finish("recovery in the flush walk", bench);
}

// Flush steps invalidate lost keys beside their evictions, and a lost key can outlast the mode change
void lost_keys_in_flush_walk() {
  Bench bench;
  int set = 51;
  Addr first = bench.addr(set, 0x10, 1);
  Addr second = bench.addr(set, 0x12, 0);
  Addr kept = bench.addr(set, 0x11, 2);
  own(bench, 1, first, 1);
  own(bench, 3, second, 1);
  own(bench, 2, kept, 1);
  bench.model.inject(bench.cycle, set, 4, first, true, 1, EccFault::Key);
  bench.model.inject(bench.cycle, set, 9, second, true, 3, EccFault::Key);
  bench.cycle += 2;
  Mode next;
  next.rlog = 2;
  check(bench.model.mode_write(bench.cycle++, next, false), "MODE write accepted");
  bench.model.tick(bench.cycle += 4);
  check(bench.count(Port::Snoop) == 1 && bench.model.counter(CNT_DIRINV) == 1, "one flush eviction planned");

  // The step of the set invalidates the lowest lost key and evicts the other entry
  Decision step = flush_step(set, true, region_base(kept, 3), 2);
  step.uncontained = true;
  bench.model.decide(bench.cycle += 6, step);
  check(bench.failures.empty(), "flush step beside a lost key accepted");
  check(bench.model.uncontained_blocks().size() == 2, "both lost entries are uncontained");
  bench.model.decide(bench.cycle += 4, flush_step(set + 1, false, 0, 0));
  check(bench.failures.size() == 1 && failed_with(bench, "does not hold"), "a step naming no entry is still caught");
  bench.failures.clear();

  // The set counts as empty with the second lost key left in it
  for (const auto& exp : bench.model.expectations(Port::Snoop)) {
    Message msg = send_flush_snoop(bench, exp, 20, bench.cycle++);
    bench.ack_raw(OP_INVACK, 2, 20, bench.gens[20], msg.addr, msg.mask);
  }
  check(bench.model.active_transactions() == 0, "every flush transaction retired");
  LlcCommand flush;
  flush.op = LLC_FLUSH;
  bench.model.llc_request(bench.cycle++, flush);
  bench.model.flush_done(bench.cycle++);
  check(bench.model.commit(bench.cycle++), "the mode commits");
  check(bench.model.set_occupancy(set) == 1, "the second lost key outlasts the mode change");

  // A later lookup of the set invalidates it and decides its own request
  Addr fresh = bench.addr(set, 0x30, 1);
  Message getm = bench.request(OP_GETM, 7, fresh, 1);
  decide_at(bench, getm, key_loss(bench, getm), bench.cycle + 6);
  check(bench.failures.empty(), "the lookup after the mode change invalidates the lost key");
  check(bench.model.set_occupancy(set) == 1, "only the new entry is left");
  complete(bench, {{7, fresh}});
  finish("lost keys in the flush walk", bench);
}

// A region whose block is being recovered locks the owner's region entry, so a foldable victim is evicted
void fold_target_under_recovery() {
  Bench bench;
  int set = 52;
  Addr base = bench.addr(set, 0x200, 0);
  Addr blk = bench.addr(set, 0x200, 2);
  Addr shared = bench.addr(set, 0x200, 3);
  own(bench, 1, base, 1);
  share(bench, 2, blk, 1);
  share(bench, 3, blk, 1);
  bench.serve(OP_GETM, 1, blk, 2, HIT_BLOCK);
  share(bench, 2, shared, 2);
  share(bench, 3, shared, 2);
  check(state(bench, blk) == "EM{1}" && state(bench, shared) == "S{2,3}", "setup: EM{1} and S{2,3} in core 1's region");
  for (int way = bench.model.set_occupancy(set); way < kWays; ++way) {
    own(bench, 20 + way, bench.addr(set, 0x400 + static_cast<uint32_t>(way), 0), 1);
  }
  check(bench.model.set_occupancy(set) == kWays, "set full");
  bench.model.inject(bench.cycle, set, 5, shared, false, -1, EccFault::Body);
  bench.cycle += 2;

  // Recover the shared block, then fill the freed way
  Addr first = bench.addr(set, 0x500, 0);
  Message gets = bench.request(OP_GETS, 50, first, 1);
  decide_at(bench, gets, recovery(bench, gets, false, shared, block_bit(shared)), bench.cycle + 6);
  redecide(bench, bench.decision(gets, HIT_NONE), bench.cycle + 1);

  // The next miss evicts the foldable block entry while the region is locked
  Addr second = bench.addr(set, 0x501, 0);
  Message getm = bench.request(OP_GETM, 51, second, 1);
  Decision d = bench.decision(getm, HIT_NONE);
  d.evict = true;
  d.victim_addr = blk;
  d.victim_owner = 1;
  decide_at(bench, getm, d, bench.cycle + 1);
  check(bench.failures.empty(), "evicting instead of folding into a region entry under recovery is accepted");
  auto llc = send_llc(bench);
  check(llc.size() == 2, "both misses served");
  int tracker = 33;
  auto sent = send_recovery(bench, tracker, shared);
  check(sent.size() == 128, "128 recovery BackInvs");
  for (const auto& msg : sent) {
    bench.ack_raw(OP_INVACK, msg.dst, tracker, bench.gens[tracker], shared, block_bit(shared));
  }
  bench.answer(bench.send_all());
  bench.ack(OP_COMPACK, 50, first);
  bench.ack(OP_COMPACK, 51, second);
  finish("fold target under recovery", bench);
}

// After a recovery takes core 1's region entry, core 1's block entry of that region stays, and its own Get is stale
void owner_get_after_recovery() {
  Bench bench;
  int set = 53;
  Addr blk = foldable_set(bench, set);
  Addr base = region_base(blk, 3);
  bench.model.inject(bench.cycle, set, 0, base, true, 1, EccFault::Body);
  bench.cycle += 2;
  Message fresh = bench.request(OP_PUTS, 70, bench.addr(set, 0x600, 0), 1);
  uint16_t mask = region_group_mask(base, 3) & static_cast<uint16_t>(~block_bit(blk));
  decide_at(bench, fresh, recovery(bench, fresh, true, base, mask), bench.cycle + 6);

  // Core 1 asks for its block while the recovery holds it, and waits
  Message gets = bench.request(OP_GETS, 1, blk, 3);
  Decision parked = bench.decision(gets, HIT_BLOCK);
  parked.parked = true;
  decide_at(bench, gets, parked, bench.cycle + 1);
  Decision put = bench.decision(fresh, HIT_NONE);
  put.stale = true;
  redecide(bench, put, bench.cycle + 1);
  check(bench.failures.empty(), "the Put of the recovery lookup is decided later as stale");

  int tracker = 44;
  auto sent = send_recovery(bench, tracker);
  for (const auto& msg : sent) {
    bench.ack_raw(OP_INVACK, msg.dst, tracker, bench.gens[tracker], base, mask);
  }
  check(bench.model.active_transactions() == 0 && state(bench, blk) == "EM{1}",
        "the block entry EM{1} of the recovered region stays, got " + state(bench, blk));

  // The waiting GetS and a later GetM from core 1 find core 1 recorded as owner
  uint32_t stale = bench.model.counter(CNT_STALE);
  Decision decided = bench.decision(gets, HIT_BLOCK);
  decided.stale = true;
  redecide(bench, decided, bench.cycle + 1);
  auto first = send_llc(bench);
  check(has_llc(first, LLC_READSEND, blk, 1, GRANT_E), "GetS from the recorded owner gets ReadSend E");
  bench.ack(OP_COMPACK, 1, blk);
  bench.issue(OP_GETM, 1, blk, 4, HIT_BLOCK, true);
  auto second = send_llc(bench);
  check(has_llc(second, LLC_READSEND, blk, 1, GRANT_M), "GetM from the recorded owner gets ReadSend M");
  bench.ack(OP_COMPACK, 1, blk);
  check(bench.model.counter(CNT_STALE) == stale + 2 && bench.model.error_log().valid, "both counted stale");
  check(state(bench, blk) == "EM{1}", "the record is unchanged");
  bench.send_all();
  finish("owner Get after a recovery", bench);
}

int main() {
  std::printf("reference model tests\n");
  gets_on_invalid();
  gets_on_invalid_plain();
  gets_on_shared();
  gets_on_owned_block(true);
  gets_on_owned_block(false);
  gets_on_region_bit();
  get_from_owner();
  getm_on_shared();
  getm_on_owned_block();
  getm_on_region_bit();
  upgrade_cases();
  upgrade_sole_sharer();
  put_cases();
  region_victim();
  region_victim_early_ack();
  fold_victim();
  evict_instead_of_fold_is_caught();
  lazy_merge_off_evicts();
  negative_cases();
  ingress_cases();
  generation_screening();
  mode_sequence();
  mode_sequence_complete();
  address_map();
  ecc_scrub_counts();
  ecc_close_lookups();
  ecc_rotation_and_rewrite();
  recovery_full_region();
  recovery_behind_grant();
  key_loss_uncontained();
  key_loss_negative();
  key_loss_full_set();
  key_loss_takes_the_write_back();
  body_and_key_together();
  body_and_key_without_tracker();
  body_and_key_read_again();
  recovery_writeback_outside_mask();
  uncorrectable_negative();
  request_answers_after_snoop();
  recovery_in_flush_walk();
  lost_keys_in_flush_walk();
  fold_target_under_recovery();
  owner_get_after_recovery();
  std::printf("%d checks, %d failed\n", g_checks, g_errors);
  std::printf("TEST %s\n", g_errors ? "FAILED" : "PASSED");
  return g_errors ? 1 : 0;
}
