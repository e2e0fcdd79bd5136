// Brazos-DIR top-level harness

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <queue>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "bzd_ackdelay.h"
#include "bzd_ref_model.h"

class Vbzd_top;
class VerilatedContext;

namespace bzd {

class Env;

extern bool verbose;

std::string hex(uint64_t value);

// Knobs of one run
struct Knobs {
  int home_id = 37;
  Mode mode;

  // Mesh latency from a base, hops, jitter and per-core extras for skew
  int mesh_base = 2;
  int mesh_hop = 1;
  int mesh_jitter = 4;
  std::vector<int> extra_to_home = std::vector<int>(kCores, 0);
  std::vector<int> extra_from_home = std::vector<int>(kCores, 0);
  std::vector<int> extra_core_to_core = std::vector<int>(kCores, 0);

  // Extra latency of response out alone (PutAck, GrantM, Error), so a PutAck can trail the snoops to its core
  std::vector<int> extra_response_out = std::vector<int>(kCores, 0);

  // Credits returned by the mesh, a few of them late
  int credit_delay = 1;
  double credit_late_rate = 0.0;
  int credit_late_delay = 40;

  // LLC bank
  double llc_ready_rate = 1.0;
  // Longest run of cycles that the bank refuses one command (interface specification, "Ports"). A test that
  // stops the port on purpose sets it negative.
  int llc_stall_bound = 4;
  int llc_latency_min = 8;
  int llc_latency_max = 16;

  // Caches
  int cache_lines = 12;
  int cache_outstanding = 2;

  // Hostile messages per issued operation
  double hostile_rate = 0.0;

  uint64_t watchdog = 20000;
};

enum class Channel { Request = 0, Snoop, ResponseIn, ResponseOut, Data };

// One mesh between 128 cores and this slice. Each core's messages on one channel arrive in the order sent.
class Mesh {
 public:
  explicit Mesh(Env& env) : env_(env) {}
  void send(Channel channel, const Message& msg, int latency_override = -1);
  void deliver(uint64_t now);
  int latency(Channel channel, int src, int dst);

  // Drop every message in flight, as a reset of the links does
  void clear();

  // Cycles of a message at the response port: sent by its core, arrived, and due at response in (the snoop or grant
  // that it answers plus the screening bound, or never)
  struct Timing {
    uint64_t sent = 0;
    uint64_t arrived = 0;
    uint64_t due = UINT64_MAX;
  };

  // Take the message at the front of the response port, which is the one that response in takes next
  Timing pop_response();

  std::deque<Message> request_port;
  std::deque<Message> response_port;
  uint64_t in_flight() const { return events_.size() - withdrawn_.size(); }
  size_t longest_response_queue() const { return longest_response_queue_; }

 private:
  struct Event {
    uint64_t time;
    uint64_t seq;
    Channel channel;
    Message msg;
    Timing timing;
    bool operator>(const Event& other) const {
      return time != other.time ? time > other.time : seq > other.seq;
    }
  };
  void push(Event event);
  void order_response_port();

  Env& env_;
  std::priority_queue<Event, std::vector<Event>, std::greater<Event>> events_;
  std::map<std::tuple<int, int, int>, uint64_t> channel_time_;
  uint64_t seq_ = 0;

  // Messages of each core in flight to response in, oldest first, and events replaced by an earlier copy
  std::map<int, std::deque<Event>> to_response_;
  std::set<uint64_t> withdrawn_;

  // Timing of each message on the response port, in port order
  std::deque<Timing> response_timing_;
  bool response_order_stale_ = false;
  size_t longest_response_queue_ = 0;
};

// LLC bank and memory behind this slice
class LlcBank {
 public:
  explicit LlcBank(Env& env) : env_(env) {}
  void accept(uint64_t now, const LlcCommand& cmd);
  void step(uint64_t now);
  BlockData read(Addr addr) const;
  bool response_valid() const { return !responses_.empty(); }
  std::pair<int, Addr> response() const { return responses_.front(); }
  void pop_response() { responses_.pop_front(); }
  size_t busy() const { return pending_.size() + responses_.size(); }
  void write_done() { --writes_outstanding_; }
  void poke(Addr addr, const BlockData& data) { memory_[addr] = data; }
  void reset_bank() {
    responses_.clear();
    pending_ = {};
    block_time_.clear();
    writes_outstanding_ = 0;
  }

