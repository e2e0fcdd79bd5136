// APB sequencing tests

#include "bzd_apb.h"

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vbzd_top.h"
#include "bzd_env.h"
#include "bzd_races.h"
#include "bzd_regs.h"

namespace bzd {

namespace {

// The specification gives no cycle in which a counter, the error log or STATUS shows an event, so a read may show an
// event up to this many cycles before or after the cycle in which the harness saw it. A refused MODE write counts and
// logs as such an event. What a write does to the register that it names shows from the next cycle.
constexpr int kEventSlack = 2;

// STATUS idle may also trail the model by the retire window
constexpr int kIdleSlack = static_cast<int>(kRetireWindow) + kEventSlack;

constexpr uint32_t kMapBytes = 0x1000;
constexpr uint32_t kModeFields = BZD_MODE_RLOG_MASK | BZD_MODE_HASH_MASK | BZD_MODE_LAZY_MASK;
constexpr uint32_t kStatusFields = BZD_STATUS_INIT_MASK | BZD_STATUS_DRAIN_MASK | BZD_STATUS_FLUSHED_MASK |
                                   BZD_STATUS_IDLE_MASK;
constexpr uint32_t kErrInfoRecord = BZD_ERR_INFO_TYPE_MASK | BZD_ERR_INFO_SOURCE_MASK | BZD_ERR_INFO_WAY_MASK |
                                    BZD_ERR_INFO_REGION_MASK;

struct Register {
  uint32_t offset;
  const char* name;
  uint32_t fields;
};

// Fields that a read is compared on. Bits outside the fields of a register are not specified, except in ERR_INFO.
const Register kRegisters[] = {
    {BZD_ID_OFFSET, "ID", 0xFFFFFFFFu},
    {BZD_PARAMS_OFFSET, "PARAMS", 0xFFFFFFFFu},
    {BZD_STATUS_OFFSET, "STATUS", kStatusFields},
    {BZD_MODE_OFFSET, "MODE", kModeFields},
    {BZD_CONTROL_OFFSET, "CONTROL", 0xFFFFFFFFu},
    {BZD_PACE_OFFSET, "PACE", BZD_PACE_INTERVAL_MASK},
    {BZD_IRQ_EN_OFFSET, "IRQ_EN", BZD_IRQ_ALL_MASK},
    {BZD_IRQ_STATUS_OFFSET, "IRQ_STATUS", BZD_IRQ_ALL_MASK},
    {BZD_ERR_INFO_OFFSET, "ERR_INFO", 0xFFFFFFFFu},
    {BZD_ERR_ADDR_LO_OFFSET, "ERR_ADDR_LO", BZD_ERR_ADDR_LO_MASK},
    {BZD_ERR_ADDR_HI_OFFSET, "ERR_ADDR_HI", BZD_ERR_ADDR_HI_MASK},
    {BZD_ERR_COUNT_OFFSET, "ERR_COUNT", 0xFFFFFFFFu},
    {BZD_CNT_LOOKUP_OFFSET, "CNT_LOOKUP", 0xFFFFFFFFu},
    {BZD_CNT_REGION_OFFSET, "CNT_REGION", 0xFFFFFFFFu},
    {BZD_CNT_DEMOTE_OFFSET, "CNT_DEMOTE", 0xFFFFFFFFu},
    {BZD_CNT_MERGE_OFFSET, "CNT_MERGE", 0xFFFFFFFFu},
    {BZD_CNT_DIRINV_OFFSET, "CNT_DIRINV", 0xFFFFFFFFu},
    {BZD_CNT_REJECT_OFFSET, "CNT_REJECT", 0xFFFFFFFFu},
    {BZD_CNT_STALE_OFFSET, "CNT_STALE", 0xFFFFFFFFu},
    {BZD_CNT_CORR_OFFSET, "CNT_CORR", 0xFFFFFFFFu},
    {BZD_CNT_UNCORR_OFFSET, "CNT_UNCORR", 0xFFFFFFFFu},
    {BZD_CNT_REFUSED_OFFSET, "CNT_REFUSED", 0xFFFFFFFFu},
};
constexpr int kNumRegisters = sizeof kRegisters / sizeof kRegisters[0];

const Register* find_register(uint32_t offset) {
  for (const Register& reg : kRegisters) {
    if (reg.offset == offset) return &reg;
  }
  return nullptr;
}

int counter_index(uint32_t offset) {
  if (offset < BZD_CNT_BASE_OFFSET || offset >= BZD_CNT_OFFSET(BZD_NUM_COUNTERS)) return -1;
  return static_cast<int>((offset - BZD_CNT_BASE_OFFSET) / 4);
}

std::string name_of(uint32_t offset) {
  const Register* reg = find_register(offset);
  return reg ? std::string(reg->name) : "unmapped " + hex(offset);
}

// Word offsets of the 12-bit map that name no register
std::vector<uint32_t> unmapped_offsets() {
  std::vector<uint32_t> offsets;
  for (uint32_t offset = 0; offset < kMapBytes; offset += 4) {
    if (!find_register(offset)) offsets.push_back(offset);
  }
  return offsets;
}

// Timing of one change against a read. The slice applies a change seen in cycle s at the clock edge that ends a cycle
// within its slack of s, and a read in cycle r shows the edges up to the one that ends cycle r - 1.
bool surely_shown(uint64_t cycle, int slack, uint64_t read) {
  return static_cast<int64_t>(cycle) + slack <= static_cast<int64_t>(read) - 1;
}
bool maybe_shown(uint64_t cycle, int slack, uint64_t read) {
  return static_cast<int64_t>(cycle) - slack <= static_cast<int64_t>(read) - 1;
}

// Against a clear by a write whose access phase is in cycle clear. A change at the same edge may go either way.
bool surely_kept(uint64_t cycle, int slack, uint64_t clear) {
  return static_cast<int64_t>(cycle) - slack > static_cast<int64_t>(clear);
}
bool maybe_kept(uint64_t cycle, int slack, uint64_t clear) {
  return static_cast<int64_t>(cycle) + slack >= static_cast<int64_t>(clear);
}

// A value that changes in known cycles, each change shown within its slack
class Timeline {
 public:
  explicit Timeline(uint32_t initial = 0) : initial_(initial), last_(initial) {}

  void set(uint64_t cycle, int slack, uint32_t value) {
    if (value == last_) return;
    changes_.push_back({cycle, slack, value});
    last_ = value;
  }

  uint32_t last() const { return last_; }

  // Values that a read in this cycle may return
  std::set<uint32_t> at(uint64_t read) const {
    uint32_t settled = initial_;
    std::set<uint32_t> values;
    for (const Change& change : changes_) {
      if (surely_shown(change.cycle, change.slack, read)) {
        settled = change.value;
      } else if (maybe_shown(change.cycle, change.slack, read)) {
        values.insert(change.value);
      }
    }
    values.insert(settled);
    return values;
  }

 private:
  struct Change {
    uint64_t cycle;
    int slack;
    uint32_t value;
  };
  uint32_t initial_;
  uint32_t last_;
  std::vector<Change> changes_;
};

// STATUS idle from the model: idle, busy, or unknown while a mode change runs
constexpr uint32_t kIdle = 0;
constexpr uint32_t kBusy = 1;
constexpr uint32_t kBusyUnknown = 2;

struct Range {
  uint64_t low = 0;
  uint64_t high = 0;
};

// Events that a counter counts, in the cycles the harness saw them
struct Stamp {
  uint64_t cycle;
  int slack;
  uint32_t count;
};

// Events that the error log takes in one cycle, with the first record when it is known
struct LogStamp {
  uint64_t cycle;
  int slack;
  uint32_t count;
  uint32_t classes;
  bool known;
  uint32_t info;
  uint64_t addr;
};

// One read, checked once every event that it may show has been seen
struct Read {
  uint64_t cycle;
  uint32_t offset;
  uint32_t data;
  bool error;
};

// What every register and irq may show in a cycle, from the APB writes and the events that the model counts and
// logs. The model's log and interrupt status are taken and cleared in every cycle, so each event keeps its own
// record here.
class RegisterShadow {
 public:
  RegisterShadow(Env& env, Covers& covers) : env_(env), covers_(covers) {}

