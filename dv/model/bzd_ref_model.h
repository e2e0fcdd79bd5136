// Brazos-DIR reference model

#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <list>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace bzd {

constexpr int kCores = 128;
constexpr int kWays = 16;
constexpr int kSets = 1024;

// Sets that a flush eviction may lie above the lowest set still holding an entry (interface specification,
// "Modes")
constexpr int kFlushWalkAhead = 8;
constexpr int kTrackers = 64;
constexpr int kGroupBlocks = 16;
constexpr int kBlockWords = 8;
constexpr int kSnoopCredits = 8;
constexpr int kResponseCredits = 8;
constexpr int kResetWalkCycles = 256;

// Cycles after a MODE write is seen during which request in may still accept the head of a new message
constexpr uint64_t kStopWindow = 3;

// Cycles after its last acknowledgement during which a transaction may still hold its locks in the slice
constexpr uint64_t kRetireWindow = 16;

// Cycles from a recovery's decision before its first BackInv may leave (interface specification, "Uncorrectable
// errors")
constexpr uint64_t kRecoveryHold = 512;

using Addr = uint64_t;
using CoreSet = std::bitset<kCores>;
using BlockData = std::array<uint64_t, kBlockWords>;
using Flit = unsigned __int128;

constexpr Addr kBlockAddrMask = (Addr{1} << 42) - 1;

enum Opcode : int {
  OP_NONE = 0,
  OP_GETS = 1,
  OP_GETM = 2,
  OP_UPGRADE = 3,
  OP_PUTS = 4,
  OP_PUTE = 5,
  OP_PUTM = 6,
  OP_INV = 8,
  OP_FWDGETS = 9,
  OP_FWDGETM = 10,
  OP_BACKINV = 11,
  OP_INVACK = 16,
  OP_FWDACK = 17,
  OP_FWDDATA = 18,
  OP_WBDATA = 19,
  OP_COMPACK = 20,
  OP_GRANTM = 24,
  OP_PUTACK = 25,
  OP_ERROR = 26,
  OP_DATA = 28,
};

enum MessageClass : int {
  CLASS_RESERVED = 0,
  CLASS_REQUEST = 1,
  CLASS_SNOOP = 2,
  CLASS_RSP_IN = 3,
  CLASS_RSP_OUT = 4,
  CLASS_DATA = 5,
};

enum Grant : int { GRANT_NONE = 0, GRANT_S = 1, GRANT_E = 2, GRANT_M = 3 };

enum LlcOp : int { LLC_NONE = 0, LLC_READSEND = 1, LLC_WRITE = 2, LLC_FLUSH = 3 };

enum LlcResponse : int { LLCR_NONE = 0, LLCR_WRITE_DONE = 1, LLCR_FLUSH_DONE = 2 };

enum ErrorCode : int {
  ERRC_NONE = 0,
  ERRC_RESERVED = 1,
  ERRC_CLASS = 2,
  ERRC_HOME = 3,
  ERRC_MALFORMED = 4,
};

enum LogType : int {
  LOG_NONE = 0,
  LOG_RESERVED = 1,
  LOG_CLASS = 2,
  LOG_HOME = 3,
  LOG_MALFORMED = 4,
  LOG_RANGE = 5,
  LOG_ACK = 6,
  LOG_STALE_PUT = 7,
  LOG_STALE_UPGRADE = 8,
  LOG_STALE_OWNER = 9,
  LOG_CORRECTED = 10,
  LOG_UE_BODY = 11,
  LOG_UE_KEY = 12,
  LOG_REFUSED = 13,
};

enum Counter : int {
  CNT_LOOKUP = 0,
  CNT_REGION,
  CNT_DEMOTE,
  CNT_MERGE,
  CNT_DIRINV,
  CNT_REJECT,
  CNT_STALE,
  CNT_CORR,
  CNT_UNCORR,
  CNT_REFUSED,
  kNumCounters,
};

// Interrupt classes, bit positions of IRQ_EN and IRQ_STATUS
enum IrqClass : int {
  IRQ_REJECTED = 0,
  IRQ_STALE = 1,
  IRQ_CORRECTED = 2,
  IRQ_UNCORRECTABLE = 3,
  IRQ_REFUSED = 4,
};