  // Drop commands and responses in flight and keep memory
  void reset();

  static BlockData initial(Addr addr);

 private:
  struct Command {
    uint64_t time;
    uint64_t seq;
    LlcCommand cmd;
    bool operator>(const Command& other) const {
      return time != other.time ? time > other.time : seq > other.seq;
    }
  };
  Env& env_;
  std::unordered_map<Addr, BlockData> memory_;
  std::priority_queue<Command, std::vector<Command>, std::greater<Command>> pending_;
  std::unordered_map<Addr, uint64_t> block_time_;
  uint64_t last_time_ = 0;
  uint64_t seq_ = 0;
  uint64_t writes_outstanding_ = 0;
  std::deque<std::pair<int, Addr>> responses_;
};

enum class LineState { I, S, E, M };

// Private L2 of one core with its writeback buffer
class Cache {
 public:
  Cache(Env& env, int id) : env_(env), id_(id) {}

  bool busy(Addr addr) const { return misses_by_addr_.count(addr) || writebacks_.count(addr); }
  int outstanding() const { return static_cast<int>(misses_.size() + puts_.size() + hostile_errors_.size()); }
  LineState state(Addr addr) const;
  bool holds(Addr addr) const { return state(addr) != LineState::I; }
  const std::unordered_map<Addr, LineState>& lines() const { return states_; }

  // Core operations, which return false while the block is busy
  bool load(Addr addr, int latency = -1);
  bool store(Addr addr, int latency = -1);
  bool evict(Addr addr, int latency = -1);
  bool evict_any();
  bool hostile_put(Addr addr, int opcode, int latency = -1);
  bool hostile_upgrade(Addr addr, int latency = -1);
  bool hostile_request(Message msg, int err_code);
  bool former_sharer_line(Addr& addr) const;
  void drop_all();

  void receive(const Message& msg);
  void check_idle() const;
  uint64_t completed() const { return completed_; }

 private:
  struct Miss {
    int txn = 0;
    Addr addr = 0;
    int opcode = 0;
    bool store = false;
    int word = 0;
    uint64_t issued = 0;
  };
  struct Writeback {
    int txn = 0;
    int opcode = 0;
    BlockData data{};
    bool dirty = false;
    bool hostile = false;
    uint64_t issued = 0;
  };

  int new_txn();
  void send(Channel channel, Message msg, int latency = -1);
  void set_line(Addr addr, LineState next);
  void install(Addr addr, LineState next, const BlockData& data);
  void make_room(Addr keep);
  void do_store(Addr addr, int word);
  void snoop(const Message& msg);
  void fill(const Message& msg, bool grant_only);
  void serve_elsewhere(const Message& error);

  Env& env_;
  int id_;
  std::unordered_map<Addr, LineState> states_;
  std::unordered_map<Addr, BlockData> data_;
  std::unordered_map<Addr, uint64_t> touched_;
  std::map<int, Miss> misses_;
  std::unordered_map<Addr, int> misses_by_addr_;
  std::map<int, Addr> puts_;
  std::unordered_map<Addr, Writeback> writebacks_;
  std::map<int, std::pair<Addr, int>> hostile_errors_;
  std::vector<Addr> former_;
  int next_txn_ = 0;
  uint64_t completed_ = 0;
};

// APB requester that runs one access at a time, or drives pins given cycle by cycle
class ApbDriver {
 public:
  struct Access {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    std::function<void(uint32_t, bool)> done;
  };

  // Completer outputs of one driven cycle, sampled in reset too
  struct Answer {
    uint32_t data = 0;
    bool ready = false;
    bool error = false;
    bool reset = false;
  };

  // Pins of one cycle, driven ahead of queued accesses
  struct Cycle {
    bool select = false;
    bool enable = false;
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strobe = 0xf;
    uint32_t prot = 0;
    std::function<void(const Answer&)> seen;
  };

  void push(const Access& access) { queue_.push_back(access); }
  void push_cycle(const Cycle& cycle) { cycles_.push_back(cycle); }
  size_t cycles_left() const { return cycles_.size(); }
  bool idle() const { return queue_.empty() && cycles_.empty() && phase_ == 0; }
  void abandon() {
    queue_.clear();
    cycles_.clear();
    phase_ = 0;
  }
  void drive(Vbzd_top& top);
  void sample(Vbzd_top& top, bool in_reset);