  // Start from the reset values in the first cycle after reset
  void begin(uint64_t first) {
    first_ = first;
    seen_.fill(0);
    for (auto& stamps : counts_) stamps.clear();
    for (auto& clears : counter_clears_) clears.clear();
    log_.clear();
    log_clears_.clear();
    status_clears_.clear();
    walk_ = Timeline(1);
    walk_.set(first + kResetWalkCycles - 1, kEventSlack, 0);
    drain_ = Timeline(0);
    flushed_ = Timeline(0);
    busy_ = Timeline(0);
    mode_ = Timeline(BZD_MODE_RESET);
    pace_ = Timeline(BZD_PACE_RESET);
    irq_enable_ = Timeline(BZD_IRQ_EN_RESET);
    open_ = true;
  }

  // Close the epoch at a reset, after every read of it has been checked
  void end(uint64_t now) {
    settle(now, true);
    open_ = false;
  }

  bool walk_running(uint64_t cycle) const { return cycle < first_ + kResetWalkCycles; }

  // Take what the model counted and logged in one cycle
  void observe(uint64_t cycle, int slack) {
    if (!open_) return;
    RefModel& model = env_.model;
    for (int index = 0; index < kNumCounters; ++index) {
      uint32_t now = index == CNT_DIRINV ? dirinv_sent() : model.counter(index);
      if (now > seen_[static_cast<size_t>(index)]) {
        counts_[static_cast<size_t>(index)].push_back({cycle, slack, now - seen_[static_cast<size_t>(index)]});
      }
      seen_[static_cast<size_t>(index)] = now;
    }

    const ErrorLog& log = model.error_log();
    if (log.logged > 0 || model.irq_status() != 0) {
      uint32_t info = (static_cast<uint32_t>(log.type) << BZD_ERR_INFO_TYPE_SHIFT) |
                      (static_cast<uint32_t>(log.source) << BZD_ERR_INFO_SOURCE_SHIFT) |
                      (static_cast<uint32_t>(log.way) << BZD_ERR_INFO_WAY_SHIFT) |
                      (log.region ? BZD_ERR_INFO_REGION_MASK : 0u);
      log_.push_back({cycle, slack, log.logged, model.irq_status(), log.logged == 1, info, log.addr});
      model.clear_error_log();
      model.clear_irq_status(BZD_IRQ_ALL_MASK);
    }

    drain_.set(cycle, slack, model.draining());
    flushed_.set(cycle, slack, model.flushed());
    // The model starts every flush eviction when the drain ends, so it cannot tell which the slice's trackers hold
    uint32_t busy = model.active_transactions() > 0 || model.pending_requests() > 0 ? kBusy : kIdle;
    busy_.set(cycle, kIdleSlack, model.draining() ? kBusyUnknown : busy);
  }

  // Apply a write in its access phase and return whether it must end with PSLVERR. known is false when the
  // specification allows either answer.
  bool write(uint64_t cycle, uint32_t offset, uint32_t data, bool& known) {
    known = true;
    const Register* reg = find_register(offset);
    if (!reg) return true;
    int counter = counter_index(offset);
    if (counter >= 0) {
      if (count_range(counter, cycle + 1).low >= 8) covers_.hit("clear of a counter holding 8 or more events");
      counter_clears_[static_cast<size_t>(counter)].push_back(cycle);
      return false;
    }
    switch (offset) {
      case BZD_MODE_OFFSET: {
        Mode next = env_.model.mode();
        next.rlog = static_cast<int>(data & BZD_MODE_RLOG_MASK);
        next.hash = (data & BZD_MODE_HASH_MASK) != 0;
        next.lazy = (data & BZD_MODE_LAZY_MASK) != 0;
        int64_t from_end = static_cast<int64_t>(cycle) - static_cast<int64_t>(first_ + kResetWalkCycles);
        known = from_end < -kEventSlack || from_end >= kEventSlack || next.rlog > BZD_MODE_RLOG_MAX;
        bool accepted = env_.apply_mode_write(next, walk_running(cycle));
        if (accepted) {
          mode_.set(cycle, 0, data & kModeFields);
          drain_.set(cycle, 0, 1);
          covers_.hit("accepted MODE write");
        } else {
          observe(cycle, kEventSlack);
          if (next.rlog <= BZD_MODE_RLOG_MAX) covers_.hit("MODE write refused while busy");
        }
        return !accepted;
      }
      case BZD_CONTROL_OFFSET:
        if ((data & BZD_CONTROL_COMMIT_MASK) && env_.model.commit(cycle)) {
          flushed_.set(cycle, 0, 0);
          covers_.hit("commit");
        }
        return false;
      case BZD_PACE_OFFSET:
        pace_.set(cycle, 0, data & BZD_PACE_INTERVAL_MASK);
        env_.model.set_pace(static_cast<int>(data & BZD_PACE_INTERVAL_MASK));
        return false;
      case BZD_IRQ_EN_OFFSET: irq_enable_.set(cycle, 0, data & BZD_IRQ_ALL_MASK); return false;
      case BZD_IRQ_STATUS_OFFSET:
        if (data & BZD_IRQ_ALL_MASK) status_clears_.push_back({cycle, data & BZD_IRQ_ALL_MASK});
        return false;
      case BZD_ERR_INFO_OFFSET:
        if (data & BZD_ERR_INFO_CLEAR) log_clears_.push_back(cycle);
        return false;
      default: return false;
    }
  }

  void read(uint64_t cycle, uint32_t offset, uint32_t data, bool error) {
    if (open_) reads_.push_back({cycle, offset, data, error});
  }

  void irq_pin(uint64_t cycle, bool irq) {
    if (open_) irq_pins_.push_back({cycle, irq});
  }

  // Check the reads and irq samples that no later event can change, or all of them
  void settle(uint64_t now, bool all) {
    auto ready = [&](uint64_t cycle) { return all || cycle + kIdleSlack + 1 < now; };
    size_t done = 0;
    while (done < reads_.size() && ready(reads_[done].cycle)) check_read(reads_[done++]);
    reads_.erase(reads_.begin(), reads_.begin() + static_cast<std::ptrdiff_t>(done));
    done = 0;
    while (done < irq_pins_.size() && ready(irq_pins_[done].first)) {
      check_irq(irq_pins_[done].first, irq_pins_[done].second);
      ++done;
    }
    irq_pins_.erase(irq_pins_.begin(), irq_pins_.begin() + static_cast<std::ptrdiff_t>(done));
  }

  // Checks made, those with one legal value and those where the slack left a choice
  uint64_t exact = 0;
  uint64_t loose = 0;
  uint64_t irq_checked = 0;

 private:
  uint32_t dirinv_sent() const {
    uint32_t sent = env_.model.counter(CNT_DIRINV);
    for (const Expected& expected : env_.model.expectations(Port::Snoop)) {
      if (expected.dir_inv) --sent;
    }
    return sent;
  }

  static const uint64_t* last_before(const std::vector<uint64_t>& clears, uint64_t read) {
    const uint64_t* last = nullptr;
    for (const uint64_t& clear : clears) {
      if (clear + 1 <= read) last = &clear;
    }
    return last;
  }

