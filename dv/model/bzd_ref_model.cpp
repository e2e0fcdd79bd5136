// Brazos-DIR reference model

#include "bzd_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace bzd {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string core_list(const CoreSet& cores) {
  std::string text = "{";
  bool first = true;
  for (int core = 0; core < kCores; ++core) {
    if (!cores[core]) continue;
    if (!first) text += ",";
    text += std::to_string(core);
    first = false;
  }
  return text + "}";
}

uint64_t get_bits(Flit flit, int lsb, int width) {
  return static_cast<uint64_t>((flit >> lsb) & ((Flit{1} << width) - 1));
}

void put_bits(Flit& flit, int lsb, int width, uint64_t value) {
  Flit field_mask = ((Flit{1} << width) - 1) << lsb;
  flit = (flit & ~field_mask) | ((Flit{value} << lsb) & field_mask);
}

uint32_t fold_home(uint32_t upper) {
  return (upper & 0x7f) ^ ((upper >> 7) & 0x7f) ^ ((upper >> 14) & 0x7f) ^ ((upper >> 21) & 0xf);
}

uint32_t fold_set(uint32_t upper) {
  return (upper & 0x3ff) ^ ((upper >> 10) & 0x3ff) ^ ((upper >> 20) & 0x1f);
}

int popcount16(uint16_t value) { return __builtin_popcount(value); }

}  // namespace

// Message classes and names

const char* opcode_name(int opcode) {
  switch (opcode) {
    case OP_NONE: return "None";
    case OP_GETS: return "GetS";
    case OP_GETM: return "GetM";
    case OP_UPGRADE: return "Upgrade";
    case OP_PUTS: return "PutS";
    case OP_PUTE: return "PutE";
    case OP_PUTM: return "PutM";
    case OP_INV: return "Inv";
    case OP_FWDGETS: return "FwdGetS";
    case OP_FWDGETM: return "FwdGetM";
    case OP_BACKINV: return "BackInv";
    case OP_INVACK: return "InvAck";
    case OP_FWDACK: return "FwdAck";
    case OP_FWDDATA: return "FwdData";
    case OP_WBDATA: return "WbData";
    case OP_COMPACK: return "CompAck";
    case OP_GRANTM: return "GrantM";
    case OP_PUTACK: return "PutAck";
    case OP_ERROR: return "Error";
    case OP_DATA: return "Data";
    default: return "reserved";
  }
}

int message_class(int opcode) {
  switch (opcode) {
    case OP_GETS:
    case OP_GETM:
    case OP_UPGRADE:
    case OP_PUTS:
    case OP_PUTE:
    case OP_PUTM: return CLASS_REQUEST;
    case OP_INV:
    case OP_FWDGETS:
    case OP_FWDGETM:
    case OP_BACKINV: return CLASS_SNOOP;
    case OP_INVACK:
    case OP_FWDACK:
    case OP_FWDDATA:
    case OP_WBDATA:
    case OP_COMPACK: return CLASS_RSP_IN;
    case OP_GRANTM:
    case OP_PUTACK:
    case OP_ERROR: return CLASS_RSP_OUT;
    case OP_DATA: return CLASS_DATA;
    default: return CLASS_RESERVED;
  }
}

int message_flits(int opcode) {
  switch (opcode) {
    case OP_PUTM:
    case OP_FWDDATA:
    case OP_WBDATA:
    case OP_DATA: return 5;
    default: return 1;
  }
}

bool is_request(int opcode) { return message_class(opcode) == CLASS_REQUEST; }

const char* port_name(Port port) {
  switch (port) {
    case Port::Snoop: return "snoop out";
    case Port::Response: return "response out";
    default: return "LLC request";
  }
}

const char* cover_name(int cover) {
  static const char* names[kNumCovers] = {
      "demotion",        "fold",           "region eviction", "block eviction S", "block eviction EM",
      "CompAck first",   "stale Put",      "stale Upgrade",   "stale Get",        "park",
      "retry",           "forward",        "forward no data", "extension",        "rejected ack",
      "rejected ingress", "writeback",     "GrantM",          "recovery",         "uncontained"};
  return names[cover];
}

std::string Message::str() const {
  std::ostringstream out;
  out << opcode_name(opcode) << " src " << src << " dst " << dst;
  if (requester) out << " requester " << requester;
  out << " txn " << txn << " tracker " << tracker << " gen " << gen << " addr " << hex(addr);
  if (grant) out << " grant " << grant;
  if (mask) out << " mask " << hex(mask);
  if (data_sent) out << " data_sent";
  if (err_code) out << " err " << err_code;
  if (reserved) out << " reserved " << hex(reserved);
  return out.str();
}

std::string LlcCommand::str() const {
  std::ostringstream out;
  switch (op) {
    case LLC_READSEND:
      out << "ReadSend addr " << hex(addr) << " core " << core << " txn " << txn << " grant " << grant << " tracker "
          << tracker << " gen " << gen;
      break;
    case LLC_WRITE: out << "Write addr " << hex(addr) << " data[0] " << hex(data[0]); break;
    case LLC_FLUSH: out << "Flush"; break;
    default: out << "op " << op << " addr " << hex(addr);
  }
  return out.str();
}

std::string Decision::str() const {
  std::ostringstream out;
  out << opcode_name(opcode) << " src " << src << " txn " << txn << " addr " << hex(addr) << " set " << set;
  if (parked) out << " parked";
  if (retried) out << " retried";
  out << " hit " << hit;
  if (stale) out << " stale";
  if (demotion) out << " demotion";
  if (evict || fold) {
    out << (fold ? " fold " : " evict ") << (victim_region ? "region " : "block ") << hex(victim_addr) << " owner "
        << victim_owner << " mask " << hex(victim_mask);
  }
  if (recover) {
    out << " recover " << (victim_region ? "region " : "block ") << hex(victim_addr) << " mask " << hex(victim_mask);
  }
  if (uncontained) out << " uncontained";
  return out.str();
}

std::string BlockRecord::str() const {
  switch (state) {
    case DirState::I: return "I";
    case DirState::S: return "S" + core_list(sharers);
    case DirState::EM: return "EM{" + std::to_string(owner) + "}";
    default: return "R{" + std::to_string(owner) + "}";
  }
}

std::string Expected::str() const {
  std::string text = std::string(port_name(port)) + ": ";
  return text + (port == Port::Llc ? cmd.str() : msg.str());
}

// Flit coding

Flit encode_header(const Message& msg) {
  Flit flit = 0;
  put_bits(flit, 0, 5, msg.opcode);
  put_bits(flit, 5, 8, msg.src);
  put_bits(flit, 13, 8, msg.dst);
  put_bits(flit, 21, 8, msg.requester);
  put_bits(flit, 29, 8, msg.txn);
  put_bits(flit, 37, 6, msg.tracker);
  put_bits(flit, 43, 8, msg.gen);
  put_bits(flit, 51, 42, msg.addr);
  put_bits(flit, 93, 2, msg.grant);
  put_bits(flit, 95, 16, msg.mask);
  put_bits(flit, 111, 1, msg.data_sent);
  put_bits(flit, 112, 4, msg.err_code);
  put_bits(flit, 116, 12, msg.reserved);
  return flit;
}

Message decode_header(Flit flit) {
  Message msg;
  msg.opcode = static_cast<int>(get_bits(flit, 0, 5));
  msg.src = static_cast<int>(get_bits(flit, 5, 8));
  msg.dst = static_cast<int>(get_bits(flit, 13, 8));
  msg.requester = static_cast<int>(get_bits(flit, 21, 8));
  msg.txn = static_cast<int>(get_bits(flit, 29, 8));
  msg.tracker = static_cast<int>(get_bits(flit, 37, 6));
  msg.gen = static_cast<int>(get_bits(flit, 43, 8));
  msg.addr = get_bits(flit, 51, 42);
  msg.grant = static_cast<int>(get_bits(flit, 93, 2));
  msg.mask = static_cast<uint16_t>(get_bits(flit, 95, 16));
  msg.data_sent = get_bits(flit, 111, 1) != 0;
  msg.err_code = static_cast<int>(get_bits(flit, 112, 4));
  msg.reserved = static_cast<int>(get_bits(flit, 116, 12));
  return msg;
}

Flit encode_data_flit(const BlockData& data, int index) {
  return (Flit{data[2 * (index - 1) + 1]} << 64) | Flit{data[2 * (index - 1)]};
}

void decode_data_flit(Flit flit, int index, BlockData& data) {
  data[2 * (index - 1)] = static_cast<uint64_t>(flit);
  data[2 * (index - 1) + 1] = static_cast<uint64_t>(flit >> 64);
}

std::vector<Flit> encode_message(const Message& msg) {
  std::vector<Flit> flits{encode_header(msg)};
  if (message_flits(msg.opcode) == 5) {
    for (int index = 1; index <= 4; ++index) flits.push_back(encode_data_flit(msg.data, index));
  }
  return flits;
}

// Address map

AddressMap map_address(Addr addr, int rlog, bool hash) {
  AddressMap map;
  Addr shifted = (addr & kBlockAddrMask) >> rlog;
  map.rbi = static_cast<int>(addr & ((Addr{1} << rlog) - 1));
  map.home = static_cast<int>(shifted & 0x7f);
  map.set = static_cast<int>((shifted >> 7) & 0x3ff);
  map.upper = static_cast<uint32_t>(shifted >> 17);
  map.tag = (map.upper << rlog) | static_cast<uint32_t>(map.rbi);
  if (hash) {
    map.home ^= static_cast<int>(fold_home(map.upper));
    map.set ^= static_cast<int>(fold_set(map.upper));
  }
  return map;
}

Addr make_address(uint32_t upper, int set, int home, int rbi, int rlog, bool hash) {
  uint32_t raw_home = static_cast<uint32_t>(home);
  uint32_t raw_set = static_cast<uint32_t>(set);
  upper &= (1u << (25 - rlog)) - 1;
  if (hash) {
    raw_home ^= fold_home(upper);
    raw_set ^= fold_set(upper);
  }
  Addr shifted = (Addr{upper} << 17) | (Addr{raw_set & 0x3ff} << 7) | Addr{raw_home & 0x7f};
  return ((shifted << rlog) | static_cast<Addr>(rbi)) & kBlockAddrMask;
}

