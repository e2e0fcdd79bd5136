// Brazos-DIR top-level harness

#include "bzd_env.h"

#include <algorithm>
#include <cstdio>

#include "Vbzd_top.h"
#include "Vbzd_top__Dpi.h"
#include "bzd_regs.h"
#include "svdpi.h"
#include "verilated.h"

namespace bzd {

bool verbose = false;
bool start_mode_set = false;
Mode start_mode;

const char* hostile_name(int kind) {
  static const char* names[kNumHostileKinds] = {"reserved opcode",
                                                 "wrong class",
                                                 "requester out of range",
                                                 "misrouted address",
                                                 "reserved opcode on response in",
                                                 "wrong class on response in",
                                                 "source out of range on response in",
                                                 "ack from a core never snooped",
                                                 "PutM from a non-owner",
                                                 "Upgrade from a non-sharer",
                                                 "duplicate ack",
                                                 "duplicate ack after tracker reuse"};
  return names[kind];
}

namespace {

Env* g_env = nullptr;
int slice_to_screen_max = 0;
int slice_stall_max = 0;
int llc_wait_max = 0;
int llc_waits_over_bound = 0;

Flit read_flit(const VlWide<4>& wide) {
  Flit flit = 0;
  for (int word = 3; word >= 0; --word) flit = (flit << 32) | wide[word];
  return flit;
}

void write_flit(VlWide<4>& wide, Flit flit) {
  for (int word = 0; word < 4; ++word) wide[word] = static_cast<uint32_t>(flit >> (32 * word));
}

BlockData read_block(const VlWide<16>& wide) {
  BlockData data{};
  for (int word = 0; word < kBlockWords; ++word) {
    data[word] = (uint64_t{wide[2 * word + 1]} << 32) | wide[2 * word];
  }
  return data;
}

// SECDED code of the array. Data bit i takes the i-th odd-weight column of weight 3 and above, in order of weight
// and then of value, and check bit j has the column 1 << j.
class Secded {
 public:
  explicit Secded(int data_bits) : data_bits_(data_bits) {
    int r = 1;
    while ((1 << r) < data_bits + r + 1) ++r;
    check_bits_ = r + 1;
    for (int weight = 3; static_cast<int>(columns_.size()) < data_bits; weight += 2) {
      for (uint32_t value = 0; value < (1u << check_bits_); ++value) {
        if (__builtin_popcount(value) == weight && static_cast<int>(columns_.size()) < data_bits) {
          columns_.push_back(value);
        }
      }
    }
  }

  int width() const { return data_bits_ + check_bits_; }

  // Correct a codeword in place, data bits first and check bits above them
  EccResult decode(std::vector<int>& code) const {
    uint32_t syndrome = 0;
    for (int bit = 0; bit < check_bits_; ++bit) syndrome |= static_cast<uint32_t>(code[data_bits_ + bit] & 1) << bit;
    for (int bit = 0; bit < data_bits_; ++bit) {
      if (code[bit]) syndrome ^= columns_[bit];
    }
    if (syndrome == 0) return EccResult::Clean;
    if (__builtin_popcount(syndrome) == 1) return EccResult::Corrected;
    for (int bit = 0; bit < data_bits_; ++bit) {
      if (columns_[bit] == syndrome) {
        code[bit] ^= 1;
        return EccResult::Corrected;
      }
    }
    return EccResult::Uncorrectable;
  }

 private:
  int data_bits_;
  int check_bits_ = 0;
  std::vector<uint32_t> columns_;
};

const Secded& key_code() {
  static const Secded code(27);
  return code;
}

const Secded& body_code() {
  static const Secded code(129);
  return code;
}

// Word bits of the three codewords
constexpr int kKeyABit = 0;
constexpr int kKeyBBit = 34;
constexpr int kBodyBit = 68;
constexpr int kEntryBits = 206;

int array_bank(int set) { return (set ^ (set >> 2) ^ (set >> 4) ^ (set >> 6) ^ (set >> 8)) & 3; }

int array_row(int set) { return (set >> 2) & 0xff; }

const char* ecc_result_name(EccResult result) {
  switch (result) {
    case EccResult::Clean: return "clean";
    case EccResult::Corrected: return "corrected";
    default: return "uncorrectable";
  }
}

const char* fault_name(EccFault fault) {
  switch (fault) {
    case EccFault::Single: return "single bit";
    case EccFault::KeyCopy: return "two bits in one key copy";
    case EccFault::Body: return "two body bits";
    default: return "two bits in each key copy";
  }
}

uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  return value ^ (value >> 33);
}

}  // namespace

std::string WayContents::str() const {
  std::string text = std::string("key A ") + ecc_result_name(key_a) + ", key B " + ecc_result_name(key_b) + ", body " +
                     ecc_result_name(body);
  if (key_lost) return text + ", key lost";
  if (!valid) return text + ", invalid";
  if (region) return text + ", region " + hex(addr) + " owner " + std::to_string(owner) + " presence " + hex(presence);
  return text + ", block " + hex(addr) + (em ? " EM, " : " S, ") + std::to_string(sharers.count()) + " sharers";
}

// Hexadecimal text of a value, for messages
std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Mesh

int Mesh::latency(Channel channel, int src, int dst) {
  const Knobs& knobs = env_.knobs;
  int home = knobs.home_id;
  int hops = std::abs(src % 16 - dst % 16) + std::abs(src / 16 - dst / 16);
  int cycles = knobs.mesh_base + knobs.mesh_hop * hops;
  if (knobs.mesh_jitter > 0) cycles += env_.random(0, knobs.mesh_jitter);
  switch (channel) {
    case Channel::Request:
    case Channel::ResponseIn: cycles += knobs.extra_to_home[src]; break;
    case Channel::Snoop: cycles += knobs.extra_from_home[dst]; break;
    case Channel::ResponseOut: cycles += knobs.extra_from_home[dst] + knobs.extra_response_out[dst]; break;
    case Channel::Data:
      cycles += src == home ? knobs.extra_from_home[dst] : knobs.extra_core_to_core[src];
      break;
  }
  return std::max(1, cycles);
}

// An acknowledgement, or data ahead of one, reaches the response port no later than kAckArrivalLimit cycles after
// the snoop or grant that it answers left the slice. The mesh drops as much of the core's extra delay and jitter as
// that needs, but never goes below the hop latency. Messages that the core sent earlier move forward with it, to
// keep the core's order.
void Mesh::send(Channel channel, const Message& msg, int latency_override) {
  int src = msg.src;
  int dst = msg.dst;
  int cycles = latency_override >= 0 ? latency_override : latency(channel, src, dst);
  uint64_t now = env_.cycle();
  uint64_t& last = channel_time_[{src, dst, static_cast<int>(channel)}];
  uint64_t time = std::max(now + static_cast<uint64_t>(cycles), last);
  Event event{time, 0, channel, msg, Timing{now, 0, UINT64_MAX}};

  uint64_t origin = 0;
  if (channel == Channel::ResponseIn && env_.ack_delay.origin(msg, &origin)) {
    event.timing.due = origin + kAckDelayLimit;
    int hops = std::abs(src % 16 - dst % 16) + std::abs(src / 16 - dst / 16);
    uint64_t fastest = now + static_cast<uint64_t>(std::max(1, env_.knobs.mesh_base + env_.knobs.mesh_hop * hops));
    uint64_t latest = std::max(origin + kAckArrivalLimit, fastest);
    if (latency_override < 0 && time > latest) {
      time = latest;
      event.time = time;
      std::deque<Event>& flight = to_response_[src];
      for (Event& earlier : flight) {
        if (earlier.time <= time) continue;
        withdrawn_.insert(earlier.seq);
        earlier.time = time;
        earlier.seq = seq_++;
        events_.push(earlier);
      }
    }
  }
  last = time;
  push(event);
}

void Mesh::push(Event event) {
  event.seq = seq_++;
  if (event.channel == Channel::ResponseIn) to_response_[event.msg.src].push_back(event);
  events_.push(event);
}

void Mesh::clear() {
  events_ = {};
  channel_time_.clear();
  to_response_.clear();
  withdrawn_.clear();
  request_port.clear();
  response_port.clear();
  response_timing_.clear();
}