  Range count_range(int counter, uint64_t read) const {
    const std::vector<Stamp>& stamps = counts_[static_cast<size_t>(counter)];
    const uint64_t* clear = last_before(counter_clears_[static_cast<size_t>(counter)], read);
    auto first = stamps.begin();
    if (clear) {
      uint64_t from = *clear > static_cast<uint64_t>(kEventSlack) ? *clear - kEventSlack : 0;
      first = std::lower_bound(stamps.begin(), stamps.end(), from,
                               [](const Stamp& stamp, uint64_t cycle) { return stamp.cycle < cycle; });
    }
    Range range;
    for (auto it = first; it != stamps.end(); ++it) {
      bool kept_surely = !clear || surely_kept(it->cycle, it->slack, *clear);
      bool kept_maybe = !clear || maybe_kept(it->cycle, it->slack, *clear);
      if (kept_surely && surely_shown(it->cycle, it->slack, read)) range.low += it->count;
      if (kept_maybe && maybe_shown(it->cycle, it->slack, read)) range.high += it->count;
    }
    return range;
  }

  // Logged events since the last clear of the log, and the records that may be the first
  struct LogView {
    Range count;
    bool fields_known = true;
    std::vector<std::pair<uint32_t, uint64_t>> firsts;
  };

  LogView log_view(uint64_t read) const {
    LogView view;
    const uint64_t* clear = last_before(log_clears_, read);
    std::vector<const LogStamp*> maybe;
    std::vector<const LogStamp*> surely;
    for (const LogStamp& stamp : log_) {
      bool kept_surely = !clear || surely_kept(stamp.cycle, stamp.slack, *clear);
      bool kept_maybe = !clear || maybe_kept(stamp.cycle, stamp.slack, *clear);
      if (kept_surely && surely_shown(stamp.cycle, stamp.slack, read)) {
        view.count.low += stamp.count;
        surely.push_back(&stamp);
      }
      if (kept_maybe && maybe_shown(stamp.cycle, stamp.slack, read)) {
        view.count.high += stamp.count;
        maybe.push_back(&stamp);
      }
    }
    for (const LogStamp* stamp : maybe) {
      bool behind = false;
      for (const LogStamp* earlier : surely) {
        behind |= static_cast<int64_t>(earlier->cycle) + earlier->slack <
                  static_cast<int64_t>(stamp->cycle) - stamp->slack;
      }
      if (behind) continue;
      if (!stamp->known) view.fields_known = false;
      view.firsts.push_back({stamp->info, stamp->addr});
    }
    return view;
  }

  // IRQ_STATUS bits that a read must show set, and those that it may
  std::pair<uint32_t, uint32_t> irq_status_at(uint64_t read) const {
    uint32_t must = 0;
    uint32_t may = 0;
    for (uint32_t bit = 1; bit & BZD_IRQ_ALL_MASK; bit <<= 1) {
      const uint64_t* clear = nullptr;
      for (const auto& [cycle, mask] : status_clears_) {
        if ((mask & bit) && cycle + 1 <= read) clear = &cycle;
      }
      for (const LogStamp& stamp : log_) {
        if (!(stamp.classes & bit)) continue;
        if ((!clear || surely_kept(stamp.cycle, stamp.slack, *clear)) && surely_shown(stamp.cycle, stamp.slack, read)) {
          must |= bit;
        }
        if ((!clear || maybe_kept(stamp.cycle, stamp.slack, *clear)) && maybe_shown(stamp.cycle, stamp.slack, read)) {
          may |= bit;
        }
      }
    }
    return {must, may};
  }

  void expect(const Read& read, bool ok, bool exact, const std::string& want) {
    ++(exact ? this->exact : loose);
    if (ok) return;
    env_.fail("read of " + name_of(read.offset) + " in cycle " + std::to_string(read.cycle) + " returned " +
              hex(read.data) + (read.error ? " with PSLVERR" : "") + ", expected " + want);
  }

  void expect_value(const Read& read, uint32_t fields, const std::set<uint32_t>& values) {
    std::string want;
    for (uint32_t value : values) want += (want.empty() ? "" : " or ") + hex(value);
    if (fields != 0xFFFFFFFFu) want += " in the bits of " + hex(fields);
    expect(read, values.count(read.data & fields) > 0, values.size() == 1, want);
  }

  void expect_range(const Read& read, const Range& range) {
    std::string want = range.low == range.high
                           ? std::to_string(range.low)
                           : "from " + std::to_string(range.low) + " to " + std::to_string(range.high);
    expect(read, read.data >= range.low && read.data <= range.high, range.low == range.high, want);
  }

  void expect_bits(const Read& read, uint32_t must, uint32_t may, uint32_t fields) {
    uint32_t seen = read.data & fields;
    bool ok = (seen & must) == must && (seen & ~may) == 0;
    expect(read, ok, must == may, "bits " + hex(must) + " set and no bit outside " + hex(may));
  }

  void check_read(const Read& read) {
    const Register* reg = find_register(read.offset);
    if (!reg) {
      expect(read, read.data == 0 && read.error, true, "0 with PSLVERR");
      return;
    }
    if (read.error) {
      expect(read, false, true, "no PSLVERR");
      return;
    }
    uint64_t cycle = read.cycle;
    int counter = counter_index(read.offset);
    if (counter >= 0) {
      Range range = count_range(counter, cycle);
      if (range.high > 0 && last_before(counter_clears_[static_cast<size_t>(counter)], cycle)) {
        covers_.hit("counter read with events counted since its clear");
      }
      expect_range(read, range);
      return;
    }
    switch (read.offset) {
      case BZD_ID_OFFSET: expect_value(read, reg->fields, {BZD_ID_VALUE}); break;
      case BZD_PARAMS_OFFSET: expect_value(read, reg->fields, {BZD_PARAMS_RESET}); break;
      case BZD_CONTROL_OFFSET: expect_value(read, reg->fields, {0}); break;
      case BZD_MODE_OFFSET: expect_value(read, reg->fields, mode_.at(cycle)); break;
      case BZD_PACE_OFFSET: expect_value(read, reg->fields, pace_.at(cycle)); break;
      case BZD_IRQ_EN_OFFSET: expect_value(read, reg->fields, irq_enable_.at(cycle)); break;
      case BZD_STATUS_OFFSET: {
        uint32_t must = 0;
        uint32_t may = 0;
        auto bit = [&](const std::set<uint32_t>& values, uint32_t mask, uint32_t set_value) {
          bool clear = false;
          for (uint32_t value : values) {
            if (value == set_value || value == kBusyUnknown) may |= mask;
            if (value != set_value) clear = true;
          }
          if (!clear) must |= mask;
        };
        bit(walk_.at(cycle), BZD_STATUS_INIT_MASK, 1);
        bit(drain_.at(cycle), BZD_STATUS_DRAIN_MASK, 1);
        bit(flushed_.at(cycle), BZD_STATUS_FLUSHED_MASK, 1);
        bit(busy_.at(cycle), BZD_STATUS_IDLE_MASK, kIdle);
        expect_bits(read, must, may, reg->fields);
        break;
      }
      case BZD_IRQ_STATUS_OFFSET: {
        auto [must, may] = irq_status_at(cycle);
        expect_bits(read, must, may, reg->fields);
        break;
      }
      case BZD_ERR_COUNT_OFFSET: expect_range(read, log_view(cycle).count); break;
      case BZD_ERR_INFO_OFFSET: check_info(read); break;
      case BZD_ERR_ADDR_LO_OFFSET:
      case BZD_ERR_ADDR_HI_OFFSET: check_addr(read, reg->fields); break;
      default: break;
    }
  }