Addr region_base(Addr addr, int rlog) { return (addr >> rlog) << rlog; }

Addr group_base(Addr addr) { return addr & ~Addr{15}; }

uint16_t block_bit(Addr addr) { return static_cast<uint16_t>(1u << (addr & 15)); }

uint16_t region_group_mask(Addr addr, int rlog) {
  uint32_t ones = (1u << (1u << rlog)) - 1;
  return static_cast<uint16_t>(ones << (region_base(addr, rlog) & 15));
}

bool same_region(Addr a, Addr b, int rlog) { return (a >> rlog) == (b >> rlog); }

// Model

RefModel::RefModel(int home_id, Mode mode) : home_id_(home_id), mode_(mode), next_mode_(mode), sets_(kSets) {
  last_gen_.fill(-1);
}

void RefModel::fail(uint64_t cycle, const std::string& what) {
  std::string text = "cycle " + std::to_string(cycle) + ": " + what;
  if (failure_) {
    failure_(text);
  } else {
    std::fprintf(stderr, "model: %s\n", text.c_str());
  }
}

void RefModel::log_event(int type, int source, Addr addr, int irq_class, int way, bool region) {
  if (!log_.valid) {
    log_.valid = true;
    log_.type = type;
    log_.source = source;
    log_.way = way;
    log_.region = region;
    log_.addr = addr;
  } else {
    log_.overflow = true;
  }
  ++log_.logged;
  irq_status_ |= 1u << irq_class;
}

void RefModel::reject(uint64_t cycle, int type, int source, Addr addr) {
  (void)cycle;
  ++counters_[CNT_REJECT];
  covers_[type == LOG_ACK ? COV_REJECT_ACK : COV_REJECT_INGRESS]++;
  log_event(type, source, addr, IRQ_REJECTED);
}

void RefModel::count_stale(int type, int source, Addr addr) {
  ++counters_[CNT_STALE];
  log_event(type, source, addr, IRQ_STALE);
  covers_[type == LOG_STALE_PUT ? COV_STALE_PUT : type == LOG_STALE_UPGRADE ? COV_STALE_UPGRADE : COV_STALE_OWNER]++;
}

std::vector<RefModel::Entry>& RefModel::set_of(Addr addr) {
  return sets_[map_address(addr, mode_.rlog, mode_.hash).set];
}

const std::vector<RefModel::Entry>& RefModel::set_of(Addr addr) const {
  return sets_[map_address(addr, mode_.rlog, mode_.hash).set];
}

int RefModel::find_block_entry(const std::vector<Entry>& set, Addr block) const {
  for (size_t index = 0; index < set.size(); ++index) {
    if (!set[index].key_lost && !set[index].region && set[index].addr == block) return static_cast<int>(index);
  }
  return -1;
}

int RefModel::find_region_bit(const std::vector<Entry>& set, Addr block) const {
  Addr base = region_base(block, mode_.rlog);
  for (size_t index = 0; index < set.size(); ++index) {
    const Entry& entry = set[index];
    if (entry.key_lost) continue;
    if (entry.region && entry.addr == base && (entry.presence >> (block - base)) & 1) return static_cast<int>(index);
  }
  return -1;
}

int RefModel::find_own_region(const std::vector<Entry>& set, Addr block, int owner) const {
  if (mode_.rlog == 0) return -1;
  Addr base = region_base(block, mode_.rlog);
  for (size_t index = 0; index < set.size(); ++index) {
    const Entry& entry = set[index];
    if (!entry.key_lost && entry.region && entry.addr == base && entry.owner == owner) return static_cast<int>(index);
  }
  return -1;
}

// An entry that tracks the block of an active request is always locked.
bool RefModel::tracks_active_block(const Entry& entry) const {
  for (const auto& [id, txn] : txns_) {
    if (txn.kind != Kind::Request) continue;
    if (!entry.region && entry.addr == txn.addr) return true;
    if (entry.region && region_base(txn.addr, mode_.rlog) == entry.addr &&
        ((entry.presence >> (txn.addr - entry.addr)) & 1)) {
      return true;
    }
  }
  return false;
}

// An entry that an active request touched may also count as locked, as the slice records its way, and so may
// one whose transaction has just had its last acknowledgement accepted.
bool RefModel::involved(const Entry& entry, uint64_t cycle) const {
  if (tracks_active_block(entry)) return true;
  for (const auto& [id, txn] : txns_) {
    if (txn.entries.count(entry.id)) return true;
    if (txn.kind != Kind::Recover) continue;
    int blocks = entry.region ? 1 << mode_.rlog : 1;
    for (int index = 0; index < blocks; ++index) {
      if (holds(txn, entry.addr + static_cast<Addr>(index))) return true;
    }
  }
  for (const auto& retired : recently_retired_) {
    if (retired.cycle + kRetireWindow < cycle) continue;
    if (retired.entries.count(entry.id)) return true;
    if (!entry.region && entry.addr == retired.addr) return true;
    if (entry.region && region_base(retired.addr, mode_.rlog) == entry.addr) return true;
  }
  return false;
}

bool RefModel::holds(const Txn& txn, Addr block) const {
  switch (txn.kind) {
    case Kind::Request:
    case Kind::EvictBlock: return txn.addr == block;
    case Kind::EvictRegion: return region_base(block, txn.rlog) == txn.addr;
    case Kind::Recover: return txn.lock_region ? region_base(block, txn.rlog) == txn.addr : txn.addr == block;
  }
  return false;
}

// An answer counts only when it arrives in a cycle after the snoop to its core left the slice
bool RefModel::answers_sent_snoop(const Txn& txn, int core, uint64_t cycle) const {
  return txn.sent_cores[core] && txn.sent_at[core] < cycle;
}

// Every block of the mask had its BackInv of a region victim valid on snoop out before this cycle
bool RefModel::answers_sent_blocks(const Txn& txn, uint16_t mask, uint64_t cycle) const {
  if (!mask || (mask & txn.sent_blocks) != mask) return false;
  for (int index = 0; index < kGroupBlocks; ++index) {
    if (((mask >> index) & 1) && txn.block_sent_at[static_cast<size_t>(index)] >= cycle) return false;
  }
  return true;
}

bool RefModel::block_locked(Addr block) const {
  for (const auto& [id, txn] : txns_) {
    if (holds(txn, block)) return true;
  }
  return false;
}

BlockRecord RefModel::record(Addr block) const {
  BlockRecord rec;
  const auto& set = set_of(block);
  int index = find_block_entry(set, block);
  if (index >= 0) {
    const Entry& entry = set[index];
    rec.sharers = entry.sharers;
    if (entry.em) {
      rec.state = DirState::EM;
      for (int core = 0; core < kCores; ++core) {
        if (entry.sharers[core]) rec.owner = core;
      }
    } else {
      rec.state = DirState::S;
    }
    return rec;
  }
  index = find_region_bit(set, block);
  if (index >= 0) {
    rec.state = DirState::R;
    rec.owner = set[index].owner;
    rec.sharers[rec.owner] = true;
  }
  return rec;
}

bool RefModel::awaits(Addr block, int core) const {
  for (const auto& [id, txn] : txns_) {
    switch (txn.kind) {
      case Kind::Request:
      case Kind::EvictBlock:
        if (txn.addr == block && txn.pending[core]) return true;
        break;
      case Kind::EvictRegion:
        if (region_base(block, txn.rlog) == txn.addr && txn.owner == core && (txn.pending_blocks & block_bit(block))) {
          return true;
        }
        break;
      case Kind::Recover:
        if (holds(txn, block) && txn.pending[core]) return true;
        break;
    }
  }
  return false;
}

bool RefModel::ever_targeted(int tracker, int gen, int core) const {
  auto it = binding_targets_.find({tracker, gen});
  return it != binding_targets_.end() && it->second[core];
}

// An open eviction holds this tracker and generation
bool RefModel::eviction_binding(int tracker, int gen) const {
  for (const auto& [id, txn] : txns_) {
    bool eviction = txn.kind == Kind::EvictBlock || txn.kind == Kind::EvictRegion;
    if (eviction && txn.tid == tracker && txn.gen == gen) return true;
  }
  return false;
}

int RefModel::set_occupancy(int set) const { return static_cast<int>(sets_[set].size()); }

void RefModel::inject(uint64_t cycle, int set, int way, Addr addr, bool region, int owner, EccFault fault) {
  addr &= kBlockAddrMask;
  if (set < 0 || set >= kSets || way < 0 || way >= kWays) {
    fail(cycle,
         "error injected into set " + std::to_string(set) + " way " + std::to_string(way) + ", outside the array");
    return;
  }
  if (map_address(addr, mode_.rlog, mode_.hash).set != set) {
    fail(cycle, "error injected into set " + std::to_string(set) + " for block " + hex(addr) + " of another set");
    return;
  }

  // Find the entry that the harness flipped
  const auto& entries = sets_[set];
  int index = region ? find_own_region(entries, addr, owner) : find_block_entry(entries, addr);
  if (index < 0) {
    fail(cycle, "error injected into way " + std::to_string(way) + " of set " + std::to_string(set) +
                    ", where the model holds no " +
                    (region ? "region entry of core " + std::to_string(owner) : "block entry") +
                    " for " + hex(addr));
    return;
  }
  const Entry& entry = entries[static_cast<size_t>(index)];

  // Check that one way holds one entry
  for (const Fault& other : faults_) {
    if (other.set != set || other.rewritten) continue;
    if (other.way == way && other.entry_id != entry.id) {
      fail(cycle, "error injected into way " + std::to_string(way) + " of set " + std::to_string(set) + " for " +
                      hex(addr) + ", an earlier injection put another entry there");
    }
    if (other.way != way && other.entry_id == entry.id) {
      fail(cycle, "error injected into way " + std::to_string(way) + " of set " + std::to_string(set) + " for " +
                      hex(addr) + ", an earlier injection put that entry in way " + std::to_string(other.way));
    }
  }

  Fault added;
  added.cycle = cycle;
  added.set = set;
  added.way = way;
  added.addr = addr;
  added.region = region;
  added.owner = owner;
  added.kind = fault;
  added.entry_id = entry.id;
  added.entry = entry;
  faults_.push_back(added);
}

