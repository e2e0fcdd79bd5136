// Acknowledgement delay check

#include "bzd_ackdelay.h"

#include <cstdio>

namespace bzd {

uint64_t run_longest_ack_delay = 0;

void print_run_ack_delay() {
  std::printf("ACK longest_delay=%llu\n", static_cast<unsigned long long>(run_longest_ack_delay));
}

void AckDelay::sent(uint64_t cycle, const Message& msg) {
  switch (msg.opcode) {
    case OP_INV:
    case OP_BACKINV:
    case OP_FWDGETS:
    case OP_FWDGETM:
      snoops_[{msg.tracker, msg.gen, msg.dst, msg.addr, msg.mask}] = cycle;
      break;
    default: break;
  }

  // A forward is the grant of a CompAck that follows owner data, GrantM that of an Upgrade
  if (msg.opcode == OP_FWDGETS || msg.opcode == OP_FWDGETM || msg.opcode == OP_GRANTM) {
    grants_[{msg.tracker, msg.gen}] = cycle;
  }
}

void AckDelay::sent(uint64_t cycle, const LlcCommand& cmd) {
  if (cmd.op == LLC_READSEND) grants_[{cmd.tracker, cmd.gen}] = cycle;
}

int64_t AckDelay::accepted(uint64_t cycle, const Message& msg) {
  uint64_t from = 0;
  if (msg.opcode == OP_INVACK || msg.opcode == OP_FWDACK) {
    auto it = snoops_.find({msg.tracker, msg.gen, msg.src, msg.addr, msg.mask});
    if (it == snoops_.end()) return -1;
    from = it->second;
    snoops_.erase(it);
  } else if (msg.opcode == OP_COMPACK) {
    auto it = grants_.find({msg.tracker, msg.gen});
    if (it == grants_.end()) return -1;
    from = it->second;
    grants_.erase(it);
  } else {
    return -1;
  }
  uint64_t delay = cycle - from;
  ++measured_;
  if (delay > run_longest_ack_delay) run_longest_ack_delay = delay;
  if (delay > longest_) {
    longest_ = delay;
    longest_what_ = msg.str();
  }
  return static_cast<int64_t>(delay);
}

bool AckDelay::origin(const Message& msg, uint64_t* cycle) const {
  switch (msg.opcode) {
    case OP_INVACK:
    case OP_FWDACK: {
      auto it = snoops_.find({msg.tracker, msg.gen, msg.src, msg.addr, msg.mask});
      if (it == snoops_.end()) return false;
      *cycle = it->second;
      return true;
    }
    case OP_COMPACK: {
      auto it = grants_.find({msg.tracker, msg.gen});
      if (it == grants_.end()) return false;
      *cycle = it->second;
      return true;
    }
    case OP_WBDATA:
    case OP_FWDDATA: {
      bool found = false;
      for (auto it = snoops_.lower_bound({msg.tracker, msg.gen, msg.src, 0, 0}); it != snoops_.end(); ++it) {
        const auto& [tracker, gen, core, addr, mask] = it->first;
        if (tracker != msg.tracker || gen != msg.gen || core != msg.src) break;
        if (!found || it->second < *cycle) *cycle = it->second;
        found = true;
      }
      return found;
    }
    default: return false;
  }
}

void AckDelay::report() const {
  std::printf("  longest acknowledgement delay %llu cycles over %llu acknowledgements, %llu allowed (%s)\n",
              static_cast<unsigned long long>(longest_), static_cast<unsigned long long>(measured_),
              static_cast<unsigned long long>(kAckDelayLimit), longest_what_.c_str());
}

}  // namespace bzd