 private:
  std::deque<Access> queue_;
  std::deque<Cycle> cycles_;
  int phase_ = 0;
  bool cycle_driven_ = false;
};

// Statistics that tests report
struct Stats {
  uint64_t accepted = 0;
  uint64_t decided = 0;
  uint64_t parked = 0;
  std::vector<uint64_t> decide_cycles;
  std::vector<int> lookup_latency;
  struct FirstFlit {
    int latency;
    int busy;
    Port port;
  };
  std::vector<FirstFlit> first_flit;
  uint64_t flits[5] = {};
  uint64_t max_completion = 0;
  uint64_t rerouted = 0;
  uint64_t hostile[16] = {};
};

// Hostile messages that ingress rejects
enum HostileKind : int {
  HOSTILE_RESERVED = 0,
  HOSTILE_CLASS,
  HOSTILE_RANGE,
  HOSTILE_MISROUTED,
  HOSTILE_RSP_RESERVED,
  HOSTILE_RSP_CLASS,
  HOSTILE_RSP_RANGE,
  HOSTILE_STRAY_ACK,
  HOSTILE_PUTM,
  HOSTILE_UPGRADE,
  HOSTILE_DUPLICATE,
  HOSTILE_DUPLICATE_REUSED,
  kNumHostileKinds,
};
const char* hostile_name(int kind);

// Response-in maxima over every model of the run, from the bound monitor
void print_slice_measures();

// ERR_INFO bits outside its fields, which read 0
constexpr uint32_t kErrInfoZeroBits = 0xFFE0000Cu;

// Cycles without a decision of a set before bits of the set may be flipped. The set's write records have drained by
// then while every lookup of its bank writes a record, but a long run of lookups that write nothing still reads the
// bank and can keep a record waiting longer.
constexpr uint64_t kInjectQuietCycles = 32;

// Array banks, and the bank of a set, the XOR of the five 2-bit pairs of the set index
constexpr int kArrayBanks = 4;
inline int bank_of(int set) { return (set ^ (set >> 2) ^ (set >> 4) ^ (set >> 6) ^ (set >> 8)) & 3; }

// Regions that one stream may put in a set, one way short of the set so that nothing is evicted
constexpr int kStreamRegionsPerSet = kWays - 1;

// Requests decided at each end of a throughput run that lie outside its window
constexpr size_t kWindowMargin = 500;

// Cycles from a request's issue into S1 to its decision at S5
constexpr uint64_t kIssueToDecision = 4;

// Cycles from the acceptance of a tracker's last message on response in to its retirement
constexpr uint64_t kAcceptToRetire = 2;

// Requests in a window are a whole number of tracker pools, since a fixed occupancy issues them in bursts
constexpr size_t kPoolRequests = 64;

// Sets of each array bank, in increasing order
std::vector<std::vector<int>> sets_by_bank();

// Throughput window of a run, as indices into its requests in decision order
struct ThroughputWindow {
  size_t first = 0;
  size_t last = 0;
  uint64_t cycles = 0;
  double rate = 0.0;
};

// Window from the 500th decided request over whole pools of requests, ending at or before the 500th from last. The
// cycles are those of decision or of issue, one per request, and there must be 2 * kWindowMargin + kPoolRequests.
ThroughputWindow throughput_window(const std::vector<uint64_t>& cycles);

// Codewords of one directory entry, as "Storage layout" of the array notes places them in a macro word
enum class ArrayWord { KeyA, KeyB, Body };

// Outcome of decoding one SECDED codeword
enum class EccResult { Clean, Corrected, Uncorrectable };

// One way of a set as its macro holds it, decoded by the harness
struct WayContents {
  EccResult key_a = EccResult::Clean;
  EccResult key_b = EccResult::Clean;
  EccResult body = EccResult::Clean;
  bool key_lost = false;
  bool valid = false;
  bool region = false;
  uint32_t tag = 0;
  bool em = false;
  CoreSet sharers;
  int owner = -1;
  uint16_t presence = 0;

  // Block address of a block entry, or first block of a region entry
  Addr addr = 0;