std::vector<Addr> RefModel::uncontained_blocks() const { return {uncontained_.begin(), uncontained_.end()}; }

std::vector<Addr> RefModel::region_blocks() const {
  std::vector<Addr> blocks;
  for (const auto& set : sets_) {
    for (const auto& entry : set) {
      if (!entry.region || entry.key_lost) continue;
      for (int index = 0; index < 16; ++index) {
        if (!((entry.presence >> index) & 1) || uncontained_.count(entry.addr + index)) continue;
        blocks.push_back(entry.addr + index);
      }
    }
  }
  return blocks;
}

size_t RefModel::outstanding_expectations() const {
  size_t count = 0;
  for (const auto& pool : expected_) count += pool.size();
  return count;
}

std::vector<Expected> RefModel::expectations(Port port) const {
  return {expected_[static_cast<int>(port)].begin(), expected_[static_cast<int>(port)].end()};
}

bool RefModel::quiet() const { return txns_.empty() && pending_.empty() && outstanding_expectations() == 0; }

std::vector<std::string> RefModel::leftovers() const {
  std::vector<std::string> lines;
  for (const auto& req : pending_) lines.push_back("request never decided: " + req.msg.str());
  for (const auto& [id, txn] : txns_) {
    std::ostringstream out;
    out << "transaction still active: addr " << hex(txn.addr) << " tracker " << txn.tid << " gen " << txn.gen;
    if (txn.kind == Kind::Request) {
      out << " " << opcode_name(txn.opcode) << " from " << txn.requester << " compack " << txn.compack;
    }
    out << " awaiting " << core_list(txn.pending) << " blocks " << hex(txn.pending_blocks);
    lines.push_back(out.str());
  }
  for (const auto& pool : expected_) {
    for (const auto& exp : pool) lines.push_back("expected but never sent: " + exp.str());
  }
  return lines;
}

bool RefModel::region_evicting(Addr block) const {
  for (const auto& [id, txn] : txns_) {
    if (txn.kind == Kind::EvictRegion && region_base(block, txn.rlog) == txn.addr) return true;
  }
  return false;
}

bool RefModel::evicting_from(Addr block, int core) const {
  for (const auto& [id, txn] : txns_) {
    if (txn.kind == Kind::EvictBlock && txn.addr == block && txn.pending[core]) return true;
    if (txn.kind == Kind::EvictRegion && region_base(block, txn.rlog) == txn.addr && txn.owner == core &&
        (txn.pending_blocks & block_bit(block))) {
      return true;
    }
  }
  return false;
}

bool RefModel::forward_pending(Addr block, int core) const {
  for (const auto& [id, txn] : txns_) {
    if (txn.kind == Kind::Request && txn.forward && txn.addr == block && txn.pending[core]) return true;
  }
  return false;
}

bool RefModel::set_fully_locked(int set) const {
  const auto& entries = sets_[static_cast<size_t>(set)];
  if (static_cast<int>(entries.size()) < kWays) return false;
  for (const Entry& entry : entries) {
    bool locked = entry.key_lost || tracks_active_block(entry);
    for (const auto& [id, txn] : txns_) locked |= txn.entries.count(entry.id) != 0;
    if (!locked) return false;
  }
  return true;
}

std::vector<Addr> RefModel::foldable_blocks(int set) const {
  std::vector<Addr> blocks;
  if (!mode_.lazy || mode_.rlog == 0) return blocks;
  const auto& entries = sets_[static_cast<size_t>(set)];
  for (const Entry& entry : entries) {
    if (entry.region || !entry.em || entry.key_lost) continue;
    int owner = static_cast<int>(entry.sharers._Find_first());
    Addr base = region_base(entry.addr, mode_.rlog);
    for (const Entry& other : entries) {
      if (other.key_lost) continue;
      if (other.region && other.addr == base && other.owner == owner) blocks.push_back(entry.addr);
    }
  }
  return blocks;
}

double RefModel::mean_occupancy() const {
  return retired_requests_ ? static_cast<double>(occupancy_sum_) / static_cast<double>(retired_requests_) : 0.0;
}

// Expectations

uint64_t RefModel::new_txn(Kind kind, Addr addr, uint64_t cycle) {
  Txn txn;
  txn.id = next_id_++;
  txn.kind = kind;
  txn.addr = addr;
  txn.rlog = mode_.rlog;
  txn.decided = cycle;
  txns_[txn.id] = txn;
  return txn.id;
}

void RefModel::expect_message(Port port, const Message& msg, uint64_t txn_id, uint64_t request_id, uint64_t cycle,
                              bool dir_inv, uint64_t accepted) {
  Expected exp;
  exp.id = next_id_++;
  exp.port = port;
  exp.msg = msg;
  exp.txn_id = txn_id;
  exp.request_id = request_id;
  exp.created = cycle;
  exp.dir_inv = dir_inv;
  exp.accepted = accepted;
  exp.request_opcode = deciding_opcode_;
  auto it = txns_.find(txn_id);
  if (it != txns_.end() && it->second.kind == Kind::Request) {
    exp.accepted = it->second.accepted;
    exp.request_opcode = it->second.opcode;
  }
  if (dir_inv) ++counters_[CNT_DIRINV];
  expected_[static_cast<int>(port)].push_back(exp);
}

void RefModel::expect_llc(const LlcCommand& cmd, uint64_t txn_id, uint64_t request_id, uint64_t cycle,
                          uint64_t accepted) {
  Expected exp;
  exp.id = next_id_++;
  exp.port = Port::Llc;
  exp.cmd = cmd;
  exp.txn_id = txn_id;
  exp.request_id = request_id;
  exp.created = cycle;
  exp.block_order = next_order_++;
  exp.accepted = accepted;
  exp.request_opcode = deciding_opcode_;
  auto it = txns_.find(txn_id);
  if (it != txns_.end() && it->second.kind == Kind::Request) {
    exp.accepted = it->second.accepted;
    exp.request_opcode = it->second.opcode;
  }
  expected_[static_cast<int>(Port::Llc)].push_back(exp);
}

Message RefModel::snoop(int opcode, int dst, Addr addr, uint16_t mask) const {
  Message msg;
  msg.opcode = opcode;
  msg.src = home_id_;
  msg.dst = dst;
  msg.addr = addr;
  msg.mask = mask;
  return msg;
}

LlcCommand RefModel::read_send(Addr addr, int core, int txn, int grant) const {
  LlcCommand cmd;
  cmd.op = LLC_READSEND;
  cmd.addr = addr;
  cmd.core = core;
  cmd.txn = txn;
  cmd.grant = grant;
  return cmd;
}

void RefModel::send_follow_up(Txn& txn, uint64_t cycle) {
  if (txn.follow == Follow::ReadSend) {
    expect_llc(read_send(txn.addr, txn.requester, txn.txn, txn.follow_grant), txn.id, txn.request_id, cycle);
  } else if (txn.follow == Follow::GrantM) {
    Message msg;
    msg.opcode = OP_GRANTM;
    msg.src = home_id_;
    msg.dst = txn.requester;
    msg.txn = txn.txn;
    msg.addr = txn.addr;
    msg.grant = GRANT_M;
    expect_message(Port::Response, msg, txn.id, txn.request_id, cycle, false);
    covers_[COV_UPGRADE_GRANT]++;
  }
  txn.follow = Follow::None;
}

void RefModel::maybe_retire(uint64_t txn_id, uint64_t cycle) {
  auto it = txns_.find(txn_id);
  if (it == txns_.end()) return;
  Txn& txn = it->second;
  bool done = false;
  switch (txn.kind) {
    case Kind::Request: done = txn.pending.none() && txn.compack && txn.follow == Follow::None; break;
    case Kind::EvictBlock: done = txn.pending.none(); break;
    case Kind::EvictRegion: done = txn.pending_blocks == 0; break;
    case Kind::Recover: done = txn.pending.none(); break;
  }
  if (!done) return;

  // Release the recoveries that wait for this transaction
  for (auto& [id, other] : txns_) {
    auto blocker = other.blockers.find(txn_id);
    if (blocker != other.blockers.end()) blocker->second = cycle;
  }
  retire_cycles_.push_back(cycle);
  while (!retire_cycles_.empty() && retire_cycles_.front() + kRetireWindow < cycle) retire_cycles_.pop_front();
  if (txn.kind == Kind::Request) {
    ++retired_requests_;
    occupancy_sum_ += cycle - txn.decided;
    if (retire_) retire_({txn.request_id, txn.opcode, txn.addr, txn.decided, cycle});
  }
  if (txn.kind == Kind::Request || txn.kind == Kind::Recover) {
    recently_retired_.push_back({cycle, txn.addr, txn.entries});
    while (!recently_retired_.empty() && recently_retired_.front().cycle + kRetireWindow < cycle) {
      recently_retired_.pop_front();
    }
  }
  txns_.erase(it);
  maybe_start_flush(cycle);
}

bool RefModel::binding_ok(const Txn& txn, int tid, int gen, std::string& why) const {
  if (txn.tid >= 0) {
    if (txn.tid == tid && txn.gen == gen) return true;
    why = "transaction uses tracker " + std::to_string(txn.tid) + " gen " + std::to_string(txn.gen) + ", message has " +
          std::to_string(tid) + " gen " + std::to_string(gen);
    return false;
  }
  for (const auto& [id, other] : txns_) {
    if (other.id != txn.id && other.tid == tid) {
      why = "tracker " + std::to_string(tid) + " is still held by transaction on " + hex(other.addr);
      return false;
    }
  }
  if (last_gen_[tid] >= 0 && gen != ((last_gen_[tid] + 1) & 0xff)) {
    why = "tracker " + std::to_string(tid) + " generation " + std::to_string(gen) + " after " +
          std::to_string(last_gen_[tid]) + ", expected an increment of one";
    return false;
  }
  return true;
}