void Mesh::deliver(uint64_t now) {
  while (!events_.empty() && events_.top().time <= now) {
    Event event = events_.top();
    events_.pop();
    if (withdrawn_.erase(event.seq)) continue;
    switch (event.channel) {
      case Channel::Request: request_port.push_back(event.msg); break;
      case Channel::ResponseIn: {
        std::deque<Event>& flight = to_response_[event.msg.src];
        auto sent = std::find_if(flight.begin(), flight.end(), [&](const Event& each) { return each.seq == event.seq; });
        if (sent != flight.end()) flight.erase(sent);
        if (flight.empty()) to_response_.erase(event.msg.src);
        event.timing.arrived = now;
        response_port.push_back(event.msg);
        response_timing_.push_back(event.timing);
        response_order_stale_ = true;
        break;
      }
      default: env_.caches[event.msg.dst]->receive(event.msg); break;
    }
  }
  longest_response_queue_ = std::max(longest_response_queue_, response_port.size());
  if (response_order_stale_) order_response_port();
}

// The port serves the message due first, and a core's earlier messages ahead of it. It moves the head of the core
// whose queued messages hold the earliest due cycle to the front, and keeps the order of everything else.
void Mesh::order_response_port() {
  response_order_stale_ = false;
  if (response_port.size() < 2) return;
  std::map<int, uint64_t> due;
  for (size_t index = 0; index < response_port.size(); ++index) {
    auto [it, added] = due.emplace(response_port[index].src, response_timing_[index].due);
    if (!added) it->second = std::min(it->second, response_timing_[index].due);
  }
  size_t best = 0;
  uint64_t best_due = due[response_port.front().src];
  std::set<int> seen;
  for (size_t index = 0; index < response_port.size(); ++index) {
    int src = response_port[index].src;
    if (!seen.insert(src).second) continue;
    if (due[src] < best_due) {
      best = index;
      best_due = due[src];
    }
  }
  if (best == 0) return;
  Message msg = response_port[best];
  Timing timing = response_timing_[best];
  response_port.erase(response_port.begin() + static_cast<long>(best));
  response_timing_.erase(response_timing_.begin() + static_cast<long>(best));
  response_port.push_front(msg);
  response_timing_.push_front(timing);
}

Mesh::Timing Mesh::pop_response() {
  Timing timing = response_timing_.empty() ? Timing{} : response_timing_.front();
  response_port.pop_front();
  if (!response_timing_.empty()) response_timing_.pop_front();
  response_order_stale_ = true;
  return timing;
}

// LLC bank

BlockData LlcBank::initial(Addr addr) {
  BlockData data{};
  for (int word = 0; word < kBlockWords; ++word) data[word] = mix(addr * 8 + static_cast<uint64_t>(word));
  return data;
}

BlockData LlcBank::read(Addr addr) const {
  auto it = memory_.find(addr);
  return it == memory_.end() ? initial(addr) : it->second;
}

void LlcBank::accept(uint64_t now, const LlcCommand& cmd) {
  const Knobs& knobs = env_.knobs;
  uint64_t time = now + static_cast<uint64_t>(env_.random(knobs.llc_latency_min, knobs.llc_latency_max));
  if (cmd.op == LLC_FLUSH) {
    if (writes_outstanding_) env_.fail("Flush sent before every Write has its WriteDone");
    time = std::max(time, last_time_ + 1);
  } else {
    uint64_t& block = block_time_[cmd.addr];
    time = std::max(time, block);
    block = time;
  }
  last_time_ = std::max(last_time_, time);
  if (cmd.op == LLC_WRITE) ++writes_outstanding_;
  pending_.push(Command{time, seq_++, cmd});
}

void LlcBank::step(uint64_t now) {
  while (!pending_.empty() && pending_.top().time <= now) {
    LlcCommand cmd = pending_.top().cmd;
    pending_.pop();
    switch (cmd.op) {
      case LLC_READSEND: {
        Message data;
        data.opcode = OP_DATA;
        data.src = env_.knobs.home_id;
        data.dst = cmd.core;
        data.txn = cmd.txn;
        data.tracker = cmd.tracker;
        data.gen = cmd.gen;
        data.addr = cmd.addr;
        data.grant = cmd.grant;
        data.has_data = true;
        data.data = read(cmd.addr);
        env_.mesh.send(Channel::Data, data);
        break;
      }
      case LLC_WRITE:
        memory_[cmd.addr] = cmd.data;
        responses_.push_back({LLCR_WRITE_DONE, cmd.addr});
        break;
      case LLC_FLUSH: responses_.push_back({LLCR_FLUSH_DONE, 0}); break;
      default: break;
    }
  }
}

// APB

void ApbDriver::drive(Vbzd_top& top) {
  cycle_driven_ = phase_ == 0 && !cycles_.empty();
  if (cycle_driven_) {
    const Cycle& pins = cycles_.front();
    top.psel = pins.select;
    top.penable = pins.enable;
    top.pwrite = pins.write;
    top.paddr = pins.addr;
    top.pwdata = pins.data;
    top.pstrb = pins.strobe;
    top.pprot = pins.prot;
    return;
  }
  if (phase_ == 0 && !queue_.empty()) phase_ = 1;
  else if (phase_ == 1) phase_ = 2;
  if (phase_ == 0) {
    top.psel = 0;
    top.penable = 0;
    return;
  }
  const Access& access = queue_.front();
  top.psel = 1;
  top.penable = phase_ == 2;
  top.pwrite = access.write;
  top.paddr = access.addr;
  top.pwdata = access.data;
  top.pstrb = 0xf;
  top.pprot = 0;
}

void ApbDriver::sample(Vbzd_top& top, bool in_reset) {
  if (cycle_driven_) {
    Cycle pins = std::move(cycles_.front());
    cycles_.pop_front();
    cycle_driven_ = false;
    if (pins.seen) pins.seen({top.prdata, top.pready != 0, top.pslverr != 0, in_reset});
    return;
  }
  if (in_reset || phase_ != 2 || !top.pready) return;
  Access access = queue_.front();
  queue_.pop_front();
  phase_ = 0;
  if (access.done) access.done(top.prdata, top.pslverr);
}

// Environment

Env::Env(const Knobs& knobs_in, uint64_t seed, const std::string& name)
    : knobs(knobs_in),
      model(knobs_in.home_id, knobs_in.mode),
      mesh(*this),
      llc(*this),
      context_(new VerilatedContext),
      name_(name),
      rng_(seed) {
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));

  // Take +verilator+rand+reset from the default context, which alone parsed the command line. The thread's context
  // can be an earlier environment's, already destroyed.
  context_->randReset(Verilated::defaultContextp()->randReset());
  top_.reset(new Vbzd_top(context_.get()));
  for (int core = 0; core < kCores; ++core) caches.emplace_back(new Cache(*this, core));
  model.on_failure([this](const std::string& text) { fail("model: " + text); });
  model.on_match([this](const MatchInfo& info) {
    note_progress();
    if (!info.first_of_request || info.accepted == 0) return;
    if (message_flits(info.request_opcode) != 1) return;
    uint64_t valid = info.port == Port::Llc ? llc_valid_since_ : info.cycle;
    int busy = 0;
    if (info.port == Port::Llc) {
      for (auto it = llc_transfer_cycles_.rbegin(); it != llc_transfer_cycles_.rend() && *it >= info.accepted; ++it) {
        if (*it < valid) ++busy;
      }
    }
    stats.first_flit.push_back({static_cast<int>(valid - info.accepted), busy, info.port});
  });
  g_env = this;
}

Env::~Env() {
  top_->final();
  g_env = nullptr;
}