enum Hit : int { HIT_NONE = 0, HIT_BLOCK = 1, HIT_REGION = 2 };

const char* opcode_name(int opcode);
int message_class(int opcode);
int message_flits(int opcode);
bool is_request(int opcode);

// One mesh message, header fields and data
struct Message {
  int opcode = 0;
  int src = 0;
  int dst = 0;
  int requester = 0;
  int txn = 0;
  int tracker = 0;
  int gen = 0;
  Addr addr = 0;
  int grant = 0;
  uint16_t mask = 0;
  bool data_sent = false;
  int err_code = 0;
  int reserved = 0;
  bool has_data = false;
  BlockData data{};

  std::string str() const;
};

Flit encode_header(const Message& msg);
Message decode_header(Flit flit);
Flit encode_data_flit(const BlockData& data, int index);
void decode_data_flit(Flit flit, int index, BlockData& data);
std::vector<Flit> encode_message(const Message& msg);

// Address map
struct Mode {
  int rlog = 3;
  bool hash = false;
  bool lazy = true;
  int pace = 8;
};

struct AddressMap {
  int home = 0;
  int set = 0;
  uint32_t tag = 0;
  uint32_t upper = 0;
  int rbi = 0;
};

AddressMap map_address(Addr addr, int rlog, bool hash);
Addr make_address(uint32_t upper, int set, int home, int rbi, int rlog, bool hash);
Addr region_base(Addr addr, int rlog);
Addr group_base(Addr addr);
uint16_t block_bit(Addr addr);
uint16_t region_group_mask(Addr addr, int rlog);
bool same_region(Addr a, Addr b, int rlog);

struct LlcCommand {
  int op = 0;
  Addr addr = 0;
  int core = 0;
  int txn = 0;
  int grant = 0;
  int tracker = 0;
  int gen = 0;
  BlockData data{};

  std::string str() const;
};

// Decision trace of one S5 lookup
struct Decision {
  bool parked = false;
  bool retried = false;
  int opcode = 0;
  int src = 0;
  int txn = 0;
  Addr addr = 0;
  int buf_id = 0;
  int set = 0;
  int hit = 0;
  bool stale = false;
  bool demotion = false;
  bool evict = false;
  bool fold = false;
  bool victim_region = false;
  Addr victim_addr = 0;
  int victim_owner = 0;
  uint16_t victim_mask = 0;
  bool recover = false;
  bool uncontained = false;

  std::string str() const;
};

enum class DirState { I, S, EM, R };

// Bits that the harness flips in one directory entry
enum class EccFault {
  Single,   // one bit in key copy A, key copy B or the body
  KeyCopy,  // two bits in one key copy, the other copy good
  Body,     // two bits in the body of a valid entry
  Key,      // two bits in each key copy
};

struct BlockRecord {
  DirState state = DirState::I;
  CoreSet sharers;
  int owner = -1;

  std::string str() const;
};

enum class Port { Snoop = 0, Response = 1, Llc = 2 };
constexpr int kNumPorts = 3;
const char* port_name(Port port);

// One outbound message that the model expects the slice to send
struct Expected {
  uint64_t id = 0;
  Port port = Port::Snoop;
  Message msg;
  LlcCommand cmd;
  uint64_t txn_id = 0;
  uint64_t request_id = 0;
  uint64_t accepted = 0;
  int request_opcode = 0;
  uint64_t created = 0;
  uint64_t block_order = 0;
  bool dir_inv = false;

  std::string str() const;
};

// Reported for every outbound message that matched
struct MatchInfo {
  Port port = Port::Snoop;
  uint64_t cycle = 0;
  uint64_t request_id = 0;
  uint64_t accepted = 0;
  bool first_of_request = false;
  int opcode = 0;
  int request_opcode = 0;
};

// Reported when a request transaction retires
struct RetireInfo {
  uint64_t request_id = 0;
  int opcode = 0;
  Addr addr = 0;
  uint64_t decided = 0;
  uint64_t retired = 0;
};

struct ErrorLog {
  bool valid = false;
  bool overflow = false;
  int type = 0;
  int source = 0;
  int way = 0;
  bool region = false;
  Addr addr = 0;
  uint32_t logged = 0;
};