  void check_info(const Read& read) {
    LogView view = log_view(read.cycle);
    uint32_t data = read.data;
    bool valid = data & BZD_ERR_INFO_VALID_MASK;
    bool overflow = data & BZD_ERR_INFO_OVERFLOW_MASK;
    bool ok = !(data & kErrInfoZeroBits);
    ok &= valid ? view.count.high >= 1 : view.count.low == 0;
    ok &= overflow ? view.count.high >= 2 : view.count.low <= 1;
    ok &= valid || !overflow;
    std::set<uint32_t> records;
    if (!valid) records.insert(0);
    for (const auto& [info, addr] : view.firsts) records.insert(info);
    bool fields_checked = !valid || view.fields_known;
    if (fields_checked) ok &= records.count(data & kErrInfoRecord) > 0;
    bool exact = view.count.low == view.count.high && view.firsts.size() <= 1 && fields_checked;
    std::string want = "a log of " + std::to_string(view.count.low) +
                       (view.count.high != view.count.low ? " to " + std::to_string(view.count.high) : "") +
                       " errors";
    for (uint32_t record : records) want += ", record " + hex(record);
    expect(read, ok, exact, want);
  }

  void check_addr(const Read& read, uint32_t fields) {
    LogView view = log_view(read.cycle);
    bool high = read.offset == BZD_ERR_ADDR_HI_OFFSET;
    std::set<uint32_t> values;
    if (view.count.low == 0) values.insert(0);
    for (const auto& [info, addr] : view.firsts) values.insert(static_cast<uint32_t>(high ? addr >> 32 : addr) & fields);
    if (!view.fields_known && view.count.high > 0) {
      ++loose;
      return;
    }
    expect_value(read, fields, values);
  }

  // irq may follow IRQ_STATUS and IRQ_EN as a read in its own cycle or in the cycle before shows them
  void check_irq(uint64_t cycle, bool irq) {
    bool high = true;
    bool low = true;
    for (uint64_t shown = cycle - 1; shown <= cycle; ++shown) {
      uint32_t enable = 0;
      uint32_t enable_all = BZD_IRQ_ALL_MASK;
      for (uint32_t value : irq_enable_.at(shown)) {
        enable |= value;
        enable_all &= value;
      }
      auto [must, may] = irq_status_at(shown);
      high &= (must & enable_all) != 0;
      low &= (may & enable) == 0;
    }
    if (!high && !low) return;
    ++irq_checked;
    if (irq != high) {
      env_.fail("irq is " + std::to_string(irq) + " in cycle " + std::to_string(cycle) + ", where IRQ_STATUS and "
                "IRQ_EN of this cycle and the one before give " + std::to_string(high));
    }
  }

  Env& env_;
  Covers& covers_;
  bool open_ = false;
  uint64_t first_ = 0;
  std::array<uint32_t, kNumCounters> seen_{};
  std::array<std::vector<Stamp>, kNumCounters> counts_;
  std::array<std::vector<uint64_t>, kNumCounters> counter_clears_;
  std::vector<LogStamp> log_;
  std::vector<uint64_t> log_clears_;
  std::vector<std::pair<uint64_t, uint32_t>> status_clears_;
  Timeline walk_;
  Timeline drain_;
  Timeline flushed_;
  Timeline busy_;
  Timeline mode_;
  Timeline pace_;
  Timeline irq_enable_;
  std::vector<Read> reads_;
  std::vector<std::pair<uint64_t, bool>> irq_pins_;
};

// Loads, stores and Puts of many owners over a few sets, enough to fill them and evict, with no hostile messages
class Traffic {
 public:
  explicit Traffic(Env& env) : env_(env) {
    while (sets_.size() < kTrafficSets) {
      int set = env.random(0, kSets - 1);
      if (std::find(sets_.begin(), sets_.end(), set) == sets_.end()) sets_.push_back(set);
    }
    for (int& region : favourite_) region = env.random(0, kRegions - 1);
  }

  void tick(double rate) {
    for (int core = 0; core < kCores; ++core) {
      if (!env_.chance(rate)) continue;
      Cache& cache = *env_.caches[static_cast<size_t>(core)];
      if (cache.outstanding() >= env_.knobs.cache_outstanding) continue;
      int pick = env_.random(0, 99);
      bool own = pick < 70;
      int owner = own ? core : env_.random(0, kCores - 1);
      int region = favourite_[static_cast<size_t>(owner)];
      Addr addr = address(region, env_.random(0, 7));
      if (pick < 4) {
        cache.evict_any();
      } else if (own ? pick < 45 : pick < 95) {
        cache.load(addr);
      } else {
        cache.store(addr);
      }
    }
  }

 private:
  static constexpr size_t kTrafficSets = 4;
  static constexpr int kRegions = 4 * 20;

  Addr address(int region, int block) const {
    int set = sets_[static_cast<size_t>(region) % kTrafficSets];
    uint32_t upper = 0x40 + static_cast<uint32_t>(region) / kTrafficSets;
    return env_.address(set, upper, block);
  }

  Env& env_;
  std::vector<int> sets_;
  std::array<int, kCores> favourite_{};
};

Knobs apb_knobs() {
  Knobs knobs;
  knobs.mesh_jitter = 2;
  knobs.cache_lines = 16;
  knobs.cache_outstanding = 2;
  knobs.llc_ready_rate = 0.9;
  return knobs;
}

constexpr double kTrafficRate = 0.003;

// One APB transfer. idle cycles come ahead of its setup phase, and an abandoned transfer puts a setup phase of
// another address in front of it.
struct Transfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int idle = 0;
  bool abandon = false;
  bool abandon_write = false;
  uint32_t abandon_addr = 0;
  uint32_t abandon_data = 0;
};

// APB requester driven pin by pin, with traffic beside it and every answer handed to the shadow
class Bench {
 public:
  Bench(Env& slice, uint64_t seed) : env(slice), shadow(slice, covers), traffic(slice), seed_(seed) {
    env.pin_hook = [this](const Vbzd_top& top, bool in_reset) {
      if (in_reset) return;
      if (verbose && top.irq != irq_) {
        std::printf("%8llu irq %d\n", static_cast<unsigned long long>(env.cycle()), top.irq);
      }
      irq_ = top.irq;
      shadow.irq_pin(env.cycle(), top.irq);
    };
  }

  Env& env;
  Covers covers;
  RegisterShadow shadow;
  Traffic traffic;
  double rate = 0.0;

  // Reset the slice with the rest of the system and start the shadow in the first cycle after it
  void reset(int cycles) {
    shadow.end(env.cycle());
    if (env.cycle() == 0) {
      env.reset(cycles);
    } else {
      env.reset_system(cycles, false);
    }
    have_last_ = false;
    first_ = env.cycle();
    shadow.begin(first_);
  }

  void step() {
    if (rate > 0 && env.reset_walk_done()) traffic.tick(rate);
    uint64_t now = env.cycle();
    env.step();
    shadow.observe(now, kEventSlack);
    if ((now & 255) == 0) shadow.settle(env.cycle(), false);
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles && env.failures() <= 50; ++count) step();
  }

  // Step until every queued cycle has been driven
  void finish_script() {
    while (env.apb.cycles_left() && env.failures() <= 50) step();
  }

  bool wait_walk() {
    while (!env.reset_walk_done() && env.failures() <= 50) step();
    return !env.failed();
  }

  // Stop the traffic and step until the slice and the caches are quiet
  void quiet(uint64_t limit = 60000) {
    rate = 0.0;
    auto busy = [&] {
      if (!env.model.quiet() || env.mesh.in_flight() || env.llc.busy() || !env.mesh.request_port.empty() ||
          !env.mesh.response_port.empty()) {
        return true;
      }
      for (const auto& cache : env.caches) {
        if (cache->outstanding()) return true;
      }
      return false;
    };
    uint64_t start = env.cycle();
    while (busy() && env.cycle() - start < limit && env.failures() <= 50) step();
    if (busy()) env.fail("the slice did not go quiet");
    run(64);
  }

  uint32_t pins_junk() { return static_cast<uint32_t>(env.rng()()); }