void RefModel::bind(Txn& txn, int tid, int gen) {
  if (txn.tid >= 0) return;
  txn.tid = tid;
  txn.gen = gen;
  last_gen_[tid] = gen;
  CoreSet sources = txn.targets;
  if (txn.requester >= 0) sources[txn.requester] = true;
  if (txn.owner >= 0) sources[txn.owner] = true;
  binding_targets_[{tid, gen}] = sources;
}

void RefModel::match(Port port, uint64_t cycle, const Message* msg, const LlcCommand* cmd) {
  auto& pool = expected_[static_cast<int>(port)];
  auto same = [&](const Expected& exp) {
    if (port == Port::Llc) {
      if (exp.cmd.op != cmd->op) return false;
      if (cmd->op == LLC_FLUSH) return true;
      if (exp.cmd.addr != cmd->addr) return false;
      if (cmd->op == LLC_WRITE) return exp.cmd.data == cmd->data;
      return exp.cmd.core == cmd->core && exp.cmd.txn == cmd->txn && exp.cmd.grant == cmd->grant;
    }
    const Message& want = exp.msg;
    return want.opcode == msg->opcode && want.dst == msg->dst && want.addr == msg->addr && want.mask == msg->mask &&
           want.requester == msg->requester && want.txn == msg->txn && want.grant == msg->grant &&
           want.err_code == msg->err_code;
  };
  auto needs_binding = [&](const Expected& exp) {
    if (port == Port::Llc) return exp.cmd.op == LLC_READSEND;
    return exp.msg.opcode != OP_PUTACK && exp.msg.opcode != OP_ERROR;
  };
  int tid = port == Port::Llc ? cmd->tracker : msg->tracker;
  int gen = port == Port::Llc ? cmd->gen : msg->gen;
  std::string seen = port == Port::Llc ? cmd->str() : msg->str();

  std::list<Expected>::iterator chosen = pool.end();
  std::string why;
  bool any = false;
  for (auto it = pool.begin(); it != pool.end(); ++it) {
    if (!same(*it)) continue;
    any = true;
    if (!needs_binding(*it)) {
      if (tid != 0 || gen != 0) {
        why = "unused tracker and gen fields must be zero";
        continue;
      }
      chosen = it;
      break;
    }
    auto txn = txns_.find(it->txn_id);
    if (txn == txns_.end()) {
      why = "its transaction has already completed";
      continue;
    }
    if (binding_ok(txn->second, tid, gen, why)) {
      chosen = it;
      break;
    }
  }
  if (chosen == pool.end()) {
    std::string text = std::string("unexpected ") + port_name(port) + " " + seen;
    if (any) text += " (" + why + ")";
    Addr addr = port == Port::Llc ? cmd->addr : msg->addr;
    std::string near;
    for (const auto& exp : pool) {
      Addr other = port == Port::Llc ? exp.cmd.addr : exp.msg.addr;
      if (group_base(other) == group_base(addr)) near += "\n    expected " + exp.str();
    }
    fail(cycle, text + (near.empty() ? "\n    nothing expected for this block" : near));
    return;
  }

  // Keep every block's LLC commands in decision order
  if (port == Port::Llc && cmd->op != LLC_FLUSH) {
    for (const auto& exp : pool) {
      if (exp.id != chosen->id && exp.cmd.op != LLC_FLUSH && exp.cmd.addr == cmd->addr &&
          exp.block_order < chosen->block_order) {
        fail(cycle, "LLC command " + seen + " overtook the earlier " + exp.cmd.str());
        break;
      }
    }
  }
  if (port == Port::Llc && cmd->op == LLC_FLUSH) {
    if (!txns_.empty() || !pending_.empty() || expected_[static_cast<int>(Port::Llc)].size() > 1) {
      fail(cycle, "Flush sent before every tracker of the flush retired and every Write was sent");
    }
    phase_ = ModePhase::FlushSent;
  }

  Expected exp = *chosen;
  pool.erase(chosen);
  auto txn_it = txns_.find(exp.txn_id);
  if (txn_it != txns_.end()) {
    Txn& txn = txn_it->second;
    if (needs_binding(exp)) bind(txn, tid, gen);
    if (port == Port::Snoop && txn.kind == Kind::EvictRegion) {
      int interval = std::max(1, mode_.pace);
      if (txn.backinvs_sent > 0 && cycle - txn.last_backinv < static_cast<uint64_t>(interval)) {
        fail(cycle, "BackInv " + seen + " only " + std::to_string(cycle - txn.last_backinv) +
                        " cycles after the previous one of its region victim, PACE is " + std::to_string(interval));
      }
      ++txn.backinvs_sent;
      txn.last_backinv = cycle;
      txn.sent_blocks |= msg->mask;
      for (int index = 0; index < kGroupBlocks; ++index) {
        if ((msg->mask >> index) & 1) txn.block_sent_at[static_cast<size_t>(index)] = cycle;
      }
    }
    if (port == Port::Snoop) {
      txn.sent_cores[msg->dst] = true;
      txn.sent_at[msg->dst] = cycle;
    }
    if (port == Port::Snoop && txn.kind == Kind::Recover) {
      if (cycle < txn.decided + kRecoveryHold) {
        fail(cycle, "recovery BackInv " + seen + " only " + std::to_string(cycle - txn.decided) +
                        " cycles after the recovery's decision");
      }
      for (const auto& [id, retired] : txn.blockers) {
        if (retired < cycle) continue;
        auto older = txns_.find(id);
        std::string which = older != txns_.end() ? " on " + hex(older->second.addr) + " tracker " +
                                                        std::to_string(older->second.tid)
                                                  : "";
        fail(cycle, "recovery BackInv " + seen + " sent before the older transaction" + which +
                        " had its last acknowledgement");
        break;
      }
    }
    txn.sent_any = true;
  }
  if (match_) {
    MatchInfo info;
    info.port = port;
    info.cycle = cycle;
    info.request_id = exp.request_id;
    info.accepted = exp.accepted;
    info.opcode = port == Port::Llc ? cmd->op : msg->opcode;
    info.request_opcode = exp.request_opcode;
    info.first_of_request = exp.request_id != 0 && first_seen_.insert(exp.request_id).second;
    match_(info);
  }
}

// Outbound ports

void RefModel::snoop_out(uint64_t cycle, const Message& msg) {
  if (message_class(msg.opcode) != CLASS_SNOOP) {
    fail(cycle, std::string("opcode ") + opcode_name(msg.opcode) + " on snoop out: " + msg.str());
    return;
  }
  if (msg.src != home_id_ || msg.grant || msg.data_sent || msg.err_code || msg.reserved) {
    fail(cycle, "snoop with a wrong source or a nonzero unused field: " + msg.str());
  }
  match(Port::Snoop, cycle, &msg, nullptr);
}

void RefModel::response_out(uint64_t cycle, const Message& msg) {
  if (message_class(msg.opcode) != CLASS_RSP_OUT) {
    fail(cycle, std::string("opcode ") + opcode_name(msg.opcode) + " on response out: " + msg.str());
    return;
  }
  bool unused_dirty = msg.src != home_id_ || msg.requester || msg.mask || msg.data_sent || msg.reserved;
  if (msg.opcode != OP_ERROR && msg.err_code) unused_dirty = true;
  if (msg.opcode != OP_GRANTM && msg.grant) unused_dirty = true;
  if (unused_dirty) fail(cycle, "response with a wrong source or a nonzero unused field: " + msg.str());
  match(Port::Response, cycle, &msg, nullptr);
}

void RefModel::llc_request(uint64_t cycle, const LlcCommand& cmd) {
  if (cmd.op == LLC_NONE) {
    fail(cycle, "LLC command with op 0");
    return;
  }
  if (cmd.op == LLC_FLUSH && (cmd.addr || cmd.core || cmd.txn || cmd.grant || cmd.tracker || cmd.gen ||
                              cmd.data != BlockData{})) {
    fail(cycle, "Flush with a nonzero field: addr " + std::to_string(cmd.addr) + " core " + std::to_string(cmd.core) +
                    " txn " + std::to_string(cmd.txn) + " tracker " + std::to_string(cmd.tracker));
  }
  LlcCommand seen = cmd;
  if (cmd.op != LLC_READSEND) {
    seen.tracker = 0;
    seen.gen = 0;
  }
  match(Port::Llc, cycle, nullptr, &seen);
}

// Inputs

void RefModel::request(uint64_t cycle, const Message& msg) {
  receiving_ = false;
  if (phase_ == ModePhase::Flushing || phase_ == ModePhase::FlushSent || phase_ == ModePhase::Flushed) {
    fail(cycle, "request in accepted " + msg.str() + " while it must stay stopped for a mode change");
  }
  if (msg.src > kCores - 1) {
    reject(cycle, LOG_RANGE, msg.src, msg.addr);
    return;
  }
  int cls = message_class(msg.opcode);
  int code = ERRC_NONE;
  int type = LOG_NONE;
  if (cls == CLASS_RESERVED) {
    code = ERRC_RESERVED;
    type = LOG_RESERVED;
  } else if (cls != CLASS_REQUEST) {
    code = ERRC_CLASS;
    type = LOG_CLASS;
  } else if (map_address(msg.addr, mode_.rlog, mode_.hash).home != home_id_) {
    code = ERRC_HOME;
    type = LOG_HOME;
  }
  if (code != ERRC_NONE) {
    reject(cycle, type, msg.src, msg.addr);
    Message err;
    err.opcode = OP_ERROR;
    err.src = home_id_;
    err.dst = msg.src;
    err.txn = msg.txn;
    err.addr = msg.addr;
    err.err_code = code;
    expect_message(Port::Response, err, 0, 0, cycle, false);
    return;
  }
  Pending req;
  req.id = next_id_++;
  req.msg = msg;
  req.accepted = cycle;
  pending_.push_back(req);
}