void Env::fail(const std::string& what) {
  ++failures_;
  if (failures_ <= 25) std::printf("ERROR %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, what.c_str());
  if (failures_ == 25) std::printf("ERROR %s: further errors suppressed\n", name_.c_str());
}

bool Env::irq() const { return top_->irq != 0; }

bool Env::reset_walk_done() const { return !in_reset_ && cycle_ >= reset_done_ + kResetWalkCycles; }

void Env::reset(int cycles) {
  in_reset_ = true;
  for (int cycle = 0; cycle < cycles; ++cycle) step();
  in_reset_ = false;
  reset_done_ = cycle_;
  snoop_credits_ = kSnoopCredits;
  response_credits_ = kResponseCredits;
  note_progress();
}

void Env::trace(const Decision& decision) { traces_.push_back(decision); }

// A block index beyond the region moves into the upper field, so the block stays in this home and set
Addr Env::address(int set, uint32_t upper, int rbi) const {
  int rlog = model.mode().rlog;
  if (rbi >= (1 << rlog)) {
    upper = (upper << (4 - rlog)) | static_cast<uint32_t>(rbi >> rlog);
    rbi &= (1 << rlog) - 1;
  }
  return make_address(upper, set, knobs.home_id, rbi, rlog, model.mode().hash);
}

void Env::drive_inputs() {
  Vbzd_top& top = *top_;
  top.rst_n = !in_reset_;
  top.home_id = knobs.home_id;

  // Request in and response in, one message at a time
  if (!request_in_.active && !mesh.request_port.empty() && !in_reset_) {
    request_in_.msg = mesh.request_port.front();
    mesh.request_port.pop_front();
    request_in_.flits = encode_message(request_in_.msg);
    request_in_.next = 0;
    request_in_.active = true;
  }
  if (!response_in_.active && !mesh.response_port.empty() && !in_reset_) {
    response_in_.msg = mesh.response_port.front();
    response_in_.timing = mesh.pop_response();
    response_in_.flits = encode_message(response_in_.msg);
    response_in_.next = 0;
    response_in_.active = true;
    response_in_.offered = cycle_;
    response_in_.refused = 0;
  }
  top.req_in_valid = request_in_.active;
  top.req_in_head = request_in_.active && request_in_.next == 0;
  top.req_in_tail = request_in_.active && request_in_.next + 1 == request_in_.flits.size();
  write_flit(top.req_in_flit, request_in_.active ? request_in_.flits[request_in_.next] : 0);
  top.rsp_in_valid = response_in_.active;
  top.rsp_in_head = response_in_.active && response_in_.next == 0;
  top.rsp_in_tail = response_in_.active && response_in_.next + 1 == response_in_.flits.size();
  write_flit(top.rsp_in_flit, response_in_.active ? response_in_.flits[response_in_.next] : 0);

  // Credits, at most one per port per cycle
  snoop_credit_pin_ = !in_reset_ && !snoop_credit_times_.empty() && snoop_credit_times_.front() <= cycle_;
  if (snoop_credit_pin_) snoop_credit_times_.pop_front();
  response_credit_pin_ = !in_reset_ && !response_credit_times_.empty() && response_credit_times_.front() <= cycle_;
  if (response_credit_pin_) response_credit_times_.pop_front();
  top.snp_out_credit = snoop_credit_pin_;
  top.rsp_out_credit = response_credit_pin_;

  // LLC bank
  llc_ready_ = !in_reset_ && chance(knobs.llc_ready_rate);

  // Accept a command that has been refused for the bound's number of cycles
  if (!in_reset_ && knobs.llc_stall_bound >= 0 && llc_valid_prev_ &&
      cycle_ - llc_valid_since_ >= static_cast<uint64_t>(knobs.llc_stall_bound)) {
    llc_ready_ = true;
  }
  top.llc_req_ready = llc_ready_;
  top.llc_rsp_valid = !in_reset_ && llc.response_valid();
  top.llc_rsp_op = llc.response_valid() ? llc.response().first : 0;
  top.llc_rsp_addr = llc.response_valid() ? llc.response().second : 0;

  drive_raw(top);
  apb.drive(top);
}

void Env::sample_outputs() {
  Vbzd_top& top = *top_;
  sample_ = Sample{};
  if (pin_hook) pin_hook(top, in_reset_);
  if (in_reset_) {
    if (top.req_in_ready || top.rsp_in_ready || top.llc_rsp_ready || top.snp_out_valid || top.rsp_out_valid ||
        top.llc_req_valid || top.irq) {
      fail("an output is active while rst_n is low");
    }
    apb.sample(top, true);
    return;
  }
  sample_.request_in = top.req_in_valid && top.req_in_ready;
  sample_.response_in = top.rsp_in_valid && top.rsp_in_ready;
  if (response_in_.active && !top.rsp_in_ready) ++response_in_.refused;
  sample_raw(top);
  sample_.snoop_out = top.snp_out_valid;
  sample_.snoop_flit = read_flit(top.snp_out_flit);
  if (top.snp_out_valid && !(top.snp_out_head && top.snp_out_tail)) fail("snoop flit without head and tail");
  sample_.response_out = top.rsp_out_valid;
  sample_.response_flit = read_flit(top.rsp_out_flit);
  if (top.rsp_out_valid && !(top.rsp_out_head && top.rsp_out_tail)) fail("response flit without head and tail");
  if (top.req_in_ready && cycle_ < reset_done_ + kResetWalkCycles) {
    fail("request in ready during the reset walk");
  }

  // LLC command: remember when it first became valid
  if (top.llc_req_valid && !llc_valid_prev_) llc_valid_since_ = cycle_;
  llc_valid_prev_ = top.llc_req_valid && !top.llc_req_ready;
  sample_.llc_req = top.llc_req_valid && top.llc_req_ready;
  if (sample_.llc_req) {
    LlcCommand& cmd = sample_.llc_cmd;
    cmd.op = top.llc_req_op;
    cmd.addr = top.llc_req_addr;
    cmd.core = top.llc_req_core;
    cmd.txn = top.llc_req_txn;
    cmd.grant = top.llc_req_grant;
    cmd.tracker = top.llc_req_tracker;
    cmd.gen = top.llc_req_gen;
    cmd.data = read_block(top.llc_req_data);
  }
  sample_.llc_rsp = top.llc_rsp_valid && top.llc_rsp_ready;
  if (top.llc_rsp_valid && !top.llc_rsp_ready) fail("llc_rsp_ready low outside reset");
  apb.sample(top, false);
}

void Env::process_edge() {
  if (in_reset_) {
    traces_.clear();
    return;
  }

  // Decisions first, since a decision in this cycle cannot depend on anything accepted at this edge
  for (const Decision& d : traces_) {
    if (verbose) std::printf("%8llu decide %s\n", (unsigned long long)cycle_, d.str().c_str());
    if (!d.parked) note_progress();
    auto key = std::make_tuple(d.opcode, d.src, d.txn, d.addr);
    auto accepted = accept_cycles_.find(key);
    if (accepted != accept_cycles_.end() && message_flits(d.opcode) == 1 && looked_up_.insert(key).second) {
      stats.lookup_latency.push_back(static_cast<int>(cycle_ - accepted->second));
    }
    if (d.parked) {
      ++stats.parked;
    } else if (is_request(d.opcode)) {
      ++stats.decided;
      stats.decide_cycles.push_back(cycle_);
      looked_up_.erase(key);
      accept_cycles_.erase(key);
    }
    if (d.set >= 0 && d.set < kSets) set_last_decision_[static_cast<size_t>(d.set)] = cycle_;
    auto open = open_requests_.find(key);
    if (!d.parked && open != open_requests_.end()) {
      --set_open_[static_cast<size_t>(open->second)];
      open_requests_.erase(open);
    }
    if (!d.parked && (d.opcode == OP_PUTS || d.opcode == OP_PUTE || d.opcode == OP_PUTM)) {
      put_decisions_[std::make_tuple(d.src, d.txn, d.addr)] = cycle_;
    }
    model.decide(cycle_, d);
    if (decision_hook) decision_hook(d);
    dirty_blocks_.insert(d.addr);
    if (d.evict || d.fold) {
      for (int index = 0; index < kGroupBlocks; ++index) dirty_blocks_.insert(group_base(d.victim_addr) + index);
    }
  }
  if (!traces_.empty()) {
    std::vector<Addr> lost = model.uncontained_blocks();
    exempt_ = std::set<Addr>(lost.begin(), lost.end());
  }
  traces_.clear();

  // Outbound messages
  if (sample_.snoop_out) {
    ++stats.flits[1];
    if (snoop_credits_ <= 0) fail("snoop flit sent without a credit");
    --snoop_credits_;
    Message msg = decode_header(sample_.snoop_flit);
    if (verbose) std::printf("%8llu snoop out %s\n", (unsigned long long)cycle_, msg.str().c_str());
    model.snoop_out(cycle_, msg);
    ack_delay.sent(cycle_, msg);
    seen_snoops.push_back(msg);
    if (seen_snoops.size() > 64) seen_snoops.erase(seen_snoops.begin());
    if (snoop_hook) snoop_hook(msg);
    if (msg.dst < kCores) mesh.send(Channel::Snoop, msg);
    uint64_t delay = static_cast<uint64_t>(chance(knobs.credit_late_rate) ? knobs.credit_late_delay : knobs.credit_delay);
    snoop_credit_times_.push_back(cycle_ + delay);
    std::sort(snoop_credit_times_.begin(), snoop_credit_times_.end());
  }
  if (sample_.response_out) {
    ++stats.flits[2];
    if (response_credits_ <= 0) fail("response flit sent without a credit");
    --response_credits_;
    Message msg = decode_header(sample_.response_flit);
    if (verbose) std::printf("%8llu response out %s\n", (unsigned long long)cycle_, msg.str().c_str());
    model.response_out(cycle_, msg);
    ack_delay.sent(cycle_, msg);
    if (msg.dst < kCores) mesh.send(Channel::ResponseOut, msg);
    uint64_t delay = static_cast<uint64_t>(chance(knobs.credit_late_rate) ? knobs.credit_late_delay : knobs.credit_delay);
    response_credit_times_.push_back(cycle_ + delay);
    std::sort(response_credit_times_.begin(), response_credit_times_.end());
  }
  if (snoop_credit_pin_) ++snoop_credits_;
  if (response_credit_pin_) ++response_credits_;
  if (snoop_credits_ > kSnoopCredits || response_credits_ > kResponseCredits) fail("credit counter above its reset value");
  if (sample_.llc_req) {
    ++stats.flits[3];
    llc_transfer_cycles_.push_back(cycle_);
    if (verbose) std::printf("%8llu llc %s\n", (unsigned long long)cycle_, sample_.llc_cmd.str().c_str());
    model.llc_request(cycle_, sample_.llc_cmd);
    ack_delay.sent(cycle_, sample_.llc_cmd);
    llc.accept(cycle_, sample_.llc_cmd);
    if (sample_.llc_cmd.op == LLC_FLUSH) flush_cycle_ = cycle_;
    if (sample_.llc_cmd.op == LLC_WRITE) dirty_blocks_.insert(sample_.llc_cmd.addr);
  }

  // Inbound messages complete at their tail flit
  if (sample_.request_in) {
    ++stats.flits[0];
    if (request_in_.next == 0) request_in_.head_cycle = cycle_;
    if (request_in_.next == 0 && !model.request_in_open() && cycle_ > mode_write_cycle_ + kStopWindow - 1) {
      fail("request in accepted the head of " + request_in_.msg.str() + " " +
           std::to_string(cycle_ - mode_write_cycle_) + " cycles after the MODE write");
    }
    if (request_in_.next == 0 && request_in_.flits.size() > 1) model.request_receiving(true);
    if (++request_in_.next == request_in_.flits.size()) {
      request_in_.active = false;
      ++stats.accepted;
      note_progress();
      const Message& msg = request_in_.msg;
      if (verbose) std::printf("%8llu request in %s\n", (unsigned long long)cycle_, msg.str().c_str());
      auto key = std::make_tuple(msg.opcode, msg.src, msg.txn, msg.addr);
      accept_cycles_[key] = request_in_.head_cycle;
      model.request(cycle_, msg);
      AddressMap map = map_address(msg.addr, model.mode().rlog, model.mode().hash);
      if (is_request(msg.opcode) && msg.src < kCores && map.home == knobs.home_id && !open_requests_.count(key)) {
        open_requests_[key] = map.set;
        ++set_open_[static_cast<size_t>(map.set)];
      }
    }
  }
  if (sample_.response_in) {
    ++stats.flits[4];
    if (++response_in_.next == response_in_.flits.size()) {
      response_in_.active = false;
      note_progress();
      if (verbose) std::printf("%8llu response in %s\n", (unsigned long long)cycle_, response_in_.msg.str().c_str());
      uint32_t rejected = model.counter(CNT_REJECT);
      model.response(cycle_, response_in_.msg);
      bool accepted = model.counter(CNT_REJECT) == rejected;
      if (response_hook) response_hook(response_in_.msg, accepted);
      int64_t delay = accepted ? ack_delay.accepted(cycle_, response_in_.msg) : -1;
      const Mesh::Timing& timing = response_in_.timing;
      if (timing.due != UINT64_MAX) longest_port_wait_ = std::max(longest_port_wait_, cycle_ - timing.arrived);
      if (delay > static_cast<int64_t>(kAckDelayLimit)) {
        uint64_t origin = cycle_ - static_cast<uint64_t>(delay);
        fail(response_in_.msg.str() + " accepted " + std::to_string(delay) + " cycles after its snoop or grant, " +
             std::to_string(kAckDelayLimit) + " allowed (sent by its core after " +
             std::to_string(timing.sent - origin) + ", at the port after " + std::to_string(timing.arrived - origin) +
             ", offered after " + std::to_string(response_in_.offered - origin) + ", refused for " +
             std::to_string(response_in_.refused) + " cycles)");
      }
      dirty_blocks_.insert(response_in_.msg.addr);
    }
  }
  if (sample_.llc_rsp) {
    if (llc.response().first == LLCR_WRITE_DONE) {
      llc.write_done();
      last_write_done_cycle_ = cycle_;
    }
    if (llc.response().first == LLCR_FLUSH_DONE) {
      flush_done_cycle_ = cycle_;
      model.flush_done(cycle_);
    }
    llc.pop_response();
  }
}

void Env::finish_cycle() {
  if (!in_reset_) model.tick(cycle_);
  for (Addr addr : dirty_blocks_) check_block(addr);
  dirty_blocks_.clear();
  if (cycle_ % 4096 == 0) sweep_invariants();

  // Delayed hostile acknowledgements
  for (auto it = delayed_.begin(); it != delayed_.end();) {
    if (it->first <= cycle_) {
      const Message& copy = it->second;
      ++stats.hostile[HOSTILE_DUPLICATE];
      if (model.last_generation(copy.tracker) != copy.gen) ++stats.hostile[HOSTILE_DUPLICATE_REUSED];
      mesh.send(Channel::ResponseIn, copy);
      it = delayed_.erase(it);
    } else {
      ++it;
    }
  }

  bool busy = !model.quiet() || mesh.in_flight() || llc.busy() || !mesh.request_port.empty() ||
              !mesh.response_port.empty() || request_in_.active || response_in_.active;
  if (!busy) note_progress();
  if (busy && cycle_ - last_progress_ > knobs.watchdog) {
    fail("no progress for " + std::to_string(knobs.watchdog) + " cycles");
    for (const auto& line : model.leftovers()) std::printf("  %s\n", line.c_str());
    last_progress_ = cycle_;
  }
}

void Env::step() {
  mesh.deliver(cycle_);
  llc.step(cycle_);
  drive_inputs();
  top_->clk = 0;
  top_->eval();
  sample_outputs();
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  process_edge();
  finish_cycle();
  ++cycle_;
}

void Env::report_delays() const {
  ack_delay.report();
  std::printf("  longest wait of an acknowledgement at the response port %llu cycles, longest queue %zu messages\n",
              static_cast<unsigned long long>(longest_port_wait_), mesh.longest_response_queue());
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    step();
    if (failures_ > 50) return false;
  }
  if (done()) return true;
  fail(std::string("timed out waiting for ") + what);
  return false;
}