  ApbDriver::Cycle idle_pins() {
    ApbDriver::Cycle pins;
    pins.write = env.chance(0.5);
    pins.addr = pins_junk() & (kMapBytes - 1);
    pins.data = pins_junk();
    pins.strobe = pins_junk() & 0xf;
    pins.prot = pins_junk() & 0x7;
    return pins;
  }

  ApbDriver::Cycle setup_pins(bool write, uint32_t addr, uint32_t data) {
    ApbDriver::Cycle pins;
    pins.select = true;
    pins.write = write;
    pins.addr = addr;
    pins.data = data;
    pins.strobe = write ? pins_junk() & 0xf : 0;
    pins.prot = pins_junk() & 0x7;
    return pins;
  }

  // Queue the cycles of one transfer. held_accesses repeats its access phase ahead of the one that completes, for a
  // transfer held through reset.
  void send(const Transfer& transfer, int held_accesses = 0) {
    for (int cycle = 0; cycle < transfer.idle; ++cycle) env.apb.push_cycle(idle_pins());
    if (transfer.abandon) {
      env.apb.push_cycle(setup_pins(transfer.abandon_write, transfer.abandon_addr, transfer.abandon_data));
    }
    ApbDriver::Cycle setup = setup_pins(transfer.write, transfer.addr, transfer.data);
    env.apb.push_cycle(setup);
    ApbDriver::Cycle access = setup;
    access.enable = true;
    for (int cycle = 0; cycle < held_accesses; ++cycle) {
      ApbDriver::Cycle held = access;
      held.seen = [this](const ApbDriver::Answer& answer) { waiting(answer); };
      env.apb.push_cycle(held);
    }
    access.seen = [this, transfer](const ApbDriver::Answer& answer) { complete(transfer, answer); };
    env.apb.push_cycle(access);
  }

  void read(uint32_t addr) { send({false, addr, pins_junk()}); }
  void write(uint32_t addr, uint32_t data) { send({true, addr, data}); }

  // Data of the last completed read of each offset
  uint32_t last_read(uint32_t offset) const {
    auto it = read_data_.find(offset);
    return it == read_data_.end() ? 0 : it->second;
  }

  uint64_t transfers = 0;
  uint64_t in_reset = 0;

  // Random data, with the patterns that reach every field
  uint32_t random_data() {
    switch (env.random(0, 5)) {
      case 0: return 0;
      case 1: return 0xFFFFFFFFu;
      case 2: return 1u << env.random(0, 31);
      case 3: return static_cast<uint32_t>(env.random(0, 255));
      default: return static_cast<uint32_t>(env.rng()());
    }
  }

  // A random transfer over the whole map. A MODE write that the slice would accept is only made by the directed
  // cases. While traffic runs PACE is written with 0 or 1 only, because a PACE that rises while a region victim sends
  // its BackInvs would fail the model's spacing check on BackInvs that the slice had already spaced.
  Transfer random_transfer() {
    Transfer transfer;
    transfer.write = env.chance(0.45);
    if (env.chance(0.25)) {
      static const std::vector<uint32_t> unmapped = unmapped_offsets();
      transfer.addr = unmapped[static_cast<size_t>(env.random(0, static_cast<int>(unmapped.size()) - 1))];
    } else {
      transfer.addr = kRegisters[env.random(0, kNumRegisters - 1)].offset;
    }
    transfer.data = random_data();
    if (transfer.write && transfer.addr == BZD_MODE_OFFSET && env.model.request_in_open()) {
      transfer.data = (transfer.data & ~BZD_MODE_RLOG_MASK) | static_cast<uint32_t>(env.random(5, 7));
    }
    if (transfer.write && transfer.addr == BZD_PACE_OFFSET && rate > 0) {
      transfer.data = (transfer.data & ~BZD_PACE_INTERVAL_MASK) | static_cast<uint32_t>(env.random(0, 1));
    }
    return transfer;
  }

  bool pass(const std::string& what) {
    shadow.settle(env.cycle(), true);
    covers.check(env);
    std::printf("  %llu transfers, %llu reads and writes checked with one legal answer, %llu within the event slack, "
                "irq checked in %llu cycles\n",
                static_cast<unsigned long long>(transfers), static_cast<unsigned long long>(shadow.exact),
                static_cast<unsigned long long>(shadow.loose), static_cast<unsigned long long>(shadow.irq_checked));
    if (shadow.exact == 0) env.fail("no check had a single legal answer");
    env.pin_hook = nullptr;
    env.drain();
    bool ok = !env.failed();
    std::printf("%s %s (seed %llu)\n", ok ? "PASS" : "FAIL", what.c_str(), static_cast<unsigned long long>(seed_));
    return ok;
  }

 private:
  // An access phase in reset must not complete, since no port accepts a transfer while its logic is in reset
  void access_in_reset(const ApbDriver::Answer& answer) {
    ++in_reset;
    have_last_ = false;
    if (answer.ready) env.fail("pready high in an access phase in reset, cycle " + std::to_string(env.cycle()));
  }

  // An access phase held through reset, which completes only after it
  void waiting(const ApbDriver::Answer& answer) {
    if (answer.reset) {
      access_in_reset(answer);
    } else {
      env.fail("setup: an access phase held for reset was driven in cycle " + std::to_string(env.cycle()) +
               ", outside reset");
    }
  }

  void complete(const Transfer& transfer, const ApbDriver::Answer& answer) {
    uint64_t cycle = env.cycle();
    ++transfers;
    if (answer.reset) {
      access_in_reset(answer);
      return;
    }
    if (!answer.ready) {
      env.fail("pready low in the access phase of a " + std::string(transfer.write ? "write to " : "read of ") +
               name_of(transfer.addr) + " in cycle " + std::to_string(cycle));
    }
    bool back_to_back = have_last_ && last_cycle_ + 2 == cycle && !transfer.abandon;
    if (back_to_back && last_write_ && !transfer.write) {
      covers.hit(last_addr_ == transfer.addr ? "write then read of the same register" :
                                               "write then read of another register");
    }
    if (cycle == first_) covers.hit("access phase in the first cycle after reset");
    if (cycle == first_ + 1 && !transfer.abandon) covers.hit("setup phase in the first cycle after reset");
    if (transfer.abandon) covers.hit("setup phase abandoned for another address");
    if (transfer.idle > 0) covers.hit("idle cycles ahead of a transfer");
    if (verbose) {
      std::printf("%8llu apb %s %s data %s%s\n", static_cast<unsigned long long>(cycle),
                  transfer.write ? "write" : "read", name_of(transfer.addr).c_str(),
                  hex(transfer.write ? transfer.data : answer.data).c_str(), answer.error ? " PSLVERR" : "");
    }
    if (transfer.write) {
      if (!find_register(transfer.addr)) covers.hit("write to an unmapped offset");
      bool known = true;
      bool error = shadow.write(cycle, transfer.addr, transfer.data, known);
      ++(known ? shadow.exact : shadow.loose);
      if (known && answer.error != error) {
        env.fail("write of " + hex(transfer.data) + " to " + name_of(transfer.addr) + " in cycle " +
                 std::to_string(cycle) + (answer.error ? " ended with" : " ended without") + " PSLVERR");
      }
    } else {
      shadow.read(cycle, transfer.addr, answer.data, answer.error);
      read_data_[transfer.addr] = answer.data;
    }
    have_last_ = true;
    last_cycle_ = cycle;
    last_addr_ = transfer.addr;
    last_write_ = transfer.write;
  }

  uint64_t seed_;
  uint64_t first_ = 0;
  bool irq_ = false;
  bool have_last_ = false;
  uint64_t last_cycle_ = 0;
  uint32_t last_addr_ = 0;
  bool last_write_ = false;
  std::map<uint32_t, uint32_t> read_data_;
};