// Events that the test plan's cover points count
enum Cover : int {
  COV_DEMOTION = 0,
  COV_FOLD,
  COV_REGION_EVICT,
  COV_BLOCK_EVICT_S,
  COV_BLOCK_EVICT_EM,
  COV_COMPACK_FIRST,
  COV_STALE_PUT,
  COV_STALE_UPGRADE,
  COV_STALE_OWNER,
  COV_PARK,
  COV_RETRY,
  COV_FORWARD,
  COV_FWD_NO_DATA,
  COV_EXTENSION,
  COV_REJECT_ACK,
  COV_REJECT_INGRESS,
  COV_WRITEBACK,
  COV_UPGRADE_GRANT,
  COV_RECOVERY,
  COV_UNCONTAINED,
  kNumCovers,
};
const char* cover_name(int cover);

class RefModel {
 public:
  using FailureHandler = std::function<void(const std::string&)>;
  using MatchHandler = std::function<void(const MatchInfo&)>;
  using RetireHandler = std::function<void(const RetireInfo&)>;

  explicit RefModel(int home_id, Mode mode = Mode{});

  void on_failure(FailureHandler handler) { failure_ = std::move(handler); }
  void on_match(MatchHandler handler) { match_ = std::move(handler); }
  void on_retire(RetireHandler handler) { retire_ = std::move(handler); }

  // Inputs of the slice, in the order the harness saw them
  void request(uint64_t cycle, const Message& msg);
  void response(uint64_t cycle, const Message& msg);
  void decide(uint64_t cycle, const Decision& decision);

  // Bits flipped by the harness in a set with no lookup in flight and an empty write buffer
  void inject(uint64_t cycle, int set, int way, Addr addr, bool region, int owner, EccFault fault);

  // Outputs of the slice, compared with the expectations
  void snoop_out(uint64_t cycle, const Message& msg);
  void response_out(uint64_t cycle, const Message& msg);
  void llc_request(uint64_t cycle, const LlcCommand& cmd);

  // Mode change with its drain, flush walk, Flush and commit
  bool mode_write(uint64_t cycle, const Mode& next, bool walk_running);
  void set_pace(int pace) { mode_.pace = pace; }
  void flush_done(uint64_t cycle);
  void request_receiving(bool busy) { receiving_ = busy; }
  void tick(uint64_t cycle) { maybe_start_flush(cycle); }
  bool commit(uint64_t cycle);
  void reset();
  bool draining() const { return phase_ != ModePhase::Running && phase_ != ModePhase::Flushed; }
  bool flushed() const { return phase_ == ModePhase::Flushed; }
  bool flush_sent() const { return phase_ == ModePhase::FlushSent || phase_ == ModePhase::Flushed; }
  bool request_in_open() const { return phase_ == ModePhase::Running; }
  const Mode& pending_mode() const { return next_mode_; }
  uint64_t flush_evictions() const { return flush_evictions_; }
  uint64_t flush_started() const { return flush_started_; }

  // Registers that software reads
  uint32_t counter(int index) const { return counters_[index]; }
  void clear_counter(int index) { counters_[index] = 0; }
  const ErrorLog& error_log() const { return log_; }
  void clear_error_log() { log_ = ErrorLog{}; }
  uint32_t irq_status() const { return irq_status_; }
  void clear_irq_status(uint32_t bits) { irq_status_ &= ~bits; }

  // State queries for invariants and tests
  const Mode& mode() const { return mode_; }
  int home_id() const { return home_id_; }
  BlockRecord record(Addr block) const;
  bool awaits(Addr block, int core) const;
  bool ever_targeted(int tracker, int gen, int core) const;
  int last_generation(int tracker) const { return last_gen_[tracker]; }
  bool eviction_binding(int tracker, int gen) const;
  bool block_locked(Addr block) const;
  int set_occupancy(int set) const;
  int active_transactions() const { return static_cast<int>(txns_.size()); }
  int pending_requests() const { return static_cast<int>(pending_.size()); }
  size_t outstanding_expectations() const;
  std::vector<Expected> expectations(Port port) const;
  bool quiet() const;
  std::vector<std::string> leftovers() const;
  uint64_t cover(int index) const { return covers_[index]; }
  double mean_occupancy() const;
  uint64_t retired_requests() const { return retired_requests_; }
  uint64_t decided_requests() const { return decided_requests_; }