void Env::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles && failures_ <= 50; ++count) step();
}

bool Env::wait_ready(uint64_t limit) {
  return run_until([this] { return reset_walk_done(); }, limit, "the end of the reset walk");
}

bool Env::drain(uint64_t limit) {
  auto quiet = [this] {
    if (!model.quiet() || mesh.in_flight() || llc.busy() || !mesh.request_port.empty() ||
        !mesh.response_port.empty() || request_in_.active || response_in_.active || !delayed_.empty()) {
      return false;
    }
    for (const auto& cache : caches) {
      if (cache->outstanding()) return false;
    }
    return true;
  };
  bool ok = run_until(quiet, limit, "the slice to drain");
  if (!ok) {
    for (const auto& line : model.leftovers()) std::printf("  %s\n", line.c_str());
  }
  run(32);
  for (const auto& cache : caches) cache->check_idle();
  sweep_invariants();
  return ok;
}

// Registers

// Step until an APB access completes, however many failures the run has seen. An access that never completes is
// dropped, so that its callback cannot run after its caller has returned.
void Env::complete_access(const bool& done, const char* what) {
  for (int count = 0; count < 100 && !done; ++count) step();
  if (done) return;
  fail(std::string("timed out waiting for ") + what);
  apb.abandon();
}

uint32_t Env::read_reg(uint32_t offset, bool* error) {
  uint32_t value = 0;
  bool done = false;
  apb.push({false, offset, 0, [&](uint32_t data, bool err) {
              value = data;
              if (error) *error = err;
              done = true;
            }});
  complete_access(done, "an APB read");
  return value;
}