// Start a bench from reset and wait for the reset walk
bool start(Bench& bench) {
  bench.reset(4);
  return bench.wait_walk();
}

// Read every register back to back
void read_all(Bench& bench) {
  for (const Register& reg : kRegisters) bench.read(reg.offset);
}

// Back-to-back transfers: directed pairs on a quiet slice, then long random bursts beside traffic

bool back_to_back(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_back_to_back");
  Bench bench(env, seed);
  std::printf("apb_back_to_back: transfers with no idle cycle between them\n");
  bench.covers.want("write then read of the same register");
  bench.covers.want("write then read of another register");
  bench.covers.want("write to an unmapped offset");
  bench.covers.want("counter read with events counted since its clear");
  bench.covers.want("clear of a counter holding 8 or more events");
  if (!start(bench)) return false;

  // Write every register and read it back at once, then another register, an unmapped offset and the first again
  std::printf("  directed pairs on a quiet slice\n");
  std::vector<Register> order(std::begin(kRegisters), std::end(kRegisters));
  std::shuffle(order.begin(), order.end(), env.rng());
  for (const Register& reg : order) {
    Transfer transfer = bench.random_transfer();
    transfer.write = true;
    transfer.addr = reg.offset;
    if (reg.offset == BZD_MODE_OFFSET) transfer.data |= 7u;
    bench.send(transfer);
    bench.read(reg.offset);
    bench.read(kRegisters[env.random(0, kNumRegisters - 1)].offset);
    bench.write(kRegisters[env.random(0, kNumRegisters - 1)].offset | 0x800, bench.random_data());
    bench.read(reg.offset);
  }
  read_all(bench);
  bench.finish_script();
  bench.shadow.settle(env.cycle(), true);

  // Random bursts beside traffic, with quiet gaps on the bus
  bench.write(BZD_PACE_OFFSET, 12);
  bench.finish_script();
  bench.rate = kTrafficRate;
  bench.run(1000);
  for (int burst = 0; burst < 8 && !env.failed(); ++burst) {
    int length = env.random(150, 300);
    for (int index = 0; index < length; ++index) bench.send(bench.random_transfer());
    bench.finish_script();
    std::printf("  burst %d: %d back-to-back transfers ending in cycle %llu, CNT_LOOKUP model total %u\n", burst,
                length, static_cast<unsigned long long>(env.cycle()), env.model.counter(CNT_LOOKUP));
    bench.run(static_cast<uint64_t>(env.random(50, 200)));
  }

  // Read everything on a quiet slice
  bench.quiet();
  read_all(bench);
  bench.finish_script();
  return bench.pass("back-to-back transfers");
}

// Idle gaps of random length and setup phases abandoned for another address

bool gaps(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_gaps");
  Bench bench(env, seed);
  std::printf("apb_gaps: idle cycles between transfers and abandoned setup phases\n");
  bench.covers.want("idle cycles ahead of a transfer");
  bench.covers.want("setup phase abandoned for another address");
  if (!start(bench)) return false;
  bench.write(BZD_PACE_OFFSET, 12);
  bench.finish_script();
  bench.rate = kTrafficRate;
  bench.run(800);

  // The abandoned setup phase is often a write to the register read next, which must not take effect
  for (int burst = 0; burst < 6 && !env.failed(); ++burst) {
    int length = env.random(100, 200);
    for (int index = 0; index < length; ++index) {
      Transfer transfer = bench.random_transfer();
      int pick = env.random(0, 99);
      transfer.idle = pick < 50 ? 0 : pick < 90 ? env.random(1, 8) : env.random(9, 40);
      if (env.chance(0.2)) {
        Transfer other = bench.random_transfer();
        transfer.abandon = true;
        transfer.abandon_write = env.chance(0.7);
        transfer.abandon_addr = env.chance(0.5) ? transfer.addr : other.addr;
        transfer.abandon_data = env.chance(0.5) ? 0xFFFFFFFFu : other.data;
      }
      bench.send(transfer);
    }
    bench.finish_script();
    std::printf("  burst %d: %d transfers with gaps ending in cycle %llu\n", burst, length,
                static_cast<unsigned long long>(env.cycle()));
    bench.run(static_cast<uint64_t>(env.random(50, 200)));
  }

  // Abandoned writes of every register on a quiet slice, each followed by a read of it
  bench.quiet();
  std::printf("  abandoned writes of every register on a quiet slice\n");
  for (const Register& reg : kRegisters) {
    Transfer transfer;
    transfer.addr = reg.offset;
    transfer.abandon = true;
    transfer.abandon_write = true;
    transfer.abandon_addr = reg.offset;
    transfer.abandon_data = reg.offset == BZD_MODE_OFFSET ? 0x07u : 0xFFFFFFFFu;
    bench.send(transfer);
  }
  read_all(bench);
  bench.finish_script();
  return bench.pass("idle gaps and abandoned setup phases");
}

// Writes with side effects beside traffic: counter clears, the error log, interrupts, PACE and MODE while busy

void counter_clears(Bench& bench) {
  Env& env = bench.env;
  std::printf("  counter clears back to back with reads of counters\n");
  for (int round = 0; round < 3; ++round) {
    std::vector<int> order;
    for (int index = 0; index < kNumCounters; ++index) order.push_back(index);
    std::shuffle(order.begin(), order.end(), env.rng());
    for (int index : order) {
      uint32_t own = BZD_CNT_OFFSET(static_cast<uint32_t>(index));
      uint32_t other = BZD_CNT_OFFSET(static_cast<uint32_t>(env.random(0, kNumCounters - 1)));
      bench.write(own, bench.random_data());
      bench.read(own);
      bench.read(other);
      bench.read(own);
      bench.write(other, bench.random_data());
      bench.read(own);
      bench.read(other);
    }
    bench.finish_script();
    bench.run(static_cast<uint64_t>(env.random(100, 300)));
  }
}

void error_log(Bench& bench) {
  Env& env = bench.env;
  std::printf("  error log, IRQ_EN and IRQ_STATUS around refused MODE writes\n");
  uint32_t refused = BZD_MODE_LAZY_MASK | 6u;
  bench.write(BZD_IRQ_EN_OFFSET, BZD_IRQ_ALL_MASK);
  bench.write(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK);
  bench.write(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);

  // First and second refused write, each read back at once
  for (int round = 0; round < 2; ++round) {
    bench.write(BZD_MODE_OFFSET, refused);
    bench.read(BZD_ERR_INFO_OFFSET);
    bench.read(BZD_ERR_COUNT_OFFSET);
    bench.read(BZD_ERR_ADDR_LO_OFFSET);
    bench.read(BZD_ERR_ADDR_HI_OFFSET);
    bench.read(BZD_IRQ_STATUS_OFFSET);
    bench.read(BZD_CNT_REFUSED_OFFSET);
    bench.read(BZD_MODE_OFFSET);
  }

  // A write to ERR_INFO without bit 0 changes nothing, one with it clears the log and keeps IRQ_STATUS
  bench.write(BZD_ERR_INFO_OFFSET, 0xFFFFFFFEu);
  bench.read(BZD_ERR_INFO_OFFSET);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.write(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR);
  bench.read(BZD_ERR_INFO_OFFSET);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.read(BZD_ERR_ADDR_LO_OFFSET);
  bench.read(BZD_IRQ_STATUS_OFFSET);

  // IRQ_STATUS clears only the bits written with 1, and irq follows IRQ_EN from the next cycle
  bench.write(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK & ~BZD_IRQ_REFUSED_MASK);
  bench.read(BZD_IRQ_STATUS_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, 0);
  bench.read(BZD_IRQ_EN_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, BZD_IRQ_REFUSED_MASK);
  bench.write(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_REFUSED_MASK);
  bench.read(BZD_IRQ_STATUS_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, 0);
  bench.write(BZD_MODE_OFFSET, refused);
  bench.read(BZD_IRQ_STATUS_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, BZD_IRQ_REFUSED_MASK);
  bench.send({false, BZD_IRQ_STATUS_OFFSET, 0, env.random(1, 4)});
  bench.write(BZD_IRQ_STATUS_OFFSET, BZD_IRQ_REFUSED_MASK);
  bench.read(BZD_IRQ_STATUS_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, BZD_IRQ_EN_RESET);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.finish_script();
  bench.run(200);
}