  bool clean() const {
    return key_a == EccResult::Clean && key_b == EccResult::Clean && body == EccResult::Clean;
  }
  std::string str() const;
};

// Mode that every test of the run sets through the mode sequence after its first reset
extern bool start_mode_set;
extern Mode start_mode;

class Env {
 public:
  explicit Env(const Knobs& knobs, uint64_t seed, const std::string& name);
  ~Env();

  // Clock and reset
  void reset(int cycles = 4);
  void step();
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void run(uint64_t cycles);
  bool drain(uint64_t limit = 200000);
  bool wait_ready(uint64_t limit = 2000);

  // Registers
  uint32_t read_reg(uint32_t offset, bool* error = nullptr);
  bool write_reg(uint32_t offset, uint32_t value);
  bool check_registers();
  bool change_mode(const Mode& next);

  // MODE write that a test drove itself, handed to the model in the write's access phase
  bool apply_mode_write(const Mode& next, bool walk_running);

  // Mode sequence, one step at a time, as the host runs it for every slice
  static uint32_t mode_value(const Mode& mode);
  bool write_mode(const Mode& next);
  bool wait_flushed(uint64_t limit = 400000);
  bool commit_mode();
  bool apply_start_mode();
  uint64_t mode_write_cycle() const { return mode_write_cycle_; }
  uint64_t flush_cycle() const { return flush_cycle_; }
  uint64_t flush_done_cycle() const { return flush_done_cycle_; }
  uint64_t last_write_done_cycle() const { return last_write_done_cycle_; }

  // Reset of the slice in mid-test, with the mesh, the caches and the LLC responses
  void restart(int cycles = 4);

  // Failure reporting
  void fail(const std::string& what);
  bool failed() const { return failures_ > 0; }
  int failures() const { return failures_; }
  void note_progress() { last_progress_ = cycle_; }

  // Invariants
  void line_changed(int core, Addr addr);
  void check_block(Addr addr);
  void sweep_invariants();

  // Traffic helpers
  Addr address(int set, uint32_t upper, int rbi) const;
  std::mt19937_64& rng() { return rng_; }
  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint64_t unique_value() { return ++store_counter_; }

  // Hostile acknowledgements
  void inject_stray_ack();
  void schedule_duplicate(const Message& ack, int delay);

  // Hostile messages that ingress rejects
  bool inject_hostile_request(int kind, int core, Addr addr);
  bool inject_hostile_response(int kind, int core);
  Addr misrouted_address(int set, uint32_t upper);

  // Directory array, read and flipped through the macro models' DPI functions
  int peek_bit(int set, int way, int bit);
  void flip_bit(int set, int way, int bit);
  WayContents peek_way(int set, int way);
  int find_way(int set, Addr addr, bool region, int owner = -1);
  std::vector<int> flip_word(int set, int way, ArrayWord word, int bits);
  bool inject(int set, int way, EccFault fault, ArrayWord word = ArrayWord::Body);
  bool set_quiet(int set, uint64_t cycles) const;
  uint64_t last_decision(int set) const { return set_last_decision_[static_cast<size_t>(set)]; }

  // A PutAck that reaches its core, timed from its Put's decision once errors have been injected
  void put_acked(int core, int txn, Addr addr);

  // Blocks that an uncontained key error took out of the directory, exempt from invariants and data checks
  bool exempt(Addr addr) const { return !exempt_.empty() && exempt_.count(addr); }

  // Pieces
  uint64_t cycle() const { return cycle_; }
  Knobs knobs;
  RefModel model;
  Mesh mesh;
  LlcBank llc;
  std::vector<std::unique_ptr<Cache>> caches;
  ApbDriver apb;
  Stats stats;
  std::unordered_map<Addr, BlockData> golden;
  std::vector<Message> seen_snoops;
  std::function<void(const Decision&)> decision_hook;
  std::function<void(const Message&)> snoop_hook;
  std::function<void(const Message&, bool)> response_hook;

  // Add an observer behind the hooks already set, which keep running first
  void watch_decisions(std::function<void(const Decision&)> next) {
    decision_hook = [before = std::move(decision_hook), next = std::move(next)](const Decision& d) {
      if (before) before(d);
      next(d);
    };
  }
  void watch_snoops(std::function<void(const Message&)> next) {
    snoop_hook = [before = std::move(snoop_hook), next = std::move(next)](const Message& msg) {
      if (before) before(msg);
      next(msg);
    };
  }
  void watch_responses(std::function<void(const Message&, bool)> next) {
    response_hook = [before = std::move(response_hook), next = std::move(next)](const Message& msg, bool accepted) {
      if (before) before(msg, accepted);
      next(msg, accepted);
    };
  }
  AckDelay ack_delay;