  // Blocks under a region bit R{o}, which no core other than o may hold (o itself may have dropped one after a
  // recovery). Uncontained blocks are left out.
  std::vector<Addr> region_blocks() const;

  // Blocks whose tracking a key error removed, exempt from invariants and data checks
  std::vector<Addr> uncontained_blocks() const;

  // Transient state that the race cover points look at
  bool region_evicting(Addr block) const;
  bool evicting_from(Addr block, int core) const;
  bool forward_pending(Addr block, int core) const;
  bool set_fully_locked(int set) const;
  std::vector<Addr> foldable_blocks(int set) const;
  uint64_t folds_lost() const { return folds_lost_; }

 private:
  struct Entry {
    uint64_t id = 0;
    bool region = false;
    Addr addr = 0;
    bool em = false;
    CoreSet sharers;
    int owner = -1;
    uint16_t presence = 0;
    bool key_lost = false;
  };

  // Ways that one lookup took for a recovery or a lost key
  struct Taken {
    bool recovery = false;
    uint64_t lost_key = 0;
  };

  enum class Kind { Request, EvictBlock, EvictRegion, Recover };
  enum class Follow { None, ReadSend, GrantM };

  struct Txn {
    uint64_t id = 0;
    Kind kind = Kind::Request;
    Addr addr = 0;
    int rlog = 0;
    int tid = -1;
    int gen = -1;
    int opcode = 0;
    int requester = -1;
    int txn = 0;
    uint64_t request_id = 0;
    uint64_t accepted = 0;
    uint64_t decided = 0;
    bool expect_compack = false;
    bool compack = false;
    CoreSet pending;
    CoreSet targets;
    uint16_t pending_blocks = 0;
    int owner = -1;
    uint16_t evict_mask = 0;
    Follow follow = Follow::None;
    int follow_grant = 0;
    bool forward = false;
    int forward_grant = 0;
    bool fwd_ack = false;
    bool compack_first = false;
    std::set<uint64_t> entries;
    int backinvs_sent = 0;
    uint16_t sent_blocks = 0;
    std::array<uint64_t, kGroupBlocks> block_sent_at{};
    uint64_t last_backinv = 0;
    bool sent_any = false;
    bool lock_region = false;
    CoreSet sent_cores;
    std::array<uint64_t, kCores> sent_at{};
    std::map<uint64_t, uint64_t> blockers;
  };

  struct Pending {
    uint64_t id = 0;
    Message msg;
    uint64_t accepted = 0;
  };

  void fail(uint64_t cycle, const std::string& what);
  void log_event(int type, int source, Addr addr, int irq_class, int way = 0, bool region = false);
  void reject(uint64_t cycle, int type, int source, Addr addr);
  void count_stale(int type, int source, Addr addr);

  std::vector<Entry>& set_of(Addr addr);
  const std::vector<Entry>& set_of(Addr addr) const;
  int find_block_entry(const std::vector<Entry>& set, Addr block) const;
  int find_region_bit(const std::vector<Entry>& set, Addr block) const;
  int find_own_region(const std::vector<Entry>& set, Addr block, int owner) const;
  bool tracks_active_block(const Entry& entry) const;
  bool involved(const Entry& entry, uint64_t cycle) const;

  uint64_t new_txn(Kind kind, Addr addr, uint64_t cycle);
  void expect_message(Port port, const Message& msg, uint64_t txn_id, uint64_t request_id, uint64_t cycle,
                      bool dir_inv, uint64_t accepted = 0);
  void expect_llc(const LlcCommand& cmd, uint64_t txn_id, uint64_t request_id, uint64_t cycle,
                  uint64_t accepted = 0);
  Message snoop(int opcode, int dst, Addr addr, uint16_t mask) const;
  LlcCommand read_send(Addr addr, int core, int txn, int grant) const;
  void send_follow_up(Txn& txn, uint64_t cycle);
  void maybe_retire(uint64_t txn_id, uint64_t cycle);