void RefModel::response(uint64_t cycle, const Message& msg) {
  if (msg.src > kCores - 1) {
    reject(cycle, LOG_RANGE, msg.src, msg.addr);
    return;
  }
  int cls = message_class(msg.opcode);
  if (cls == CLASS_RESERVED) {
    reject(cycle, LOG_RESERVED, msg.src, msg.addr);
    return;
  }
  if (cls != CLASS_RSP_IN) {
    reject(cycle, LOG_CLASS, msg.src, msg.addr);
    return;
  }
  Txn* txn = nullptr;
  for (auto& [id, candidate] : txns_) {
    if (candidate.tid == msg.tracker && candidate.gen == msg.gen) txn = &candidate;
  }
  if (!txn) {
    reject(cycle, LOG_ACK, msg.src, msg.addr);
    return;
  }

  bool accepted = false;
  bool cleared = false;
  int src = msg.src;
  switch (msg.opcode) {
    case OP_COMPACK:
      accepted = txn->kind == Kind::Request && txn->expect_compack && !txn->compack && src == txn->requester &&
                 msg.addr == txn->addr;
      if (accepted) {
        txn->compack = true;
        if (txn->forward && !txn->fwd_ack) {
          txn->compack_first = true;
          covers_[COV_COMPACK_FIRST]++;
        }
      }
      break;
    case OP_INVACK:
      if (txn->kind == Kind::Request) {
        accepted = !txn->forward && txn->pending[src] && answers_sent_snoop(*txn, src, cycle) &&
                   msg.addr == txn->addr && msg.mask == 0;
      } else if (txn->kind == Kind::EvictBlock || txn->kind == Kind::Recover) {
        accepted = txn->pending[src] && answers_sent_snoop(*txn, src, cycle) && msg.addr == txn->addr &&
                   msg.mask == txn->evict_mask;
      } else if (txn->kind == Kind::EvictRegion) {
        accepted = src == txn->owner && msg.addr == txn->addr && popcount16(msg.mask) == 1 &&
                   (msg.mask & txn->pending_blocks) == msg.mask && answers_sent_blocks(*txn, msg.mask, cycle);
        if (accepted) txn->pending_blocks &= static_cast<uint16_t>(~msg.mask);
      }
      if (accepted && txn->kind != Kind::EvictRegion) {
        txn->pending[src] = false;
        cleared = true;
      }
      break;
    case OP_FWDACK:
      accepted = txn->kind == Kind::Request && txn->forward && txn->pending[src] &&
                 answers_sent_snoop(*txn, src, cycle) && msg.addr == txn->addr;
      if (accepted) {
        txn->pending[src] = false;
        txn->fwd_ack = true;
        if (!msg.data_sent) {
          covers_[COV_FWD_NO_DATA]++;
          expect_llc(read_send(txn->addr, txn->requester, txn->txn, txn->forward_grant), txn->id, txn->request_id,
                     cycle);
        }
      }
      break;
    case OP_FWDDATA:
      accepted = txn->kind == Kind::Request && txn->forward && txn->pending[src] &&
                 answers_sent_snoop(*txn, src, cycle) && msg.addr == txn->addr;
      if (accepted) {
        LlcCommand write;
        write.op = LLC_WRITE;
        write.addr = msg.addr;
        write.data = msg.data;
        expect_llc(write, txn->id, 0, cycle);
      }
      break;
    case OP_WBDATA:
      if (txn->kind == Kind::EvictBlock) {
        accepted = txn->owner == src && txn->pending[src] && answers_sent_snoop(*txn, src, cycle) &&
                   msg.addr == txn->addr;
      } else if (txn->kind == Kind::Recover) {
        accepted = txn->pending[src] && answers_sent_snoop(*txn, src, cycle) &&
                   group_base(msg.addr) == group_base(txn->addr) && (block_bit(msg.addr) & txn->evict_mask);
      } else if (txn->kind == Kind::EvictRegion) {
        accepted = txn->owner == src && region_base(msg.addr, txn->rlog) == txn->addr &&
                   (txn->pending_blocks & block_bit(msg.addr)) && answers_sent_blocks(*txn, block_bit(msg.addr), cycle);
      }
      if (accepted) {
        LlcCommand write;
        write.op = LLC_WRITE;
        write.addr = msg.addr;
        write.data = msg.data;
        expect_llc(write, txn->id, 0, cycle);
        covers_[COV_WRITEBACK]++;
      }
      break;
    default: break;
  }
  if (!accepted) {
    reject(cycle, LOG_ACK, msg.src, msg.addr);
    return;
  }
  if (cleared && txn->kind == Kind::Request && txn->pending.none() && txn->follow != Follow::None) {
    send_follow_up(*txn, cycle);
  }
  maybe_retire(txn->id, cycle);
}

// Decisions

void RefModel::decide(uint64_t cycle, const Decision& d) {
  const bool request_lookup = is_request(d.opcode);
  const uint64_t issue = cycle >= 4 ? cycle - 4 : 0;
  const int set = request_lookup ? map_address(d.addr, mode_.rlog, mode_.hash).set : d.set;

  // Count what the lookup read and take its lowest uncorrectable ways
  Taken taken;
  if (!faults_.empty()) {
    auto gone = [&](const Fault& fault) { return fault.rewritten && fault.rewrite_issue + 3 <= issue; };
    faults_.erase(std::remove_if(faults_.begin(), faults_.end(), gone), faults_.end());
    if (set >= 0 && set < kSets) {
      mark_lost_keys(set, issue);
      count_ecc(issue, set, d.uncontained);
    }
  }
  if (!faults_.empty() || d.recover || d.uncontained) taken = take_uncorrectable(cycle, issue, set, d);

  // A lost key alone leaves the lookup to decide, with the lost way counted as locked until it is gone
  const bool waits = d.parked || taken.recovery;
  if (!waits && request_lookup) ++counters_[CNT_LOOKUP];
  if (!request_lookup) {
    if (!waits) {
      decide_internal(cycle, d);
      if (d.evict) {
        for (Fault& fault : faults_) {
          bool same = fault.region ? d.victim_region && region_base(fault.addr, mode_.rlog) == d.victim_addr &&
                                         fault.owner == d.victim_owner
                                   : !d.victim_region && fault.addr == d.victim_addr;
          if (fault.set == d.set && same) rewrite_way(fault.set, fault.way, issue);
        }
      }
    }
    drop_lost_key(set, taken);
    return;
  }
  auto it = std::find_if(pending_.begin(), pending_.end(), [&](const Pending& req) {
    return req.msg.opcode == d.opcode && req.msg.src == d.src && req.msg.txn == d.txn && req.msg.addr == d.addr;
  });
  if (it == pending_.end()) {
    fail(cycle, "decision for a request that request in did not accept or that was already decided: " + d.str());
    drop_lost_key(set, taken);
    return;
  }
  if (d.retried) covers_[COV_RETRY]++;
  if (waits) {
    covers_[COV_PARK]++;
    drop_lost_key(set, taken);
    return;
  }
  for (auto older = pending_.begin(); older != it; ++older) {
    if (older->msg.addr == d.addr) {
      fail(cycle, "decided " + d.str() + " ahead of the older " + older->msg.str() + " for the same block");
      break;
    }
  }
  if (block_locked(d.addr)) {
    fail(cycle, "decided " + d.str() + " while its block is locked by an active transaction");
  }
  Pending req = *it;
  pending_.erase(it);
  ++decided_requests_;

  // Keep the entries of a set with live errors, to see which ways the decision rewrites
  bool watched = std::any_of(faults_.begin(), faults_.end(),
                             [&](const Fault& fault) { return fault.set == set && !fault.rewritten; });
  std::map<uint64_t, Entry> before;
  if (watched) {
    for (const Entry& entry : sets_[set]) before[entry.id] = entry;
  }
  last_touched_.clear();

  deciding_opcode_ = req.msg.opcode;
  decide_request(cycle, d, req);
  deciding_opcode_ = 0;

  if (watched) {
    std::set<uint64_t> rewritten = last_touched_;
    for (const auto& [id, old] : before) {
      auto now = std::find_if(sets_[set].begin(), sets_[set].end(), [&](const Entry& entry) { return entry.id == id; });
      bool same = now != sets_[set].end() && now->region == old.region && now->addr == old.addr && now->em == old.em &&
                  now->sharers == old.sharers && now->owner == old.owner && now->presence == old.presence;
      if (!same) rewritten.insert(id);
    }
    rewrite_entries(set, rewritten, issue);
  }
  drop_lost_key(set, taken);
  maybe_start_flush(cycle);
}