bool Env::write_reg(uint32_t offset, uint32_t value) {
  bool error = false;
  bool done = false;
  apb.push({true, offset, value, [&](uint32_t, bool err) {
              error = err;
              done = true;
            }});
  complete_access(done, "an APB write");
  return !error;
}

// Mode sequence

uint32_t Env::mode_value(const Mode& mode) {
  return (static_cast<uint32_t>(mode.rlog) << BZD_MODE_RLOG_SHIFT) | (mode.hash ? BZD_MODE_HASH_MASK : 0u) |
         (mode.lazy ? BZD_MODE_LAZY_MASK : 0u);
}

bool Env::apply_mode_write(const Mode& next, bool walk_running) {
  bool accepted = model.mode_write(cycle_, next, walk_running);
  if (accepted) mode_write_cycle_ = cycle_;
  return accepted;
}

// Write MODE and check the answer, the pending mode and the drain bit
std::vector<std::vector<int>> sets_by_bank() {
  std::vector<std::vector<int>> sets(kArrayBanks);
  for (int set = 0; set < kSets; ++set) sets[static_cast<size_t>(bank_of(set))].push_back(set);
  return sets;
}

ThroughputWindow throughput_window(const std::vector<uint64_t>& cycles) {
  ThroughputWindow window;
  window.first = kWindowMargin - 1;
  window.last = window.first + (cycles.size() - kWindowMargin - window.first) / kPoolRequests * kPoolRequests;
  window.cycles = cycles[window.last] - cycles[window.first];
  window.rate = static_cast<double>(window.last - window.first) / static_cast<double>(window.cycles);
  return window;
}

bool Env::write_mode(const Mode& next) {
  int failures_before = failures_;
  uint32_t value = mode_value(next);
  bool walk = !reset_walk_done();
  bool accepted = write_reg(BZD_MODE_OFFSET, value);
  bool expected = apply_mode_write(next, walk);
  if (accepted != expected) {
    fail(std::string("MODE write of ") + hex(value) + (accepted ? " accepted" : " refused with PSLVERR") +
         ", the specification " + (expected ? "accepts it" : "refuses it"));
    return false;
  }
  uint32_t mode = read_reg(BZD_MODE_OFFSET) & (BZD_MODE_RLOG_MASK | BZD_MODE_HASH_MASK | BZD_MODE_LAZY_MASK);
  uint32_t want = mode_value(model.pending_mode());
  if (mode != want) fail("MODE reads " + hex(mode) + " after the write, expected " + hex(want));
  if (!accepted) return false;
  uint32_t status = read_reg(BZD_STATUS_OFFSET);
  if (!(status & BZD_STATUS_DRAIN_MASK) || (status & BZD_STATUS_FLUSHED_MASK)) {
    fail("STATUS reads " + hex(status) + " right after an accepted MODE write, expected the drain bit alone");
  }
  return failures_ == failures_before;
}

// Poll STATUS until flushed. The drain bit must stay up until then and flushed must follow FlushDone.
bool Env::wait_flushed(uint64_t limit) {
  uint32_t status = 0;
  bool flushed = run_until(
      [&] {
        status = read_reg(BZD_STATUS_OFFSET);
        if (status & BZD_STATUS_FLUSHED_MASK) return true;
        if (!(status & BZD_STATUS_DRAIN_MASK)) {
          fail("STATUS reads " + hex(status) + " during the mode sequence, the drain bit fell before flushed");
          return true;
        }
        return false;
      },
      limit, "STATUS flushed");
  if (!flushed || failed()) {
    std::printf("  STATUS reads 0x%x after the MODE write\n", status);
    std::vector<std::string> lines = model.leftovers();
    for (size_t index = 0; index < lines.size() && index < 20; ++index) std::printf("  %s\n", lines[index].c_str());
    if (lines.size() > 20) std::printf("  and %zu more\n", lines.size() - 20);
    return false;
  }
  if (status & BZD_STATUS_DRAIN_MASK) fail("STATUS shows drain and flushed at once");
  if (!model.flushed()) fail("STATUS shows flushed before FlushDone reached the slice");
  return !failed();
}

// Write the commit bit. It applies the pending mode only while flushed.
bool Env::commit_mode() {
  uint32_t before = read_reg(BZD_STATUS_OFFSET);
  bool error = false;
  bool done = false;
  apb.push({true, BZD_CONTROL_OFFSET, BZD_CONTROL_COMMIT_MASK, [&](uint32_t, bool err) {
              error = err;
              done = true;
            }});
  complete_access(done, "an APB write");
  bool applied = model.commit(cycle_);
  if (error) fail("CONTROL write answered with PSLVERR");
  uint32_t mode = read_reg(BZD_MODE_OFFSET) & (BZD_MODE_RLOG_MASK | BZD_MODE_HASH_MASK | BZD_MODE_LAZY_MASK);
  uint32_t status = read_reg(BZD_STATUS_OFFSET);
  uint32_t want = mode_value(model.pending_mode());
  if (mode != want) fail("MODE reads " + hex(mode) + " after the commit, expected " + hex(want));
  uint32_t sequence = BZD_STATUS_DRAIN_MASK | BZD_STATUS_FLUSHED_MASK;
  if (applied && (status & sequence)) fail("STATUS reads " + hex(status) + " after a commit while flushed");
  if (!applied && (status & BZD_STATUS_FLUSHED_MASK) != (before & BZD_STATUS_FLUSHED_MASK)) {
    fail("an ignored commit changed STATUS from " + hex(before) + " to " + hex(status));
  }
  return applied;
}

// Drain, flush and commit a new mode, as the host does for every slice
bool Env::change_mode(const Mode& next) {
  std::printf("  mode change to a region of %d blocks, hashed %d, lazy merge %d in cycle %llu\n", 1 << next.rlog,
              next.hash, next.lazy, (unsigned long long)cycle_);
  if (!write_mode(next)) return false;
  if (!wait_flushed()) return false;
  std::printf("  flushed in cycle %llu after %llu flush evictions, Flush in cycle %llu, last WriteDone in cycle %llu\n",
              (unsigned long long)cycle_, (unsigned long long)model.flush_evictions(),
              (unsigned long long)flush_cycle_, (unsigned long long)last_write_done_cycle_);
  if (!commit_mode()) {
    fail("the commit while flushed was not applied");
    return false;
  }
  return !failed();
}

// Set the run's mode through the sequence after the reset walk
bool Env::apply_start_mode() {
  if (!start_mode_set) return true;
  Mode next = start_mode;
  next.pace = model.mode().pace;
  if (mode_value(next) == mode_value(model.mode())) return true;
  return change_mode(next);
}

// Reset in mid-test. The mesh links, caches and LLC responses are reset with the slice, and memory keeps its
// contents.
void Env::restart(int cycles) {
  mesh.clear();
  llc.reset_bank();
  for (auto& cache : caches) cache->drop_all();
  delayed_.clear();
  seen_snoops.clear();
  request_in_ = Inbound{};
  response_in_ = Inbound{};
  snoop_credit_times_.clear();
  response_credit_times_.clear();
  open_requests_.clear();
  std::fill(set_open_.begin(), set_open_.end(), 0);
  exempt_.clear();
  put_decisions_.clear();
  model.reset();
  reset(cycles);
}