void pace(Bench& bench) {
  Env& env = bench.env;
  std::printf("  PACE writes read back at once, falling from 24 while traffic runs\n");
  for (uint32_t value = 24; value >= 8; value -= static_cast<uint32_t>(env.random(1, 4))) {
    bench.write(BZD_PACE_OFFSET, value | (bench.random_data() & ~BZD_PACE_INTERVAL_MASK));
    bench.read(BZD_PACE_OFFSET);
    bench.read(BZD_CNT_DIRINV_OFFSET);
    bench.finish_script();
    bench.run(static_cast<uint64_t>(env.random(100, 400)));
  }
}

// Poll STATUS with idle gaps until the slice shows flushed
bool wait_flushed(Bench& bench) {
  Env& env = bench.env;
  uint64_t start = env.cycle();
  while (env.cycle() - start < 200000 && env.failures() <= 50) {
    bench.send({false, BZD_STATUS_OFFSET, 0, bench.env.random(0, 20)});
    bench.finish_script();
    if (bench.last_read(BZD_STATUS_OFFSET) & BZD_STATUS_FLUSHED_MASK) {
      std::printf("  flushed in cycle %llu, %llu cycles after the MODE write\n",
                  static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(env.cycle() - start));
      return true;
    }
  }
  env.fail("STATUS never showed flushed");
  return false;
}

void mode_while_busy(Bench& bench) {
  Env& env = bench.env;
  uint32_t same = Env::mode_value(env.model.mode());
  uint32_t other = (same & ~BZD_MODE_RLOG_MASK) | 1u;
  std::printf("  MODE write of %s under traffic, then writes while busy\n", hex(same).c_str());

  // An accepted write, and at once a refused one and the reads that show it
  bench.write(BZD_MODE_OFFSET, same);
  bench.read(BZD_STATUS_OFFSET);
  bench.write(BZD_MODE_OFFSET, other);
  bench.read(BZD_MODE_OFFSET);
  bench.read(BZD_STATUS_OFFSET);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.read(BZD_ERR_INFO_OFFSET);
  bench.write(BZD_CONTROL_OFFSET, BZD_CONTROL_COMMIT_MASK);
  bench.read(BZD_STATUS_OFFSET);
  bench.read(BZD_CONTROL_OFFSET);
  bench.finish_script();
  if (!wait_flushed(bench)) return;

  // Refused while flushed, an ignored CONTROL write, then the commit and at once a new accepted write
  bench.write(BZD_MODE_OFFSET, same);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.write(BZD_CONTROL_OFFSET, 0xFFFFFFFEu);
  bench.read(BZD_STATUS_OFFSET);
  bench.write(BZD_CONTROL_OFFSET, BZD_CONTROL_COMMIT_MASK);
  bench.read(BZD_STATUS_OFFSET);
  bench.write(BZD_MODE_OFFSET, same);
  bench.read(BZD_STATUS_OFFSET);
  bench.write(BZD_MODE_OFFSET, 0xFFFFFFFFu);
  bench.read(BZD_MODE_OFFSET);
  bench.finish_script();
  if (!wait_flushed(bench)) return;
  bench.write(BZD_CONTROL_OFFSET, BZD_CONTROL_COMMIT_MASK);
  bench.read(BZD_STATUS_OFFSET);
  bench.read(BZD_MODE_OFFSET);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.finish_script();
}

bool side_effects(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_side_effects");
  Bench bench(env, seed);
  std::printf("apb_side_effects: writes with side effects back to back with reads, beside traffic\n");
  bench.covers.want("clear of a counter holding 8 or more events");
  bench.covers.want("counter read with events counted since its clear");
  bench.covers.want("MODE write refused while busy");
  bench.covers.want("accepted MODE write");
  bench.covers.want("commit");
  if (!start(bench)) return false;
  bench.write(BZD_PACE_OFFSET, 24);
  bench.finish_script();
  bench.rate = kTrafficRate;
  bench.run(1500);
  counter_clears(bench);
  error_log(bench);
  pace(bench);
  mode_while_busy(bench);
  bench.run(1000);
  bench.quiet();
  read_all(bench);
  bench.finish_script();
  return bench.pass("counter clears, error log, interrupts, PACE and MODE while busy");
}

// Writes to unmapped offsets: PSLVERR, and nothing changes, counts or logs

bool unmapped_writes(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_unmapped_writes");
  Bench bench(env, seed);
  std::printf("apb_unmapped_writes: a write to every unmapped offset\n");
  bench.covers.want("write to an unmapped offset");
  if (!start(bench)) return false;

  // Fill the counters, the log and IRQ_STATUS, and move PACE and IRQ_EN from reset
  bench.write(BZD_PACE_OFFSET, 12);
  bench.write(BZD_IRQ_EN_OFFSET, 0x15);
  bench.write(BZD_MODE_OFFSET, 0x27);
  bench.finish_script();
  bench.rate = kTrafficRate;
  bench.run(2000);
  bench.quiet();
  bench.write(BZD_PACE_OFFSET, 0x5A);
  read_all(bench);
  bench.finish_script();

  // Each write is followed at once by a read of a register, and now and then of the same offset
  std::vector<uint32_t> offsets = unmapped_offsets();
  std::shuffle(offsets.begin(), offsets.end(), env.rng());
  std::printf("  %zu unmapped offsets written on a quiet slice\n", offsets.size());
  for (size_t index = 0; index < offsets.size(); ++index) {
    uint32_t data = env.chance(0.5) ? 0xFFFFFFFFu : bench.random_data();
    bench.write(offsets[index], data);
    bench.read(env.chance(0.1) ? offsets[index] : kRegisters[env.random(0, kNumRegisters - 1)].offset);
    if (index % 64 == 63) bench.finish_script();
  }
  read_all(bench);
  bench.finish_script();

  // The same beside traffic
  std::printf("  unmapped writes beside traffic\n");
  bench.rate = kTrafficRate;
  for (int index = 0; index < 300; ++index) {
    bench.write(offsets[static_cast<size_t>(env.random(0, static_cast<int>(offsets.size()) - 1))], bench.random_data());
    bench.read(kRegisters[env.random(0, kNumRegisters - 1)].offset);
  }
  bench.finish_script();
  bench.quiet();
  read_all(bench);
  bench.finish_script();
  return bench.pass("writes to unmapped offsets");
}

// Resets. In apb the requester is reset with the slice, so a transfer that has not completed is dropped and the
// bus is idle in reset. In apb_reset it is not, so a transfer can start before the end of reset.

// Move registers away from their reset values and let traffic count and log
void dirty(Bench& bench) {
  bench.write(BZD_PACE_OFFSET, 0x33);
  bench.write(BZD_IRQ_EN_OFFSET, BZD_IRQ_ALL_MASK);
  bench.write(BZD_MODE_OFFSET, 0x07);
  bench.finish_script();
  bench.rate = kTrafficRate;
  bench.run(static_cast<uint64_t>(bench.env.random(300, 800)));
}