void RefModel::decide_request(uint64_t cycle, const Decision& d, const Pending& req) {
  const int r = req.msg.src;
  const Addr b = req.msg.addr;
  const int rlog = mode_.rlog;
  auto& set = set_of(b);
  AddressMap map = map_address(b, rlog, mode_.hash);
  if (d.set != map.set) {
    fail(cycle, "decision " + d.str() + " names set " + std::to_string(d.set) + ", the address maps to set " +
                    std::to_string(map.set));
  }

  const BlockRecord rec = record(b);
  const int block_index = find_block_entry(set, b);
  const int region_index = find_region_bit(set, b);
  const int own_index = find_own_region(set, b, r);
  const bool set_was_full = static_cast<int>(set.size()) == kWays;
  const uint16_t rbit = static_cast<uint16_t>(1u << (b - region_base(b, rlog)));

  int hit = block_index >= 0 ? HIT_BLOCK : region_index >= 0 ? HIT_REGION : HIT_NONE;
  bool stale = false;
  bool demotion = false;
  std::set<uint64_t> touched;
  bool need_new = false;
  Entry fresh;
  uint64_t tracking_id = 0;

  // Transaction of a GetS, GetM or Upgrade
  uint64_t txn_id = 0;
  Txn* txn = nullptr;
  int op = req.msg.opcode;
  if (op == OP_GETS || op == OP_GETM || op == OP_UPGRADE) {
    txn_id = new_txn(Kind::Request, b, cycle);
    txn = &txns_[txn_id];
    txn->opcode = op;
    txn->requester = r;
    txn->txn = req.msg.txn;
    txn->request_id = req.id;
    txn->accepted = req.accepted;
    txn->expect_compack = true;
  }

  auto make_private = [&]() {
    if (own_index >= 0) {
      set[own_index].presence |= rbit;
      touched.insert(set[own_index].id);
      tracking_id = set[own_index].id;
      covers_[COV_EXTENSION]++;
      return;
    }
    need_new = true;
    fresh = Entry{};
    fresh.id = next_id_++;
    if (rlog > 0) {
      fresh.region = true;
      fresh.addr = region_base(b, rlog);
      fresh.owner = r;
      fresh.presence = rbit;
    } else {
      fresh.addr = b;
      fresh.em = true;
      fresh.sharers[r] = true;
    }
    tracking_id = fresh.id;
  };
  auto clear_region_bit = [&](int index) {
    set[index].presence &= static_cast<uint16_t>(~rbit);
    touched.insert(set[index].id);
  };
  auto read_send_now = [&](int grant) { expect_llc(read_send(b, r, req.msg.txn, grant), txn_id, req.id, cycle); };
  auto forward = [&](int opcode, int owner, int grant) {
    Message msg = snoop(opcode, owner, b, 0);
    msg.requester = r;
    msg.txn = req.msg.txn;
    txn->forward = true;
    txn->forward_grant = grant;
    txn->pending[owner] = true;
    txn->targets[owner] = true;
    expect_message(Port::Snoop, msg, txn_id, req.id, cycle, false);
    covers_[COV_FORWARD]++;
  };
  auto invalidate_others = [&](const CoreSet& sharers, Follow follow, int follow_grant) {
    CoreSet others = sharers;
    others[r] = false;
    if (others.none()) {
      if (follow == Follow::GrantM) {
        txn->follow = Follow::GrantM;
        send_follow_up(*txn, cycle);
      } else {
        read_send_now(follow_grant);
      }
      return;
    }
    txn->follow = follow;
    txn->follow_grant = follow_grant;
    for (int core = 0; core < kCores; ++core) {
      if (!others[core]) continue;
      txn->pending[core] = true;
      txn->targets[core] = true;
      expect_message(Port::Snoop, snoop(OP_INV, core, b, 0), txn_id, req.id, cycle, false);
    }
  };
  auto put_ack = [&]() {
    Message msg;
    msg.opcode = OP_PUTACK;
    msg.src = home_id_;
    msg.dst = r;
    msg.txn = req.msg.txn;
    msg.addr = b;
    expect_message(Port::Response, msg, 0, req.id, cycle, false, req.accepted);
  };

  bool own_record = (rec.state == DirState::EM || rec.state == DirState::R) && rec.owner == r;
  if (op == OP_UPGRADE && !(rec.state == DirState::S && rec.sharers[r])) {
    stale = true;
    count_stale(LOG_STALE_UPGRADE, r, b);
    op = OP_GETM;
  }

  switch (op) {
    case OP_GETS:
      if (own_record) {
        stale = true;
        count_stale(LOG_STALE_OWNER, r, b);
        read_send_now(GRANT_E);
        tracking_id = set[block_index >= 0 ? block_index : region_index].id;
      } else if (rec.state == DirState::I) {
        read_send_now(GRANT_E);
        make_private();
      } else if (rec.state == DirState::S) {
        set[block_index].sharers[r] = true;
        touched.insert(set[block_index].id);
        tracking_id = set[block_index].id;
        read_send_now(GRANT_S);
      } else if (rec.state == DirState::EM) {
        forward(OP_FWDGETS, rec.owner, GRANT_S);
        Entry& entry = set[block_index];
        entry.em = false;
        entry.sharers[r] = true;
        touched.insert(entry.id);
        tracking_id = entry.id;
      } else {
        forward(OP_FWDGETS, rec.owner, GRANT_S);
        demotion = true;
        ++counters_[CNT_DEMOTE];
        covers_[COV_DEMOTION]++;
        clear_region_bit(region_index);
        need_new = true;
        fresh = Entry{};
        fresh.id = next_id_++;
        fresh.addr = b;
        fresh.sharers[rec.owner] = true;
        fresh.sharers[r] = true;
        tracking_id = fresh.id;
      }
      break;

    case OP_GETM:
      if (own_record) {
        if (!stale) {
          stale = true;
          count_stale(LOG_STALE_OWNER, r, b);
        }
        read_send_now(GRANT_M);
        tracking_id = set[block_index >= 0 ? block_index : region_index].id;
      } else if (rec.state == DirState::I) {
        read_send_now(GRANT_M);
        make_private();
      } else if (rec.state == DirState::S) {
        Entry& entry = set[block_index];
        CoreSet sharers = entry.sharers;
        entry.em = true;
        entry.sharers.reset();
        entry.sharers[r] = true;
        touched.insert(entry.id);
        tracking_id = entry.id;
        invalidate_others(sharers, Follow::ReadSend, GRANT_M);
      } else if (rec.state == DirState::EM) {
        forward(OP_FWDGETM, rec.owner, GRANT_M);
        Entry& entry = set[block_index];
        touched.insert(entry.id);
        if (own_index >= 0) {
          set[own_index].presence |= rbit;
          touched.insert(set[own_index].id);
          tracking_id = set[own_index].id;
          entry.sharers.reset();
          covers_[COV_EXTENSION]++;
        } else if (rlog > 0) {
          uint64_t keep = entry.id;
          entry = Entry{};
          entry.id = keep;
          entry.region = true;
          entry.addr = region_base(b, rlog);
          entry.owner = r;
          entry.presence = rbit;
          tracking_id = keep;
        } else {
          entry.sharers.reset();
          entry.sharers[r] = true;
          tracking_id = entry.id;
        }
      } else {
        forward(OP_FWDGETM, rec.owner, GRANT_M);
        clear_region_bit(region_index);
        make_private();
      }
      break;

    case OP_UPGRADE: {
      Entry& entry = set[block_index];
      CoreSet sharers = entry.sharers;
      entry.em = true;
      entry.sharers.reset();
      entry.sharers[r] = true;
      touched.insert(entry.id);
      tracking_id = entry.id;
      invalidate_others(sharers, Follow::GrantM, GRANT_M);
      break;
    }

    case OP_PUTS:
      if (rec.state == DirState::S && rec.sharers[r]) {
        set[block_index].sharers[r] = false;
        touched.insert(set[block_index].id);
      } else {
        stale = true;
        count_stale(LOG_STALE_PUT, r, b);
      }
      put_ack();
      break;

    case OP_PUTE:
    case OP_PUTM:
      if (own_record) {
        if (block_index >= 0) {
          set[block_index].sharers.reset();
          touched.insert(set[block_index].id);
        } else {
          clear_region_bit(region_index);
        }
        if (op == OP_PUTM) {
          LlcCommand write;
          write.op = LLC_WRITE;
          write.addr = b;
          write.data = req.msg.data;
          expect_llc(write, 0, req.id, cycle, req.accepted);
        }
      } else {
        stale = true;
        count_stale(LOG_STALE_PUT, r, b);
      }
      put_ack();
      break;
  }
  if (hit == HIT_REGION) ++counters_[CNT_REGION];

  // Check the classification the slice reports
  bool hit_ok = d.hit == hit || (hit == HIT_NONE && own_index >= 0 && d.hit == HIT_REGION);
  if (!hit_ok || d.stale != stale || d.demotion != demotion) {
    fail(cycle, "decision " + d.str() + " on state " + rec.str() + ", the model expects hit " + std::to_string(hit) +
                    (stale ? " stale" : "") + (demotion ? " demotion" : ""));
  }

  // Drop entries left empty
  for (auto it = set.begin(); it != set.end();) {
    bool empty = it->region ? it->presence == 0 : it->sharers.none();
    if (empty) {
      it = set.erase(it);
    } else {
      ++it;
    }
  }

  // Place the new entry
  if (need_new) {
    bool full = static_cast<int>(set.size()) == kWays;
    if (d.evict || d.fold) {
      if (!full && !set_was_full) {
        fail(cycle, "decision " + d.str() + " took a victim although set " + std::to_string(map.set) + " has " +
                        std::to_string(kWays - set.size()) + " free ways");
      } else {
        place_victim(cycle, d, set, touched);
      }
    } else if (full) {
      fail(cycle, "decision " + d.str() + " needs a new entry in full set " + std::to_string(map.set) +
                      " but names no victim");
    }
    if (static_cast<int>(set.size()) < kWays) set.push_back(fresh);
  } else if (d.evict || d.fold) {
    fail(cycle, "decision " + d.str() + " took a victim although it needs no new entry");
  }

  last_touched_ = touched;
  if (txn) {
    touched.insert(tracking_id);
    txn->entries = touched;
    maybe_retire(txn_id, cycle);
  }
}