  bool holds(const Txn& txn, Addr block) const;
  bool answers_sent_snoop(const Txn& txn, int core, uint64_t cycle) const;
  bool answers_sent_blocks(const Txn& txn, uint16_t mask, uint64_t cycle) const;
  bool binding_ok(const Txn& txn, int tid, int gen, std::string& why) const;
  void bind(Txn& txn, int tid, int gen);
  void match(Port port, uint64_t cycle, const Message* msg, const LlcCommand* cmd);

  void decide_request(uint64_t cycle, const Decision& d, const Pending& req);
  void decide_internal(uint64_t cycle, const Decision& d);
  bool place_victim(uint64_t cycle, const Decision& d, std::vector<Entry>& set, const std::set<uint64_t>& touched);
  uint64_t evict_entry(uint64_t cycle, const Entry& victim);

  void maybe_start_flush(uint64_t cycle);

  void count_ecc(uint64_t issue, int set, bool invalidates_key);
  void log_entry(int type, int set, int way, uint64_t issue, int irq_class);
  void mark_lost_keys(int set, uint64_t issue);
  void drop_lost_key(int set, const Taken& taken);
  void rewrite_way(int set, int way, uint64_t issue);
  void rewrite_entries(int set, const std::set<uint64_t>& ids, uint64_t issue);
  Taken take_uncorrectable(uint64_t cycle, uint64_t issue, int set, const Decision& d);
  uint16_t recovery_mask(uint64_t issue, int set, const Entry& entry) const;
  void start_recovery(uint64_t cycle, const Decision& d, const Entry& entry, uint16_t mask);
  bool trackers_may_be_full(uint64_t cycle) const;
  bool drop_flush_eviction(uint64_t cycle, const Entry& entry);

  enum class ModePhase { Running, Draining, Flushing, FlushSent, Flushed };

  int home_id_;
  Mode mode_;
  Mode next_mode_;
  ModePhase phase_ = ModePhase::Running;
  struct FlushEntry {
    bool region = false;
    Addr addr = 0;
    int owner = -1;
    int set = 0;
    bool walked = false;
    uint64_t txn_id = 0;
  };
  std::vector<FlushEntry> flush_entries_;
  int flush_last_set_ = 0;
  uint64_t flush_evictions_ = 0;
  uint64_t flush_started_ = 0;
  bool receiving_ = false;
  uint64_t flush_hold_until_ = 0;
  FailureHandler failure_;
  MatchHandler match_;
  RetireHandler retire_;

  std::vector<std::vector<Entry>> sets_;
  std::map<uint64_t, Txn> txns_;
  std::deque<Pending> pending_;
  std::list<Expected> expected_[kNumPorts];
  std::map<Addr, uint64_t> llc_block_seq_;
  std::array<int, kTrackers> last_gen_{};
  std::set<std::pair<int, int>> retired_bindings_;
  std::map<std::pair<int, int>, CoreSet> binding_targets_;

  int deciding_opcode_ = 0;
  uint64_t next_id_ = 1;
  uint64_t next_order_ = 1;
  std::array<uint32_t, kNumCounters> counters_{};
  std::array<uint64_t, kNumCovers> covers_{};
  ErrorLog log_;
  uint32_t irq_status_ = 0;
  std::set<uint64_t> first_seen_;
  struct Retired {
    uint64_t cycle = 0;
    Addr addr = 0;
    std::set<uint64_t> entries;
  };
  std::deque<Retired> recently_retired_;
  uint64_t retired_requests_ = 0;
  uint64_t decided_requests_ = 0;
  uint64_t occupancy_sum_ = 0;
  uint64_t folds_lost_ = 0;

  struct Fault {
    uint64_t cycle = 0;
    int set = 0;
    int way = 0;
    Addr addr = 0;
    bool region = false;
    int owner = -1;
    EccFault kind = EccFault::Single;
    uint64_t entry_id = 0;
    Entry entry;
    bool taken = false;
    bool rewritten = false;
    uint64_t rewrite_issue = 0;
  };
  std::vector<Fault> faults_;
  std::set<Addr> uncontained_;
  int scrub_start_ = 0;
  std::deque<uint64_t> retire_cycles_;
  std::set<uint64_t> last_touched_;
};

}  // namespace bzd