// Reset with the bus idle in reset, after an optional setup phase in the last cycle before it
void reset_with_requester(Bench& bench, int cycles, const Transfer* setup = nullptr) {
  Env& env = bench.env;
  env.apb.abandon();
  if (setup) {
    env.apb.push_cycle(bench.setup_pins(setup->write, setup->addr, setup->data));
    bench.step();
  }
  for (int cycle = 0; cycle < cycles; ++cycle) env.apb.push_cycle(bench.idle_pins());
  bench.rate = 0.0;
  bench.reset(cycles);
}

// Every register read and the writes with side effects, back to back from the first cycle after reset
void queue_first_transfers(Bench& bench) {
  Env& env = bench.env;
  std::vector<Register> order(std::begin(kRegisters), std::end(kRegisters));
  std::shuffle(order.begin(), order.end(), env.rng());
  for (const Register& reg : order) bench.read(reg.offset);
  bench.write(BZD_MODE_OFFSET, BZD_MODE_RESET);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.read(BZD_ERR_INFO_OFFSET);
  bench.write(BZD_PACE_OFFSET, 0x21);
  bench.read(BZD_PACE_OFFSET);
  bench.write(BZD_IRQ_EN_OFFSET, 0);
  bench.read(BZD_IRQ_EN_OFFSET);
  bench.write(BZD_CNT_REFUSED_OFFSET, 0);
  bench.read(BZD_CNT_REFUSED_OFFSET);
  bench.write(0x100, 0xFFFFFFFFu);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.write(BZD_CONTROL_OFFSET, BZD_CONTROL_COMMIT_MASK);
  bench.read(BZD_STATUS_OFFSET);
}

void first_cycle(Bench& bench) {
  Env& env = bench.env;
  dirty(bench);
  int cycles = env.random(1, 8);
  std::printf("  reset for %d cycles in cycle %llu, then transfers from the first cycle after it\n", cycles,
              static_cast<unsigned long long>(env.cycle()));
  reset_with_requester(bench, cycles);
  queue_first_transfers(bench);
  bench.finish_script();
  bench.wait_walk();
}

// A write's setup phase in the last cycle before reset, dropped by the requester, must leave nothing behind
void setup_before_reset(Bench& bench, const Transfer& setup) {
  Env& env = bench.env;
  dirty(bench);
  int cycles = env.random(1, 8);
  std::printf("  setup phase of a write of %s to %s, then a reset of %d cycles\n", hex(setup.data).c_str(),
              name_of(setup.addr).c_str(), cycles);
  reset_with_requester(bench, cycles, &setup);
  bench.read(setup.addr == BZD_MODE_OFFSET ? BZD_STATUS_OFFSET : setup.addr);
  queue_first_transfers(bench);
  bench.finish_script();
  bench.wait_walk();
}

// Resets inside random bursts beside traffic, each followed by a burst from the first cycle after it
void bursts_with_reset(Bench& bench) {
  Env& env = bench.env;
  for (int round = 0; round < 3 && env.failures() <= 50; ++round) {
    bench.rate = kTrafficRate;
    bench.run(static_cast<uint64_t>(env.random(300, 800)));
    for (int index = 0; index < 200; ++index) {
      Transfer transfer = bench.random_transfer();
      transfer.idle = env.chance(0.6) ? 0 : env.random(1, 6);
      bench.send(transfer);
    }
    uint64_t at = env.cycle() + static_cast<uint64_t>(env.random(20, 300));
    while (env.cycle() < at) bench.step();
    int cycles = env.random(1, 8);
    std::printf("  reset for %d cycles in cycle %llu inside a burst, %zu bus cycles dropped\n", cycles,
                static_cast<unsigned long long>(env.cycle()), env.apb.cycles_left());
    reset_with_requester(bench, cycles);
    for (int index = 0; index < 100; ++index) bench.send(bench.random_transfer());
    bench.finish_script();
    bench.wait_walk();
  }
}

bool resets(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_resets");
  Bench bench(env, seed);
  std::printf("apb_resets: transfers from the first cycle after reset, with the requester reset with the slice\n");
  bench.covers.want("setup phase in the first cycle after reset");
  bench.covers.want("MODE write refused while busy");
  if (!start(bench)) return false;
  first_cycle(bench);
  first_cycle(bench);

  static const Transfer setups[] = {
      {true, BZD_PACE_OFFSET, 0x4D},
      {true, BZD_MODE_OFFSET, 0x21},
      {true, BZD_CNT_REFUSED_OFFSET, 0},
      {true, BZD_IRQ_EN_OFFSET, 0x02},
      {true, BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_CLEAR},
  };
  for (const Transfer& setup : setups) setup_before_reset(bench, setup);

  bursts_with_reset(bench);
  bench.quiet();
  read_all(bench);
  bench.finish_script();
  return bench.pass("transfers from the first cycle after reset");
}

// A transfer whose access phase is in the first cycle after reset. Its setup phase is either in the last cycle of
// reset, or in the last cycle before it with the access phase held through reset while pready is low.
void across_reset(Bench& bench, Transfer transfer, bool hold_access) {
  Env& env = bench.env;
  dirty(bench);
  int cycles = env.random(1, 8);
  std::printf("  %s %s with its setup phase %s a reset of %d cycles\n", transfer.write ? "write to" : "read of",
              name_of(transfer.addr).c_str(), hold_access ? "before" : "in the last cycle of", cycles);
  transfer.idle = hold_access ? 0 : cycles;
  bench.send(transfer, hold_access ? cycles : 0);
  bench.read(transfer.addr == BZD_MODE_OFFSET ? BZD_CNT_REFUSED_OFFSET : transfer.addr);
  bench.read(BZD_ERR_COUNT_OFFSET);
  bench.read(BZD_STATUS_OFFSET);
  bench.rate = 0.0;
  bench.step();
  bench.reset(cycles);
  bench.finish_script();
  bench.wait_walk();
}

bool across_resets(uint64_t seed) {
  Env env(apb_knobs(), seed, "apb_across_reset");
  Bench bench(env, seed);
  std::printf("apb_across_reset: transfers whose setup phase comes before the end of reset\n");
  bench.covers.want("access phase in the first cycle after reset");
  if (!start(bench)) return false;

  // MODE and held access phases come last, since the slice's own assertions can stop the run there
  static const Transfer cases[] = {
      {false, BZD_PACE_OFFSET, 0},
      {true, BZD_PACE_OFFSET, 0x4D},
      {false, BZD_ERR_COUNT_OFFSET, 0},
      {true, BZD_IRQ_EN_OFFSET, 0x02},
      {true, BZD_CNT_LOOKUP_OFFSET, 0},
      {true, BZD_IRQ_STATUS_OFFSET, BZD_IRQ_ALL_MASK},
      {true, 0x0FC, 0xFFFFFFFFu},
      {false, 0x0FC, 0},
      {false, BZD_IRQ_EN_OFFSET, 0},
      {false, BZD_ID_OFFSET, 0},
      {false, BZD_PARAMS_OFFSET, 0},
      {false, BZD_STATUS_OFFSET, 0},
      {false, BZD_MODE_OFFSET, 0},
      {true, BZD_MODE_OFFSET, BZD_MODE_RESET},
  };
  for (bool hold_access : {false, true}) {
    for (const Transfer& transfer : cases) across_reset(bench, transfer, hold_access);
  }
  std::printf("  %llu access phases fell in reset\n", static_cast<unsigned long long>(bench.in_reset));
  bench.quiet();
  read_all(bench);
  bench.finish_script();
  return bench.pass("transfers across reset");
}

bool all_cases(uint64_t seed) {
  bool ok = true;
  ok &= back_to_back(seed);
  ok &= gaps(seed);
  ok &= side_effects(seed);
  ok &= unmapped_writes(seed);
  ok &= resets(seed);
  return ok;
}

}  // namespace

std::vector<RaceTest> apb_tests() {
  return {
      {"apb", all_cases},
      {"apb_reset", across_resets},
  };
}

}  // namespace bzd
