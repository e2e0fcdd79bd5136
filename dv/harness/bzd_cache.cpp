// MESI private cache model

#include <cstdio>

#include "bzd_env.h"

namespace bzd {

namespace {

}  // namespace

LineState Cache::state(Addr addr) const {
  auto it = states_.find(addr);
  return it == states_.end() ? LineState::I : it->second;
}

int Cache::new_txn() {
  for (;;) {
    int txn = next_txn_++ & 0xff;
    if (!misses_.count(txn) && !puts_.count(txn) && !hostile_errors_.count(txn)) return txn;
  }
}

void Cache::send(Channel channel, Message msg, int latency) {
  msg.src = id_;
  if (channel != Channel::Data) msg.dst = env_.knobs.home_id;
  env_.mesh.send(channel, msg, latency);
}

void Cache::set_line(Addr addr, LineState next) {
  if (next == LineState::I) {
    states_.erase(addr);
    data_.erase(addr);
    touched_.erase(addr);
  } else {
    states_[addr] = next;
  }
  env_.line_changed(id_, addr);
}

void Cache::install(Addr addr, LineState next, const BlockData& data) {
  data_[addr] = data;
  touched_[addr] = env_.cycle();
  set_line(addr, next);
}

// Evict least recently used lines that have nothing outstanding
void Cache::make_room(Addr keep) {
  while (static_cast<int>(states_.size()) > env_.knobs.cache_lines) {
    Addr victim = 0;
    uint64_t oldest = UINT64_MAX;
    for (const auto& [addr, state] : states_) {
      if (addr == keep || busy(addr)) continue;
      uint64_t when = touched_[addr];
      if (when < oldest) {
        oldest = when;
        victim = addr;
      }
    }
    if (oldest == UINT64_MAX || !evict(victim)) return;
  }
}

// Check the block against the last store, then write a fresh value
void Cache::do_store(Addr addr, int word) {
  auto golden = env_.golden.emplace(addr, LlcBank::initial(addr)).first;
  if (data_[addr] != golden->second && !env_.exempt(addr)) {
    env_.fail("core " + std::to_string(id_) + " stores into block " + hex(addr) + " holding stale data");
  }
  data_[addr][word] = (static_cast<uint64_t>(id_) << 56) | env_.unique_value();
  golden->second = data_[addr];
  touched_[addr] = env_.cycle();
  if (state(addr) != LineState::M) set_line(addr, LineState::M);
}

bool Cache::load(Addr addr, int latency) {
  if (busy(addr)) return false;
  if (holds(addr)) {
    auto golden = env_.golden.emplace(addr, LlcBank::initial(addr)).first;
    if (data_[addr] != golden->second && !env_.exempt(addr)) {
      env_.fail("core " + std::to_string(id_) + " load of block " + hex(addr) + " does not return the last store");
    }
    touched_[addr] = env_.cycle();
    ++completed_;
    return true;
  }
  Miss miss;
  miss.txn = new_txn();
  miss.addr = addr;
  miss.opcode = OP_GETS;
  miss.issued = env_.cycle();
  misses_[miss.txn] = miss;
  misses_by_addr_[addr] = miss.txn;
  Message msg;
  msg.opcode = OP_GETS;
  msg.txn = miss.txn;
  msg.addr = addr;
  send(Channel::Request, msg, latency);
  return true;
}

bool Cache::store(Addr addr, int latency) {
  if (busy(addr)) return false;
  int word = env_.random(0, kBlockWords - 1);
  LineState current = state(addr);
  if (current == LineState::M || current == LineState::E) {
    do_store(addr, word);
    ++completed_;
    return true;
  }
  Miss miss;
  miss.txn = new_txn();
  miss.addr = addr;
  miss.opcode = current == LineState::S ? OP_UPGRADE : OP_GETM;
  miss.store = true;
  miss.word = word;
  miss.issued = env_.cycle();
  misses_[miss.txn] = miss;
  misses_by_addr_[addr] = miss.txn;
  Message msg;
  msg.opcode = miss.opcode;
  msg.txn = miss.txn;
  msg.addr = addr;
  send(Channel::Request, msg, latency);
  return true;
}

bool Cache::evict(Addr addr, int latency) {
  if (busy(addr) || !holds(addr)) return false;
  LineState current = state(addr);
  Writeback wb;
  wb.txn = new_txn();
  wb.opcode = current == LineState::S ? OP_PUTS : current == LineState::E ? OP_PUTE : OP_PUTM;
  wb.data = data_[addr];
  wb.dirty = current == LineState::M;
  wb.issued = env_.cycle();
  writebacks_[addr] = wb;
  puts_[wb.txn] = addr;
  Message msg;
  msg.opcode = wb.opcode;
  msg.txn = wb.txn;
  msg.addr = addr;
  if (wb.opcode == OP_PUTM) {
    msg.has_data = true;
    msg.data = wb.data;
  }
  set_line(addr, LineState::I);
  send(Channel::Request, msg, latency);
  return true;
}

bool Cache::evict_any() {
  std::vector<Addr> candidates;
  for (const auto& [addr, state] : states_) {
    if (!busy(addr)) candidates.push_back(addr);
  }
  if (candidates.empty()) return false;
  return evict(candidates[static_cast<size_t>(env_.random(0, static_cast<int>(candidates.size()) - 1))]);
}

// A Put that the directory cannot match: the line, if any, stays as it is
bool Cache::hostile_put(Addr addr, int opcode, int latency) {
  if (busy(addr)) return false;
  Writeback wb;
  wb.txn = new_txn();
  wb.opcode = opcode;
  wb.hostile = true;
  wb.issued = env_.cycle();
  for (int word = 0; word < kBlockWords; ++word) wb.data[word] = 0xbad0000000000000ULL | env_.unique_value();
  writebacks_[addr] = wb;
  puts_[wb.txn] = addr;
  Message msg;
  msg.opcode = opcode;
  msg.txn = wb.txn;
  msg.addr = addr;
  if (opcode == OP_PUTM) {
    msg.has_data = true;
    msg.data = wb.data;
  }
  send(Channel::Request, msg, latency);
  return true;
}

// An Upgrade from a core that holds nothing is served as GetM
bool Cache::hostile_upgrade(Addr addr, int latency) {
  if (busy(addr) || holds(addr)) return false;
  Miss miss;
  miss.txn = new_txn();
  miss.addr = addr;
  miss.opcode = OP_UPGRADE;
  miss.store = true;
  miss.word = env_.random(0, kBlockWords - 1);
  miss.issued = env_.cycle();
  misses_[miss.txn] = miss;
  misses_by_addr_[addr] = miss.txn;
  Message msg;
  msg.opcode = OP_UPGRADE;
  msg.txn = miss.txn;
  msg.addr = addr;
  send(Channel::Request, msg, latency);
  return true;
}

void Cache::receive(const Message& msg) {
  switch (msg.opcode) {
    case OP_INV:
    case OP_BACKINV:
    case OP_FWDGETS:
    case OP_FWDGETM: snoop(msg); break;
    case OP_DATA: fill(msg, false); break;
    case OP_GRANTM: fill(msg, true); break;
    case OP_PUTACK: {
      auto it = puts_.find(msg.txn);
      if (it == puts_.end() || it->second != msg.addr) {
        env_.fail("core " + std::to_string(id_) + " got a PutAck for no outstanding Put: " + msg.str());
        return;
      }
      env_.put_acked(id_, msg.txn, msg.addr);
      writebacks_.erase(it->second);
      puts_.erase(it);
      ++completed_;
      env_.note_progress();
      break;
    }
    case OP_ERROR: {
      auto hostile = hostile_errors_.find(msg.txn);
      if (hostile != hostile_errors_.end() && hostile->second.first == msg.addr) {
        if (msg.err_code != hostile->second.second) {
          env_.fail("core " + std::to_string(id_) + " got error code " + std::to_string(msg.err_code) + ", expected " +
                    std::to_string(hostile->second.second) + ": " + msg.str());
        }
        hostile_errors_.erase(hostile);
        break;
      }
      serve_elsewhere(msg);
      break;
    }
    default: env_.fail("core " + std::to_string(id_) + " received " + msg.str());
  }
}

// A request that a mode change sent to another home. That home is a stand-in that serves it from memory at
// once, so the cache keeps no copy and the block leaves the test's view.
void Cache::serve_elsewhere(const Message& error) {
  std::string who = "core " + std::to_string(id_) + " ";
  auto miss = misses_.find(error.txn);
  auto put = puts_.find(error.txn);
  bool is_miss = miss != misses_.end() && miss->second.addr == error.addr;
  bool is_put = put != puts_.end() && put->second == error.addr;
  if (!is_miss && !is_put) {
    env_.fail(who + "got an Error for nothing outstanding: " + error.str());
    return;
  }
  if (error.err_code != ERRC_HOME) env_.fail(who + "got an Error for a legal request: " + error.str());
  const Mode& mode = env_.model.mode();
  if (map_address(error.addr, mode.rlog, mode.hash).home == env_.knobs.home_id) {
    env_.fail(who + "got Error (wrong home) for a block that the applied mode maps to this slice: " + error.str());
  }
  Addr addr = error.addr;
  ++completed_;
  ++env_.stats.rerouted;
  if (is_put) {
    auto wb = writebacks_.find(addr);
    if (wb != writebacks_.end() && wb->second.dirty && !wb->second.hostile) {
      env_.fail(who + "Put of " + hex(addr) + " answered with wrong home while its dirty data was never taken");
    }
    writebacks_.erase(addr);
    puts_.erase(put);
    return;
  }
  Miss served = miss->second;
  misses_by_addr_.erase(addr);
  misses_.erase(miss);
  if (holds(addr)) set_line(addr, LineState::I);
  auto golden = env_.golden.emplace(addr, LlcBank::initial(addr)).first;
  BlockData memory = env_.llc.read(addr);
  if (memory != golden->second && !env_.exempt(addr)) {
    env_.fail(who + "re-sent " + opcode_name(served.opcode) + " of " + hex(addr) +
              " finds memory without the last store after the flush");
  }
  if (served.store) {
    memory[served.word] = (static_cast<uint64_t>(id_) << 56) | env_.unique_value();
    golden->second = memory;
    env_.llc.poke(addr, memory);
  }
}

// A request that ingress must reject, answered with Error to this core
bool Cache::hostile_request(Message msg, int err_code) {
  msg.txn = new_txn();
  hostile_errors_[msg.txn] = {msg.addr, err_code};
  send(Channel::Request, msg);
  return true;
}

// A block that an Inv took from this core, for an Upgrade from a former sharer
bool Cache::former_sharer_line(Addr& addr) const {
  for (auto it = former_.rbegin(); it != former_.rend(); ++it) {
    if (!busy(*it) && !holds(*it)) {
      addr = *it;
      return true;
    }
  }
  return false;
}

// Drop every line and request, as a reset of the slice does
void Cache::drop_all() {
  std::vector<Addr> held;
  for (const auto& [addr, state] : states_) held.push_back(addr);
  for (Addr addr : held) set_line(addr, LineState::I);
  misses_.clear();
  misses_by_addr_.clear();
  puts_.clear();
  writebacks_.clear();
  hostile_errors_.clear();
  former_.clear();
}

void Cache::fill(const Message& msg, bool grant_only) {
  auto it = misses_.find(msg.txn);
  if (it == misses_.end() || it->second.addr != msg.addr) {
    env_.fail("core " + std::to_string(id_) + " got a grant for no outstanding request: " + msg.str());
    return;
  }
  Miss miss = it->second;
  Addr addr = miss.addr;
  std::string who = "core " + std::to_string(id_) + " ";
  if (grant_only) {
    if ((miss.opcode != OP_UPGRADE || state(addr) != LineState::S) && !env_.exempt(addr)) {
      env_.fail(who + "got GrantM without an Upgrade from S: " + msg.str());
    }
    if (msg.grant != GRANT_M) env_.fail(who + "got GrantM without grant M");
    set_line(addr, LineState::M);
  } else {
    bool want_m = miss.opcode != OP_GETS;
    bool grant_ok = want_m ? msg.grant == GRANT_M : (msg.grant == GRANT_S || msg.grant == GRANT_E);
    if (!grant_ok) env_.fail(who + "got a grant that does not fit its " + opcode_name(miss.opcode) + ": " + msg.str());
    auto golden = env_.golden.emplace(addr, LlcBank::initial(addr)).first;
    if (msg.data != golden->second && !env_.exempt(addr)) {
      env_.fail(who + opcode_name(miss.opcode) + " of block " + hex(addr) + " returned data that is not the last store");
    }
    LineState next = msg.grant == GRANT_M ? LineState::M : msg.grant == GRANT_E ? LineState::E : LineState::S;
    install(addr, next, msg.data);
  }
  if (miss.store) do_store(addr, miss.word);

  // Acknowledge the grant
  Message ack;
  ack.opcode = OP_COMPACK;
  ack.tracker = msg.tracker;
  ack.gen = msg.gen;
  ack.addr = addr;
  send(Channel::ResponseIn, ack);
  if (env_.knobs.hostile_rate > 0 && env_.chance(env_.knobs.hostile_rate)) {
    ack.src = id_;
    ack.dst = env_.knobs.home_id;
    env_.schedule_duplicate(ack, env_.random(1, 1000));
  }
  misses_by_addr_.erase(addr);
  misses_.erase(it);
  ++completed_;
  uint64_t took = env_.cycle() - miss.issued;
  if (took > env_.stats.max_completion) env_.stats.max_completion = took;
  make_room(addr);
}

void Cache::snoop(const Message& msg) {
  Addr addr = msg.addr;
  std::string who = "core " + std::to_string(id_) + " ";
  Message ack;
  ack.tracker = msg.tracker;
  ack.gen = msg.gen;
  ack.addr = addr;
  ack.mask = msg.mask;

  auto data_to = [&](int grant, const BlockData& data) {
    Message out;
    out.opcode = OP_DATA;
    out.src = id_;
    out.dst = msg.requester;
    out.txn = msg.txn;
    out.tracker = msg.tracker;
    out.gen = msg.gen;
    out.addr = addr;
    out.grant = grant;
    out.has_data = true;
    out.data = data;
    env_.mesh.send(Channel::Data, out);
  };
  auto to_home = [&](int opcode, Addr block, const BlockData& data) {
    Message out;
    out.opcode = opcode;
    out.tracker = msg.tracker;
    out.gen = msg.gen;
    out.addr = block;
    out.has_data = true;
    out.data = data;
    send(Channel::ResponseIn, out);
  };

  switch (msg.opcode) {
    case OP_INV: {
      LineState current = state(addr);
      if ((current == LineState::E || current == LineState::M) && !env_.exempt(addr)) {
        env_.fail(who + "got Inv while holding E or M: " + msg.str());
      }
      if (current != LineState::I) {
        set_line(addr, LineState::I);
        former_.push_back(addr);
        if (former_.size() > 8) former_.erase(former_.begin());
      }
      ack.opcode = OP_INVACK;
      break;
    }
    case OP_BACKINV: {
      for (int index = 0; index < kGroupBlocks; ++index) {
        if (!((msg.mask >> index) & 1)) continue;
        Addr block = group_base(addr) + static_cast<Addr>(index);
        auto wb = writebacks_.find(block);
        if (state(block) == LineState::M) {
          to_home(OP_WBDATA, block, data_[block]);
        } else if (wb != writebacks_.end() && wb->second.dirty) {
          to_home(OP_WBDATA, block, wb->second.data);
          wb->second.dirty = false;
        }
        if (holds(block)) set_line(block, LineState::I);
      }
      ack.opcode = OP_INVACK;
      break;
    }
    case OP_FWDGETS:
    case OP_FWDGETM: {
      bool exclusive = msg.opcode == OP_FWDGETM;
      LineState current = state(addr);
      auto wb = writebacks_.find(addr);
      ack.opcode = OP_FWDACK;
      ack.mask = 0;
      if (current == LineState::E || current == LineState::M) {
        data_to(exclusive ? GRANT_M : GRANT_S, data_[addr]);
        if (!exclusive && current == LineState::M) to_home(OP_FWDDATA, addr, data_[addr]);
        set_line(addr, exclusive ? LineState::I : LineState::S);
        ack.data_sent = true;
      } else if (wb != writebacks_.end() && wb->second.dirty) {
        data_to(exclusive ? GRANT_M : GRANT_S, wb->second.data);
        if (!exclusive) to_home(OP_FWDDATA, addr, wb->second.data);
        wb->second.dirty = false;
        ack.data_sent = true;
      } else if (current == LineState::S && !env_.exempt(addr)) {
        env_.fail(who + "got a forward while holding only S: " + msg.str());
      }
      break;
    }
    default: break;
  }
  send(Channel::ResponseIn, ack);
  if (env_.knobs.hostile_rate > 0 && env_.chance(env_.knobs.hostile_rate * 2)) {
    ack.src = id_;
    ack.dst = env_.knobs.home_id;
    env_.schedule_duplicate(ack, env_.random(1, 1000));
  }
}

void Cache::check_idle() const {
  for (const auto& [txn, miss] : misses_) {
    env_.fail("core " + std::to_string(id_) + " still waits for its " + opcode_name(miss.opcode) + " of " +
              hex(miss.addr) + " issued in cycle " + std::to_string(miss.issued));
  }
  for (const auto& [txn, addr] : puts_) {
    env_.fail("core " + std::to_string(id_) + " still waits for the PutAck of " + hex(addr));
  }
  for (const auto& [txn, expected] : hostile_errors_) {
    env_.fail("core " + std::to_string(id_) + " never got the Error for its hostile request to " +
              hex(expected.first));
  }
}

}  // namespace bzd