  // Print the longest acknowledgement delay and the longest wait at the response port
  void report_delays() const;

  // DPI entry
  void trace(const Decision& decision);

  // Reset of the slice together with the mesh links, caches, LLC bank and reference model
  void reset_system(int cycles, bool offer_partial);
  int inbound_progress(Channel channel, int* opcode = nullptr) const;
  Vbzd_top& dut() { return *top_; }

  // Flits offered ahead of any message and never passed to the model, and pins seen every cycle
  struct RawFlit {
    bool head = false;
    bool tail = false;
    Flit flit = 0;
  };
  std::deque<RawFlit> raw_request;
  std::deque<RawFlit> raw_response;
  uint64_t raw_accepted[2] = {};
  bool drive_in_reset = false;
  std::function<void(const Vbzd_top&, bool)> pin_hook;

 private:
  void drive_inputs();
  void sample_outputs();
  void process_edge();
  void check_credit_pins();
  void finish_cycle();
  void complete_access(const bool& done, const char* what);
  void drive_raw(Vbzd_top& top);
  void sample_raw(Vbzd_top& top);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbzd_top> top_;
  std::string name_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t store_counter_ = 0;
  bool in_reset_ = false;
  uint64_t reset_done_ = 0;

  // Message on each inbound port, sent flit by flit
  struct Inbound {
    std::vector<Flit> flits;
    Message msg;
    size_t next = 0;
    bool active = false;
    uint64_t head_cycle = 0;
    Mesh::Timing timing;
    uint64_t offered = 0;
    uint64_t refused = 0;
  };
  Inbound request_in_;
  Inbound response_in_;
  uint64_t longest_port_wait_ = 0;

  // Credit returns in flight, per port
  std::deque<uint64_t> snoop_credit_times_;
  std::deque<uint64_t> response_credit_times_;
  int snoop_credits_ = kSnoopCredits;
  int response_credits_ = kResponseCredits;
  bool snoop_credit_pin_ = false;
  bool response_credit_pin_ = false;
  bool llc_ready_ = true;
  bool raw_request_driven_ = false;
  bool raw_response_driven_ = false;

  // First cycle the current LLC command was valid
  bool llc_valid_prev_ = false;
  uint64_t llc_valid_since_ = 0;
  uint64_t llc_transfers_ = 0;
  std::vector<uint64_t> llc_transfer_cycles_;

  // Sampled handshakes of this cycle
  struct Sample {
    bool request_in = false;
    bool response_in = false;
    bool snoop_out = false;
    Flit snoop_flit = 0;
    bool response_out = false;
    Flit response_flit = 0;
    bool llc_req = false;
    LlcCommand llc_cmd;
    bool llc_rsp = false;
  } sample_;
  std::vector<Decision> traces_;
  std::set<Addr> dirty_blocks_;
  std::map<std::tuple<int, int, int, Addr>, uint64_t> accept_cycles_;
  std::set<std::tuple<int, int, int, Addr>> looked_up_;
  std::vector<std::pair<uint64_t, Message>> delayed_;
  uint64_t mode_write_cycle_ = 0;
  uint64_t flush_cycle_ = 0;
  uint64_t flush_done_cycle_ = 0;
  uint64_t last_write_done_cycle_ = 0;

  // Requests of each set accepted and not yet decided, and the cycle of each set's last decision
  std::map<std::tuple<int, int, int, Addr>, int> open_requests_;
  std::vector<int> set_open_ = std::vector<int>(kSets, 0);
  std::vector<uint64_t> set_last_decision_ = std::vector<uint64_t>(kSets, 0);
  std::set<Addr> exempt_;
  bool injected_ = false;
  std::map<std::tuple<int, int, Addr>, uint64_t> put_decisions_;
  std::map<std::pair<int, int>, void*> macro_scopes_;
  void* macro_scope(int set, int way);

 public:
  bool reset_walk_done() const;
  bool irq() const;
};

}  // namespace bzd