bool RefModel::place_victim(uint64_t cycle, const Decision& d, std::vector<Entry>& set,
                            const std::set<uint64_t>& touched) {
  auto victim = set.end();
  for (auto it = set.begin(); it != set.end(); ++it) {
    if (it->key_lost) continue;
    if (d.victim_region) {
      if (it->region && it->addr == d.victim_addr && it->owner == d.victim_owner) victim = it;
    } else if (!it->region && it->addr == d.victim_addr) {
      victim = it;
    }
  }
  if (victim == set.end()) {
    fail(cycle, "victim of " + d.str() + " is not a valid entry of its set");
    return false;
  }
  if (touched.count(victim->id)) {
    fail(cycle, "victim of " + d.str() + " is an entry that the same decision changes");
    return false;
  }
  if (tracks_active_block(*victim)) {
    fail(cycle, "victim of " + d.str() + " tracks a block with an active transaction");
    return false;
  }
  if (victim->region) {
    uint16_t mask = static_cast<uint16_t>(victim->presence << (victim->addr & 15));
    if (d.victim_mask != mask) {
      fail(cycle, "victim mask of " + d.str() + " differs from the entry's presence " + hex(mask));
    }
  } else if (victim->em) {
    int owner = -1;
    for (int core = 0; core < kCores; ++core) {
      if (victim->sharers[core]) owner = core;
    }
    if (d.victim_owner != owner) {
      fail(cycle, "victim owner of " + d.str() + " differs from the entry's owner " + std::to_string(owner));
    }
  }

  // Find the owner's region entry for the victim's region
  auto target = set.end();
  if (mode_.lazy && mode_.rlog > 0 && !victim->region && victim->em) {
    int owner = static_cast<int>(victim->sharers._Find_first());
    Addr base = region_base(victim->addr, mode_.rlog);
    for (auto it = set.begin(); it != set.end(); ++it) {
      if (!it->key_lost && it->region && it->addr == base && it->owner == owner) target = it;
    }
  }
  if (d.fold) {
    if (target == set.end()) {
      fail(cycle, "fold of " + d.str() + " has no region entry of the owner to fold into, or lazy merge is off");
      return false;
    }
    if (tracks_active_block(*target)) {
      fail(cycle, "fold of " + d.str() + " into a region entry locked by an active transaction");
    }
    target->presence |= static_cast<uint16_t>(1u << (victim->addr - target->addr));
    ++counters_[CNT_MERGE];
    covers_[COV_FOLD]++;
    set.erase(victim);
    return true;
  }
  if (target != set.end() && !involved(*target, cycle) && !touched.count(target->id)) {
    fail(cycle, "victim of " + d.str() + " was evicted where the specification folds it into the owner's region entry");
  }
  if (target != set.end()) ++folds_lost_;
  Entry gone = *victim;
  set.erase(victim);
  evict_entry(cycle, gone);
  return true;
}

uint64_t RefModel::evict_entry(uint64_t cycle, const Entry& victim) {
  if (victim.region) {
    uint64_t id = new_txn(Kind::EvictRegion, victim.addr, cycle);
    Txn& txn = txns_[id];
    txn.owner = victim.owner;
    txn.pending_blocks = static_cast<uint16_t>(victim.presence << (victim.addr & 15));
    txn.targets[victim.owner] = true;
    for (int index = 0; index < kGroupBlocks; ++index) {
      if (!((txn.pending_blocks >> index) & 1)) continue;
      expect_message(Port::Snoop, snoop(OP_BACKINV, victim.owner, victim.addr, static_cast<uint16_t>(1u << index)), id,
                     0, cycle, true);
    }
    covers_[COV_REGION_EVICT]++;
    return id;
  }
  uint64_t id = new_txn(Kind::EvictBlock, victim.addr, cycle);
  Txn& txn = txns_[id];
  txn.pending = victim.sharers;
  txn.targets = victim.sharers;
  if (victim.em) {
    txn.owner = static_cast<int>(victim.sharers._Find_first());
    txn.evict_mask = block_bit(victim.addr);
    expect_message(Port::Snoop, snoop(OP_BACKINV, txn.owner, victim.addr, txn.evict_mask), id, 0, cycle, true);
    covers_[COV_BLOCK_EVICT_EM]++;
  } else {
    for (int core = 0; core < kCores; ++core) {
      if (victim.sharers[core]) expect_message(Port::Snoop, snoop(OP_INV, core, victim.addr, 0), id, 0, cycle, true);
    }
    covers_[COV_BLOCK_EVICT_S]++;
  }
  return id;
}

// ECC

namespace {

// Worst result of the flips in one way: 1 corrected, 2 body lost, 3 key lost
int fault_class(EccFault kind) {
  switch (kind) {
    case EccFault::Single:
    case EccFault::KeyCopy: return 1;
    case EccFault::Body: return 2;
    case EccFault::Key: return 3;
  }
  return 0;
}

}  // namespace

// A lookup reads the set with the write records of lookups issued three or more cycles before it applied
void RefModel::count_ecc(uint64_t issue, int set, bool invalidates_key) {
  std::array<int, kWays> worst{};
  for (const Fault& fault : faults_) {
    if (fault.set != set || fault.cycle >= issue) continue;
    if (fault.rewritten && fault.rewrite_issue + 3 <= issue) continue;
    worst[fault.way] = std::max(worst[fault.way], fault_class(fault.kind));
  }
  bool corrected = std::find(worst.begin(), worst.end(), 1) != worst.end();
  bool body = std::find(worst.begin(), worst.end(), 2) != worst.end();
  bool key = std::find(worst.begin(), worst.end(), 3) != worst.end();

  // Write back one corrected way, taken in turn from the scrub start
  int scrub_way = 0;
  if (corrected) {
    ++counters_[CNT_CORR];
    for (int step = 0; step < kWays; ++step) {
      int way = (scrub_start_ + step) % kWays;
      if (worst[way] != 1) continue;
      scrub_way = way;
      scrub_start_ = (way + 1) % kWays;

      // The start still advances when the invalidation of a lost key takes the write-back
      if (!invalidates_key) rewrite_way(set, way, issue);
      break;
    }
  }
  if (body || key) ++counters_[CNT_UNCORR];

  // Log one record per lookup, of its worst kind. A lost key names its way and set, since its address is gone. A
  // lost body names its entry, and a corrected error the entry of the way chosen for the write-back.
  if (key) {
    int way = static_cast<int>(std::find(worst.begin(), worst.end(), 3) - worst.begin());
    log_event(LOG_UE_KEY, 0, static_cast<Addr>(set), IRQ_UNCORRECTABLE, way, false);

    // A lost body read beside it is a second error, which the log counts and flags as overflow. This holds for a
    // lookup that parks without a tracker for the recovery as well.
    if (body) {
      int body_way = static_cast<int>(std::find(worst.begin(), worst.end(), 2) - worst.begin());
      log_entry(LOG_UE_BODY, set, body_way, issue, IRQ_UNCORRECTABLE);
    }
  } else if (body) {
    int way = static_cast<int>(std::find(worst.begin(), worst.end(), 2) - worst.begin());
    log_entry(LOG_UE_BODY, set, way, issue, IRQ_UNCORRECTABLE);
  } else if (corrected) {
    log_entry(LOG_CORRECTED, set, scrub_way, issue, IRQ_CORRECTED);
  }
}

// Record of the entry that a lookup read from one way, with the block address, or a region's first block at the
// applied region size
void RefModel::log_entry(int type, int set, int way, uint64_t issue, int irq_class) {
  const Fault* found = nullptr;
  for (const Fault& fault : faults_) {
    if (fault.set != set || fault.way != way || fault.cycle >= issue) continue;
    if (fault.rewritten && fault.rewrite_issue + 3 <= issue) continue;
    found = &fault;
  }
  if (!found) {
    log_event(type, 0, 0, irq_class, way, false);
    return;
  }
  const Entry& entry = found->entry;
  Addr addr = entry.region ? region_base(entry.addr, mode_.rlog) : entry.addr;
  log_event(type, 0, addr & kBlockAddrMask, irq_class, way, entry.region);
}

void RefModel::rewrite_way(int set, int way, uint64_t issue) {
  for (Fault& fault : faults_) {
    if (fault.set != set || fault.way != way || fault.cycle >= issue || fault.rewritten) continue;
    fault.rewritten = true;
    fault.rewrite_issue = issue;
  }
}

void RefModel::rewrite_entries(int set, const std::set<uint64_t>& ids, uint64_t issue) {
  for (const Fault& fault : faults_) {
    if (fault.set == set && !fault.rewritten && ids.count(fault.entry_id)) rewrite_way(set, fault.way, issue);
  }
}

// Trackers that the slice may still hold: the model's, those it retired lately and those of lookups in flight
bool RefModel::trackers_may_be_full(uint64_t cycle) const {
  size_t recent = 0;
  for (uint64_t retired : retire_cycles_) {
    if (retired + kRetireWindow >= cycle) ++recent;
  }
  return txns_.size() + recent + 5 >= static_cast<size_t>(kTrackers);
}

// Mark the entries whose key copies a lookup of the set reads as lost. No lookup can match them or evict them,
// so their blocks are untracked from then on.
void RefModel::mark_lost_keys(int set, uint64_t issue) {
  for (const Fault& fault : faults_) {
    if (fault.set != set || fault.kind != EccFault::Key || fault.taken || fault.rewritten || fault.cycle >= issue) {
      continue;
    }
    for (Entry& entry : sets_[set]) {
      if (entry.id != fault.entry_id || entry.key_lost) continue;
      entry.key_lost = true;
      if (entry.region) {
        for (int index = 0; index < kGroupBlocks; ++index) {
          if ((entry.presence >> index) & 1) uncontained_.insert(entry.addr + static_cast<Addr>(index));
        }
      } else {
        uncontained_.insert(entry.addr);
      }
    }
  }
}

void RefModel::drop_lost_key(int set, const Taken& taken) {
  if (!taken.lost_key) return;
  auto& entries = sets_[set];
  auto found = std::find_if(entries.begin(), entries.end(), [&](const Entry& e) { return e.id == taken.lost_key; });
  if (found != entries.end()) entries.erase(found);
}

