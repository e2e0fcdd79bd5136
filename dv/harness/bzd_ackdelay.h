// Acknowledgement delay check

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <tuple>

#include "bzd_ref_model.h"

namespace bzd {

// Longest delay from a snoop or grant leaving the slice to the acceptance of its acknowledgement for which
// generation screening holds (interface specification, "Tracker id and generation")
constexpr uint64_t kAckDelayLimit = 511;

// Latest arrival at the response port that the mesh allows an acknowledgement, counted like the limit above. The
// 32 cycles between the two cover the wait at response in behind messages that are due earlier and while the slice
// holds rsp_in_ready low.
constexpr uint64_t kAckArrivalLimit = 479;

// Longest extra mesh delay that a test gives one core's acknowledgements to hold a lock, which stays within the
// arrival limit above together with the LLC and mesh latencies of the directed tests
constexpr int kLongestHold = 400;

// Longest acknowledgement delay over every environment of the run, and the line that reports it
extern uint64_t run_longest_ack_delay;
void print_run_ack_delay();

class AckDelay {
 public:
  void sent(uint64_t cycle, const Message& msg);
  void sent(uint64_t cycle, const LlcCommand& cmd);

  // Returns the delay of an accepted acknowledgement, or -1 when it answers nothing that was timed
  int64_t accepted(uint64_t cycle, const Message& msg);

  // Finds the cycle in which the snoop or grant that a response answers left the slice. WbData and FwdData take
  // that of the snoop that they answer before its acknowledgement.
  bool origin(const Message& msg, uint64_t* cycle) const;

  uint64_t longest() const { return longest_; }
  const std::string& longest_what() const { return longest_what_; }
  uint64_t measured() const { return measured_; }
  void report() const;

 private:
  using SnoopKey = std::tuple<int, int, int, Addr, uint16_t>;
  std::map<SnoopKey, uint64_t> snoops_;
  std::map<std::pair<int, int>, uint64_t> grants_;
  uint64_t longest_ = 0;
  std::string longest_what_ = "none";
  uint64_t measured_ = 0;
};

}  // namespace bzd