// Counters, error log and interrupt against the model, once the slice is quiet
bool Env::check_registers() {
  static const struct {
    uint32_t offset;
    int counter;
    const char* name;
  } counters[] = {
      {BZD_CNT_LOOKUP_OFFSET, CNT_LOOKUP, "CNT_LOOKUP"},   {BZD_CNT_REGION_OFFSET, CNT_REGION, "CNT_REGION"},
      {BZD_CNT_DEMOTE_OFFSET, CNT_DEMOTE, "CNT_DEMOTE"},   {BZD_CNT_MERGE_OFFSET, CNT_MERGE, "CNT_MERGE"},
      {BZD_CNT_DIRINV_OFFSET, CNT_DIRINV, "CNT_DIRINV"},   {BZD_CNT_REJECT_OFFSET, CNT_REJECT, "CNT_REJECT"},
      {BZD_CNT_STALE_OFFSET, CNT_STALE, "CNT_STALE"},      {BZD_CNT_CORR_OFFSET, CNT_CORR, "CNT_CORR"},
      {BZD_CNT_UNCORR_OFFSET, CNT_UNCORR, "CNT_UNCORR"},   {BZD_CNT_REFUSED_OFFSET, CNT_REFUSED, "CNT_REFUSED"},
  };
  bool ok = true;
  for (const auto& counter : counters) {
    uint32_t seen = read_reg(counter.offset);
    uint32_t want = model.counter(counter.counter);
    std::printf("  %-12s %10u  model %10u\n", counter.name, seen, want);
    if (seen != want) {
      fail(std::string(counter.name) + " reads " + std::to_string(seen) + ", the model counts " + std::to_string(want));
      ok = false;
    }
  }

  const ErrorLog& log = model.error_log();
  uint32_t info = read_reg(BZD_ERR_INFO_OFFSET);
  uint32_t count = read_reg(BZD_ERR_COUNT_OFFSET);
  uint64_t addr = read_reg(BZD_ERR_ADDR_LO_OFFSET) |
                  (uint64_t{read_reg(BZD_ERR_ADDR_HI_OFFSET) & BZD_ERR_ADDR_HI_MASK} << 32);
  bool valid = info & BZD_ERR_INFO_VALID_MASK;
  bool overflow = info & BZD_ERR_INFO_OVERFLOW_MASK;
  int type = static_cast<int>((info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  int source = static_cast<int>((info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT);
  int way = static_cast<int>((info & BZD_ERR_INFO_WAY_MASK) >> BZD_ERR_INFO_WAY_SHIFT);
  bool region = info & BZD_ERR_INFO_REGION_MASK;
  std::printf("  ERR_INFO     valid %d overflow %d type %d source %d way %d region %d addr 0x%llx count %u, model "
              "logged %u\n",
              valid, overflow, type, source, way, region, (unsigned long long)addr, count, log.logged);
  if (valid != log.valid || overflow != log.overflow) {
    fail("ERR_INFO valid/overflow differ from the model");
    ok = false;
  }
  if (info & kErrInfoZeroBits) {
    fail("ERR_INFO " + hex(info) + " has bits set outside its fields");
    ok = false;
  }
  if (log.valid && log.logged == 1 &&
      (type != log.type || source != log.source || way != log.way || region != log.region || addr != log.addr)) {
    fail("ERR_INFO first error differs from the model's type " + std::to_string(log.type) + " source " +
         std::to_string(log.source) + " way " + std::to_string(log.way) + " region " + std::to_string(log.region) +
         " address " + hex(log.addr));
    ok = false;
  }
  if (count != log.logged) {
    fail("ERR_COUNT reads " + std::to_string(count) + ", the model logged " + std::to_string(log.logged));
    ok = false;
  }
  uint32_t status = read_reg(BZD_IRQ_STATUS_OFFSET);
  uint32_t enable = read_reg(BZD_IRQ_EN_OFFSET);
  std::printf("  IRQ_STATUS   0x%02x  model 0x%02x, IRQ_EN 0x%02x, irq %d\n", status, model.irq_status(), enable,
              top_->irq);
  if (status != model.irq_status()) {
    fail("IRQ_STATUS differs from the model");
    ok = false;
  }
  if (static_cast<bool>(top_->irq) != ((status & enable) != 0)) {
    fail("irq does not follow IRQ_STATUS and IRQ_EN");
    ok = false;
  }
  return ok;
}

// Invariants

void Env::line_changed(int core, Addr addr) {
  (void)core;
  dirty_blocks_.insert(addr);
  note_progress();
}

void Env::check_block(Addr addr) {
  if (exempt(addr)) return;
  int writers = 0;
  int holders = 0;
  CoreSet cores;
  for (int core = 0; core < kCores; ++core) {
    LineState state = caches[core]->state(addr);
    if (state == LineState::I) continue;
    ++holders;
    cores[core] = true;
    if (state != LineState::S) ++writers;
  }
  char text[64];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)addr);
  if (writers > 0 && holders > 1) {
    fail(std::string("block ") + text + " has a writer and " + std::to_string(holders - 1) + " other holders");
  }
  BlockRecord rec = model.record(addr);
  for (int core = 0; core < kCores; ++core) {
    if (!cores[core]) continue;
    bool tracked = rec.sharers[core];
    if (!tracked && !model.awaits(addr, core)) {
      fail(std::string("core ") + std::to_string(core) + " holds block " + text + " that the directory records as " +
           rec.str());
    }
    if (rec.state == DirState::R && core != rec.owner && !model.awaits(addr, core)) {
      fail(std::string("block ") + text + " has a region bit for core " + std::to_string(rec.owner) +
           " while core " + std::to_string(core) + " holds it");
    }
  }
}

void Env::sweep_invariants() {
  std::set<Addr> blocks;
  for (const auto& cache : caches) {
    for (const auto& [addr, state] : cache->lines()) blocks.insert(addr);
  }
  for (Addr addr : model.region_blocks()) blocks.insert(addr);
  for (Addr addr : blocks) check_block(addr);
}

// Send hostile acknowledgements only from sources the model never awaits, so that each must be rejected

void Env::inject_stray_ack() {
  if (seen_snoops.empty()) return;
  const Message& snoop = seen_snoops[static_cast<size_t>(random(0, static_cast<int>(seen_snoops.size()) - 1))];
  for (int attempt = 0; attempt < 8; ++attempt) {
    int core = random(0, kCores - 1);
    if (model.ever_targeted(snoop.tracker, snoop.gen, core)) continue;
    Message ack;
    ack.opcode = snoop.opcode == OP_FWDGETS || snoop.opcode == OP_FWDGETM ? OP_FWDACK : OP_INVACK;
    ack.src = core;
    ack.dst = knobs.home_id;
    ack.tracker = snoop.tracker;
    ack.gen = snoop.gen;
    ack.addr = snoop.addr;
    ack.mask = ack.opcode == OP_INVACK ? snoop.mask : 0;
    ack.data_sent = true;
    mesh.send(Channel::ResponseIn, ack);
    ++stats.hostile[HOSTILE_STRAY_ACK];
    return;
  }
}

void Env::schedule_duplicate(const Message& ack, int delay) {
  delayed_.push_back({cycle_ + static_cast<uint64_t>(delay), ack});
}

// A block address whose home under the applied mode is another slice
Addr Env::misrouted_address(int set, uint32_t upper) {
  int other = (knobs.home_id + random(1, 127)) & 0x7f;
  return make_address(upper, set, other, 0, model.mode().rlog, model.mode().hash);
}

// Requests that ingress must reject. Errors go back to the sending core, which expects them.
bool Env::inject_hostile_request(int kind, int core, Addr addr) {
  static const int reserved[] = {7, 12, 13, 14, 15, 21, 22, 23, 27, 29, 30, 31};
  static const int wrong_class[] = {OP_INV, OP_BACKINV, OP_FWDGETS, OP_INVACK, OP_FWDACK, OP_COMPACK, OP_GRANTM,
                                    OP_PUTACK, OP_ERROR};
  Message msg;
  msg.addr = addr;
  msg.dst = knobs.home_id;
  switch (kind) {
    case HOSTILE_RESERVED:
      msg.opcode = reserved[random(0, 11)];
      if (!caches[core]->hostile_request(msg, ERRC_RESERVED)) return false;
      break;
    case HOSTILE_CLASS:
      msg.opcode = wrong_class[random(0, 8)];
      if (!caches[core]->hostile_request(msg, ERRC_CLASS)) return false;
      break;
    case HOSTILE_MISROUTED:
      msg.opcode = random(OP_GETS, OP_PUTE);
      if (!caches[core]->hostile_request(msg, ERRC_HOME)) return false;
      break;
    default:
      msg.opcode = random(OP_GETS, OP_PUTE);
      msg.src = random(kCores, 255);
      msg.txn = random(0, 255);
      mesh.send(Channel::Request, msg, random(2, 12));
  }
  ++stats.hostile[kind];
  return true;
}

// Responses that ingress must drop
bool Env::inject_hostile_response(int kind, int core) {
  static const int reserved[] = {7, 12, 13, 14, 15, 21, 22, 23, 27, 29, 30, 31};
  static const int wrong_class[] = {OP_GETS, OP_GETM, OP_UPGRADE, OP_PUTS, OP_PUTE, OP_INV, OP_BACKINV, OP_GRANTM,
                                    OP_PUTACK, OP_ERROR};
  Message msg;
  msg.src = core;
  msg.dst = knobs.home_id;
  msg.tracker = random(0, kTrackers - 1);
  msg.gen = random(0, 255);
  msg.addr = address(random(0, kSets - 1), static_cast<uint32_t>(random(1, 0xfff)), 0);
  switch (kind) {
    case HOSTILE_RSP_RESERVED: msg.opcode = reserved[random(0, 11)]; break;
    case HOSTILE_RSP_CLASS: msg.opcode = wrong_class[random(0, 9)]; break;
    default:
      msg.opcode = OP_INVACK;
      msg.src = random(kCores, 255);
  }
  mesh.send(Channel::ResponseIn, msg, random(2, 12));
  ++stats.hostile[kind];
  return true;
}

// Directory array access through the macro models

// Scope of the macro that holds way w of set s (array notes, "Error injection")
void* Env::macro_scope(int set, int way) {
  int bank = array_bank(set);
  auto found = macro_scopes_.find({way, bank});
  if (found != macro_scopes_.end()) return found->second;
  std::string path = "bzd_top.u_dirarray.gen_way[" + std::to_string(way) + "].u_way.gen_bank[" + std::to_string(bank) +
                     "].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro";
  svScope scope = svGetScopeFromName(("TOP." + path).c_str());
  if (!scope) scope = svGetScopeFromName(path.c_str());
  if (!scope) fail("no scope " + path + " for the macro model's DPI functions");
  macro_scopes_[{way, bank}] = scope;
  return scope;
}

int Env::peek_bit(int set, int way, int bit) {
  void* scope = macro_scope(set, way);
  if (!scope) return 0;
  svSetScope(scope);
  return static_cast<int>(fakeram7_256x256_peek_bit(static_cast<unsigned>(array_row(set)), static_cast<unsigned>(bit)));
}

void Env::flip_bit(int set, int way, int bit) {
  void* scope = macro_scope(set, way);
  if (!scope) return;
  svSetScope(scope);
  fakeram7_256x256_inject_flip(static_cast<unsigned>(array_row(set)), static_cast<unsigned>(bit));
}

// Decode a way as the array does: key copy A unless it is uncorrectable, then copy B
WayContents Env::peek_way(int set, int way) {
  std::vector<int> word(kEntryBits);
  for (int bit = 0; bit < kEntryBits; ++bit) word[static_cast<size_t>(bit)] = peek_bit(set, way, bit);
  std::vector<int> key_a(word.begin() + kKeyABit, word.begin() + kKeyABit + key_code().width());
  std::vector<int> key_b(word.begin() + kKeyBBit, word.begin() + kKeyBBit + key_code().width());
  std::vector<int> body(word.begin() + kBodyBit, word.begin() + kBodyBit + body_code().width());
  WayContents way_contents;
  way_contents.key_a = key_code().decode(key_a);
  way_contents.key_b = key_code().decode(key_b);
  way_contents.body = body_code().decode(body);
  way_contents.key_lost =
      way_contents.key_a == EccResult::Uncorrectable && way_contents.key_b == EccResult::Uncorrectable;
  if (way_contents.key_lost) return way_contents;
  const std::vector<int>& key = way_contents.key_a == EccResult::Uncorrectable ? key_b : key_a;
  for (int bit = 0; bit < 25; ++bit) way_contents.tag |= static_cast<uint32_t>(key[static_cast<size_t>(bit)]) << bit;
  way_contents.region = key[25] != 0;
  way_contents.valid = key[26] != 0;

  // Body: sharer vector and state, or owner in bits 6:0 and presence from bit 7
  if (way_contents.region) {
    way_contents.owner = 0;
    for (int bit = 0; bit < 7; ++bit) way_contents.owner |= body[static_cast<size_t>(bit)] << bit;
    for (int bit = 0; bit < kGroupBlocks; ++bit) {
      way_contents.presence |= static_cast<uint16_t>(body[static_cast<size_t>(7 + bit)] << bit);
    }
  } else {
    for (int core = 0; core < kCores; ++core) way_contents.sharers[core] = body[static_cast<size_t>(core)] != 0;
    way_contents.em = body[kCores] != 0;
  }

  // Rebuild the address from the tag, the set and this slice's home
  const Mode& mode = model.mode();
  uint32_t upper = way_contents.tag >> mode.rlog;
  int rbi = way_contents.region ? 0 : static_cast<int>(way_contents.tag & ((1u << mode.rlog) - 1));
  way_contents.addr = make_address(upper, set, knobs.home_id, rbi, mode.rlog, mode.hash);
  return way_contents;
}

// The way of a set that holds the block entry of a block, or the region entry of an owner for a block's region
int Env::find_way(int set, Addr addr, bool region, int owner) {
  const Mode& mode = model.mode();
  AddressMap map = map_address(addr, mode.rlog, mode.hash);
  int found = -1;
  for (int way = 0; way < kWays; ++way) {
    WayContents entry = peek_way(set, way);
    if (entry.key_lost || !entry.valid || entry.region != region) continue;
    bool match = region ? (entry.tag >> mode.rlog) == map.upper && entry.owner == owner : entry.tag == map.tag;
    if (!match) continue;
    if (found >= 0) fail("set " + std::to_string(set) + " holds the entry of " + hex(addr) + " in ways " +
                         std::to_string(found) + " and " + std::to_string(way));
    if (found < 0) found = way;
  }
  return found;
}

// Flip distinct bits of one codeword, drawn from the run's seed
std::vector<int> Env::flip_word(int set, int way, ArrayWord word, int bits) {
  int first = word == ArrayWord::KeyA ? kKeyABit : word == ArrayWord::KeyB ? kKeyBBit : kBodyBit;
  int width = word == ArrayWord::Body ? body_code().width() : key_code().width();
  std::vector<int> flipped;
  while (static_cast<int>(flipped.size()) < bits) {
    int bit = first + random(0, width - 1);
    if (std::find(flipped.begin(), flipped.end(), bit) != flipped.end()) continue;
    flipped.push_back(bit);
    flip_bit(set, way, bit);
  }
  return flipped;
}

// A recovery relies on every PutAck reaching its core within 511 cycles of the lookup that decided its Put
// (interface specification, "Obligations of a cache"), so the mesh must keep to that once errors are injected
void Env::put_acked(int core, int txn, Addr addr) {
  auto found = put_decisions_.find(std::make_tuple(core, txn, addr));
  if (found == put_decisions_.end()) return;
  uint64_t delay = cycle_ - found->second;
  put_decisions_.erase(found);
  if (injected_ && delay > kAckDelayLimit) {
    fail("the PutAck of " + hex(addr) + " reached core " + std::to_string(core) + " " + std::to_string(delay) +
         " cycles after its Put was decided, " + std::to_string(kAckDelayLimit) + " allowed");
  }
}

// A set whose lookups are all decided, with no decision for some cycles, so its write records have drained
bool Env::set_quiet(int set, uint64_t cycles) const {
  size_t index = static_cast<size_t>(set);
  return set_open_[index] == 0 && cycle_ >= set_last_decision_[index] + cycles;
}

// Flip the bits of one fault in one way and tell the model. The word chooses the copy of a single-bit or one-copy
// fault.
bool Env::inject(int set, int way, EccFault fault, ArrayWord word) {
  if (!set_quiet(set, kInjectQuietCycles)) {
    fail("injection into set " + std::to_string(set) + " while a lookup of the set is open or its write records may "
         "still be buffered");
    return false;
  }
  WayContents before = peek_way(set, way);
  if (!before.valid && fault != EccFault::Body) {
    fail("only a lost body is injected into an invalid way, since the key of any other fault must name an entry");
    return false;
  }
  if (!before.clean()) {
    fail("set " + std::to_string(set) + " way " + std::to_string(way) + " already reads with an error: " +
         before.str());
    return false;
  }
  std::vector<int> bits;
  auto add = [&](ArrayWord target, int count) {
    std::vector<int> more = flip_word(set, way, target, count);
    bits.insert(bits.end(), more.begin(), more.end());
  };
  switch (fault) {
    case EccFault::Single: add(word, 1); break;
    case EccFault::KeyCopy: add(word == ArrayWord::KeyB ? ArrayWord::KeyB : ArrayWord::KeyA, 2); break;
    case EccFault::Body: add(ArrayWord::Body, 2); break;
    case EccFault::Key:
      add(ArrayWord::KeyA, 2);
      add(ArrayWord::KeyB, 2);
      break;
  }

  // The flipped word must decode as the fault intends, or the harness codec and the layout disagree
  WayContents after = peek_way(set, way);
  bool as_intended = false;
  switch (fault) {
    case EccFault::Single:
      as_intended = !after.clean() && after.key_a != EccResult::Uncorrectable &&
                    after.key_b != EccResult::Uncorrectable && after.body != EccResult::Uncorrectable;
      break;
    case EccFault::KeyCopy:
      as_intended = !after.key_lost &&
                    (after.key_a == EccResult::Uncorrectable) != (after.key_b == EccResult::Uncorrectable);
      break;
    case EccFault::Body: as_intended = after.body == EccResult::Uncorrectable && !after.key_lost; break;
    case EccFault::Key: as_intended = after.key_lost; break;
  }
  std::string text;
  for (int bit : bits) text += " " + std::to_string(bit);
  std::printf("  cycle %llu: %s flipped in set %d way %d (%s), word bits%s\n", (unsigned long long)cycle_,
              fault_name(fault), set, way, before.str().c_str(), text.c_str());
  if (!as_intended) fail("the flipped way decodes as " + after.str());

  injected_ = true;

  // The model keeps entries, not ways, so it is told only of faults in valid entries
  if (before.valid) {
    model.inject(cycle_, set, way, before.addr, before.region, before.region ? before.owner : -1, fault);
  } else {
    std::printf("  the model is not told of a fault in an invalid way\n");
  }
  return as_intended;
}

// Reset with the link partners

void LlcBank::reset() {
  reset_bank();
  last_time_ = 0;
}

// Reset the slice, and with it the mesh, caches, LLC bank and reference model. With offer_partial, the rest of a
// message that an inbound port had started is offered again after reset as flits that the slice must drop.
void Env::reset_system(int cycles, bool offer_partial) {
  raw_request.clear();
  raw_response.clear();
  auto keep_rest = [&](Inbound& port, std::deque<RawFlit>& raw) {
    if (offer_partial && port.active && port.next > 0) {
      for (size_t index = port.next; index < port.flits.size(); ++index) {
        raw.push_back({false, index + 1 == port.flits.size(), port.flits[index]});
      }
    }
    port = Inbound{};
  };
  keep_rest(request_in_, raw_request);
  keep_rest(response_in_, raw_response);

  // Caches drop their contents, so the last store of a block is what memory holds
  mesh.clear();
  llc.reset();
  for (int core = 0; core < kCores; ++core) caches[static_cast<size_t>(core)].reset(new Cache(*this, core));
  for (auto& [addr, data] : golden) data = llc.read(addr);

  delayed_.clear();
  seen_snoops.clear();
  traces_.clear();
  dirty_blocks_.clear();
  accept_cycles_.clear();
  looked_up_.clear();
  open_requests_.clear();
  std::fill(set_open_.begin(), set_open_.end(), 0);
  exempt_.clear();
  put_decisions_.clear();
  snoop_credit_times_.clear();
  response_credit_times_.clear();
  llc_valid_prev_ = false;

  // Restart the model in the reset mode
  model = RefModel(knobs.home_id, Mode{});
  model.on_failure([this](const std::string& text) { fail("model: " + text); });
  model.on_match([this](const MatchInfo&) { note_progress(); });
  reset(cycles);
}

int Env::inbound_progress(Channel channel, int* opcode) const {
  const Inbound& port = channel == Channel::Request ? request_in_ : response_in_;
  if (opcode) *opcode = port.active ? port.msg.opcode : OP_NONE;
  return port.active ? static_cast<int>(port.next) : 0;
}

// Raw flits go ahead of the message on their port. With drive_in_reset, every input is offered during reset.
void Env::drive_raw(Vbzd_top& top) {
  bool live = !in_reset_ || drive_in_reset;
  raw_request_driven_ = live && !raw_request.empty();
  raw_response_driven_ = live && !raw_response.empty();
  if (raw_request_driven_) {
    top.req_in_valid = 1;
    top.req_in_head = raw_request.front().head;
    top.req_in_tail = raw_request.front().tail;
    write_flit(top.req_in_flit, raw_request.front().flit);
  }
  if (raw_response_driven_) {
    top.rsp_in_valid = 1;
    top.rsp_in_head = raw_response.front().head;
    top.rsp_in_tail = raw_response.front().tail;
    write_flit(top.rsp_in_flit, raw_response.front().flit);
  }
  if (!in_reset_ || !drive_in_reset) return;
  if (!raw_request_driven_) {
    top.req_in_valid = 1;
    top.req_in_head = 1;
    top.req_in_tail = 1;
  }
  if (!raw_response_driven_) {
    top.rsp_in_valid = 1;
    top.rsp_in_head = 1;
    top.rsp_in_tail = 1;
  }
  top.llc_rsp_valid = 1;
  top.llc_rsp_op = LLCR_WRITE_DONE;
  top.snp_out_credit = 1;
  top.rsp_out_credit = 1;
}

// Count raw flits that were taken, and keep them from the message on the same port
void Env::sample_raw(Vbzd_top& top) {
  if (raw_request_driven_) {
    if (top.req_in_ready) {
      raw_request.pop_front();
      ++raw_accepted[0];
      note_progress();
    }
    sample_.request_in = false;
  }
  if (raw_response_driven_) {
    if (top.rsp_in_ready) {
      raw_response.pop_front();
      ++raw_accepted[1];
      note_progress();
    }
    sample_.response_in = false;
  }
}

void print_slice_measures() {
  std::printf("SLICE rsp_in_to_screen_max=%d rsp_in_stall_max=%d\n", slice_to_screen_max, slice_stall_max);
  std::printf("LLC llc_req_wait_max=%d llc_req_waits_over_bound=%d\n", llc_wait_max, llc_waits_over_bound);
}

}  // namespace bzd