// The first lookup of a set after an uncorrectable error recovers the lowest lost body and invalidates the lowest
// lost key, whatever its request
RefModel::Taken RefModel::take_uncorrectable(uint64_t cycle, uint64_t issue, int set, const Decision& d) {
  Taken taken;
  Fault* body = nullptr;
  Fault* key = nullptr;
  for (Fault& fault : faults_) {
    if (fault.set != set || fault.taken || fault.rewritten || fault.cycle >= issue || fault_class(fault.kind) < 2) {
      continue;
    }
    Fault*& lowest = fault.kind == EccFault::Key ? key : body;
    if (!lowest || fault.way < lowest->way) lowest = &fault;
  }
  auto where = [&](const Fault& fault) {
    return " way " + std::to_string(fault.way) + " of set " + std::to_string(set) + " (" +
           (fault.region ? "region entry of core " + std::to_string(fault.owner) + " for " : "block entry ") +
           hex(fault.region ? region_base(fault.addr, mode_.rlog) : fault.addr) + ")";
  };
  if (!body && d.recover) {
    fail(cycle, "decision " + d.str() + " starts a recovery in set " + std::to_string(set) +
                    ", where the model knows no lost body");
  }
  if (!key && d.uncontained) {
    fail(cycle, "decision " + d.str() + " reports an uncontained way in set " + std::to_string(set) +
                    ", where the model knows no lost key");
  }
  if (!body && !key) return taken;

  // A recovery that finds no free tracker leaves the set alone, and its request waits
  if (body && !d.recover) {
    if (d.parked && !d.uncontained && trackers_may_be_full(cycle)) return taken;
    fail(cycle, "decision " + d.str() + " does not recover the lost body in" + where(*body));
    return taken;
  }
  if (key && !d.uncontained) {
    fail(cycle, "decision " + d.str() + " does not invalidate the lost key in" + where(*key));
    return taken;
  }
  if (body && !d.parked && is_request(d.opcode)) {
    fail(cycle, "decision " + d.str() + " recovers a lost body and still decides its request");
  }

  // Invalidate the lost key, which stays in the set as a locked way until the decision is applied
  if (key) {
    key->taken = true;
    rewrite_way(set, key->way, issue);
    auto& entries = sets_[set];
    auto found = std::find_if(entries.begin(), entries.end(), [&](const Entry& e) { return e.id == key->entry_id; });
    if (found == entries.end()) {
      fail(cycle, "the entry in" + where(*key) + " was already gone when " + d.str() + " invalidated it");
    } else {
      found->key_lost = true;
      taken.lost_key = found->id;
    }
    covers_[COV_UNCONTAINED]++;
  }
  if (!body) return taken;

  // Recover the lost body, or take it in place of the flush eviction that was to remove it
  body->taken = true;
  taken.recovery = true;
  rewrite_way(set, body->way, issue);
  Entry entry = body->entry;
  auto& entries = sets_[set];
  auto found = std::find_if(entries.begin(), entries.end(), [&](const Entry& e) { return e.id == body->entry_id; });
  if (found != entries.end()) {
    entry = *found;
    entries.erase(found);
  } else if (!drop_flush_eviction(cycle, entry)) {
    fail(cycle, "the entry in" + where(*body) + " was already gone when " + d.str() + " took it");
  }
  start_recovery(cycle, d, entry, recovery_mask(issue, set, entry));
  return taken;
}

// Blocks of a region recovery's BackInvs: the region less the blocks that other trusted ways of the set track
uint16_t RefModel::recovery_mask(uint64_t issue, int set, const Entry& entry) const {
  if (!entry.region) return block_bit(entry.addr);
  uint16_t mask = region_group_mask(entry.addr, mode_.rlog);
  for (const Entry& other : sets_[set]) {
    if (other.id == entry.id || other.key_lost) continue;

    // Skip a way whose body the lookup also reads as lost
    bool lost = false;
    for (const Fault& fault : faults_) {
      if (fault.set == set && fault.entry_id == other.id && fault.kind == EccFault::Body && !fault.taken &&
          !fault.rewritten && fault.cycle < issue) {
        lost = true;
      }
    }
    if (lost) continue;

    if (!other.region && region_base(other.addr, mode_.rlog) == entry.addr) {
      mask &= static_cast<uint16_t>(~block_bit(other.addr));
    } else if (other.region && other.addr == entry.addr) {
      mask &= static_cast<uint16_t>(~(other.presence << (entry.addr & 15)));
    }
  }
  return mask;
}

void RefModel::start_recovery(uint64_t cycle, const Decision& d, const Entry& entry, uint16_t mask) {
  if (d.victim_region != entry.region || d.victim_addr != entry.addr || d.victim_mask != mask) {
    fail(cycle, "recovery " + d.str() + " names another entry than the model's " +
                    (entry.region ? "region " : "block ") + hex(entry.addr) + " mask " + hex(mask));
  }
  uint64_t id = new_txn(Kind::Recover, entry.addr, cycle);
  Txn& txn = txns_[id];
  txn.lock_region = entry.region;
  txn.evict_mask = mask;
  txn.pending.set();
  txn.targets.set();

  // Wait for every older transaction that holds a block of the lock
  int blocks = entry.region ? 1 << mode_.rlog : 1;
  for (const auto& [other_id, other] : txns_) {
    if (other_id == id) continue;
    for (int index = 0; index < blocks; ++index) {
      if (!holds(other, entry.addr + static_cast<Addr>(index))) continue;
      txn.blockers[other_id] = UINT64_MAX;
      break;
    }
  }

  for (int core = 0; core < kCores; ++core) {
    expect_message(Port::Snoop, snoop(OP_BACKINV, core, entry.addr, mask), id, 0, cycle, true);
  }
  covers_[COV_RECOVERY]++;
}

// A flush step that finds an uncorrectable way takes it in place of the eviction that the model planned
bool RefModel::drop_flush_eviction(uint64_t cycle, const Entry& entry) {
  for (FlushEntry& walked : flush_entries_) {
    if (walked.walked || walked.region != entry.region || walked.addr != entry.addr) continue;
    if (entry.region && walked.owner != entry.owner) continue;
    walked.walked = true;
    auto txn = txns_.find(walked.txn_id);
    if (txn == txns_.end()) return true;
    if (txn->second.sent_any) {
      fail(cycle, "the flush walk evicted " + hex(entry.addr) + " before a lookup took its uncorrectable way");
    }
    for (auto& pool : expected_) {
      for (auto it = pool.begin(); it != pool.end();) {
        if (it->txn_id != walked.txn_id) {
          ++it;
          continue;
        }
        if (it->dir_inv) --counters_[CNT_DIRINV];
        it = pool.erase(it);
      }
    }
    txns_.erase(txn);
    return true;
  }
  return false;
}

// Internal lookups of the flush walk carry no request. Each names one entry that the walk must evict, near
// the lowest set that still holds an entry, and never folds.
void RefModel::decide_internal(uint64_t cycle, const Decision& d) {
  if (!d.evict && !d.fold) return;
  if (phase_ != ModePhase::Flushing) {
    fail(cycle, "internal eviction outside a flush walk: " + d.str());
    return;
  }
  if (d.fold) fail(cycle, "flush step folds: " + d.str());

  // Steps are pipelined, so the walk may evict a few sets above the lowest set that still holds an entry
  int lowest = kSets;
  for (const auto& entry : flush_entries_) {
    if (!entry.walked) {
      lowest = entry.set;
      break;
    }
  }
  if (d.set > lowest + kFlushWalkAhead) {
    fail(cycle, "flush step in set " + std::to_string(d.set) + " while set " + std::to_string(lowest) +
                    " still holds an entry");
  }
  flush_last_set_ = std::max(flush_last_set_, d.set);
  for (auto& entry : flush_entries_) {
    if (entry.walked || entry.set != d.set || entry.region != d.victim_region || entry.addr != d.victim_addr) continue;
    if (entry.region && entry.owner != d.victim_owner) continue;
    entry.walked = true;
    return;
  }
  fail(cycle, "flush step names an entry the model does not hold: " + d.str());
}

// The walk starts once every accepted request is decided and every tracker has retired. The model evicts
// every entry at that moment, so it accepts the walk's messages in any order.
void RefModel::maybe_start_flush(uint64_t cycle) {
  if (phase_ != ModePhase::Draining || receiving_ || cycle < flush_hold_until_ || !txns_.empty() ||
      !pending_.empty()) {
    return;
  }
  phase_ = ModePhase::Flushing;
  flush_started_ = cycle;
  flush_entries_.clear();
  flush_last_set_ = 0;
  for (int set = 0; set < kSets; ++set) {
    mark_lost_keys(set, cycle + 1);
    std::vector<Entry> entries = sets_[set];
    sets_[set].clear();
    for (const Entry& entry : entries) {
      // Keep lost keys, which the walk cannot evict and later lookups invalidate
      if (entry.key_lost) {
        sets_[set].push_back(entry);
        continue;
      }
      FlushEntry walked;
      walked.region = entry.region;
      walked.addr = entry.addr;
      walked.owner = entry.owner;
      walked.set = set;
      walked.txn_id = evict_entry(cycle, entry);
      flush_entries_.push_back(walked);
      ++flush_evictions_;
    }
  }
  LlcCommand flush;
  flush.op = LLC_FLUSH;
  expect_llc(flush, 0, 0, cycle);
}

bool RefModel::mode_write(uint64_t cycle, const Mode& next, bool walk_running) {
  if (walk_running || phase_ != ModePhase::Running || next.rlog > 4) {
    ++counters_[CNT_REFUSED];
    log_event(LOG_REFUSED, 0, 0, IRQ_REFUSED);
    return false;
  }
  phase_ = ModePhase::Draining;
  next_mode_ = next;
  next_mode_.pace = mode_.pace;
  flush_evictions_ = 0;
  flush_hold_until_ = cycle + kStopWindow;
  maybe_start_flush(cycle);
  return true;
}

void RefModel::flush_done(uint64_t cycle) {
  if (phase_ != ModePhase::FlushSent) {
    fail(cycle, "FlushDone reached the slice without a Flush");
    return;
  }
  phase_ = ModePhase::Flushed;
}

// A commit applies the pending mode only while the slice is flushed and is ignored otherwise
bool RefModel::commit(uint64_t cycle) {
  (void)cycle;
  if (phase_ != ModePhase::Flushed) return false;
  int pace = mode_.pace;
  mode_ = next_mode_;
  mode_.pace = pace;
  next_mode_ = mode_;
  phase_ = ModePhase::Running;
  return true;
}

// Registers take their reset values and the directory is lost
void RefModel::reset() {
  mode_ = Mode{};
  next_mode_ = mode_;
  phase_ = ModePhase::Running;
  flush_entries_.clear();
  flush_last_set_ = 0;
  receiving_ = false;
  for (auto& set : sets_) set.clear();
  txns_.clear();
  pending_.clear();
  for (auto& pool : expected_) pool.clear();
  llc_block_seq_.clear();
  last_gen_.fill(0);
  retired_bindings_.clear();
  binding_targets_.clear();
  counters_.fill(0);
  log_ = ErrorLog{};
  irq_status_ = 0;
  recently_retired_.clear();
  faults_.clear();
  uncontained_.clear();
  scrub_start_ = 0;
  retire_cycles_.clear();
}

}  // namespace bzd