// Response-in maxima of one model, passed as it finishes
void bzd_slice_measure(int to_screen, int stall) {
  bzd::slice_to_screen_max = std::max(bzd::slice_to_screen_max, to_screen);
  bzd::slice_stall_max = std::max(bzd::slice_stall_max, stall);
}

// Longest LLC command wait of one model, and its commands held past the bound
void bzd_llc_measure(int wait_max, int over_bound) {
  bzd::llc_wait_max = std::max(bzd::llc_wait_max, wait_max);
  bzd::llc_waits_over_bound += over_bound;
}

// Decision trace from the bound monitor
void bzd_trace_event(int parked, int retried, int opcode, int src, int txn, long long addr, int buf_id, int set,
                     int hit, int stale, int demotion, int evict, int fold, int victim_region, long long victim_addr,
                     int victim_owner, int victim_mask, int recover, int uncontained) {
  if (!bzd::g_env) return;
  bzd::Decision d;
  d.parked = parked;
  d.retried = retried;
  d.opcode = opcode;
  d.src = src;
  d.txn = txn;
  d.addr = static_cast<bzd::Addr>(addr);
  d.buf_id = buf_id;
  d.set = set;
  d.hit = hit;
  d.stale = stale;
  d.demotion = demotion;
  d.evict = evict;
  d.fold = fold;
  d.victim_region = victim_region;
  d.victim_addr = static_cast<bzd::Addr>(victim_addr);
  d.victim_owner = victim_owner;
  d.victim_mask = static_cast<uint16_t>(victim_mask);
  d.recover = recover;
  d.uncontained = uncontained;
  bzd::g_env->trace(d);
}
