// Register and rejected-message tests

#include <cstdint>
#include <cstdio>
#include <string>

#include "bzd_apb.h"
#include "bzd_env.h"
#include "bzd_races.h"
#include "bzd_regs.h"

namespace bzd {

namespace {

bool end(Env& env, const char* what) {
  env.drain();
  bool ok = !env.failed();
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  return ok;
}

// Offsets that the register map gives a register
bool mapped(uint32_t offset) {
  return offset <= BZD_ERR_COUNT_OFFSET || (offset >= BZD_CNT_LOOKUP_OFFSET && offset <= BZD_CNT_REFUSED_OFFSET);
}

// Clear the error log and its interrupt bits in the slice and the model
void clear_log(Env& env) {
  env.write_reg(BZD_ERR_INFO_OFFSET, BZD_ERR_INFO_VALID_MASK);
  env.model.clear_error_log();
  env.write_reg(BZD_IRQ_STATUS_OFFSET, 0xffu);
  env.model.clear_irq_status(0xffu);
}

// Send one response-in message that the slice must drop and log
void send_bad_response(Env& env, int opcode, int src, Addr addr) {
  Message msg;
  msg.opcode = opcode;
  msg.src = src;
  msg.dst = env.knobs.home_id;
  msg.addr = addr;
  std::printf("  response in: opcode %d from %d\n", opcode, src);
  env.mesh.send(Channel::ResponseIn, msg);
  env.drain();
}

// Bad opcodes on response in, each the only error in the log when the log is checked

bool response_in_rejects(uint64_t seed) {
  Env env(race_knobs(), seed, "response_in_rejects");
  if (!start_race(env)) return false;
  Addr b = env.address(410, 0x33, 2);
  Addr other = env.address(411, 0x35, 1);

  // Make a dirty owner answer a FwdGetS with FwdData, so response in has gathered a block
  env.caches[6]->store(b);
  env.drain();
  env.caches[7]->load(b);
  env.drain();

  // Reserved opcodes of the response-in range and beyond it, each logged with its own address
  for (int opcode : {21, 7, 15}) {
    send_bad_response(env, opcode, 9, other);
    env.check_registers();
    clear_log(env);
  }

  // Opcodes of the request and snoop classes
  for (int opcode : {1, 9}) {
    send_bad_response(env, opcode, 10, other);
    env.check_registers();
    clear_log(env);
  }

  // The block is still tracked for both sharers
  env.caches[8]->store(b);
  env.drain();
  env.check_registers();
  return end(env, "reserved and wrong-class opcodes on response in");
}

// A flit without head after a complete message is read as the header of a malformed message

bool response_in_framing(uint64_t seed) {
  Env env(race_knobs(), seed, "response_in_framing");
  if (!start_race(env)) return false;
  Addr b = env.address(430, 0x51, 3);
  Addr other = env.address(431, 0x52, 0);
  env.caches[3]->load(b);
  env.drain();
  env.check_registers();
  clear_log(env);
  uint32_t rejected = env.read_reg(BZD_CNT_REJECT_OFFSET);

  // One complete message with a reserved opcode, then an InvAck flit that lacks head
  Message reserved;
  reserved.opcode = 21;
  reserved.src = 14;
  reserved.dst = env.knobs.home_id;
  reserved.addr = b;
  Message ack;
  ack.opcode = OP_INVACK;
  ack.src = 15;
  ack.dst = env.knobs.home_id;
  ack.addr = other;
  std::printf("  response in: reserved opcode with head and tail, then an InvAck flit without head\n");
  env.raw_response.push_back({true, true, encode_header(reserved)});
  env.raw_response.push_back({false, true, encode_header(ack)});
  env.run_until([&] { return env.raw_response.empty(); }, 200, "the raw flits");
  env.run(20);

  // Both are rejected, and the first keeps its place in the log
  uint32_t count = env.read_reg(BZD_CNT_REJECT_OFFSET);
  uint32_t info = env.read_reg(BZD_ERR_INFO_OFFSET);
  uint32_t logged = env.read_reg(BZD_ERR_COUNT_OFFSET);
  uint32_t addr = env.read_reg(BZD_ERR_ADDR_LO_OFFSET);
  int type = static_cast<int>((info & BZD_ERR_INFO_TYPE_MASK) >> BZD_ERR_INFO_TYPE_SHIFT);
  int source = static_cast<int>((info & BZD_ERR_INFO_SOURCE_MASK) >> BZD_ERR_INFO_SOURCE_SHIFT);
  std::printf("  CNT_REJECT %u to %u, ERR_COUNT %u, first type %d source %d\n", rejected, count, logged, type,
              source);
  if (count != rejected + 2) env.fail("CNT_REJECT did not count the reserved message and the malformed flit");
  if (logged != 2) env.fail("ERR_COUNT is " + std::to_string(logged) + ", expected 2");
  if (!(info & BZD_ERR_INFO_VALID_MASK) || type != 1 || source != 14 || addr != static_cast<uint32_t>(b)) {
    env.fail("the first error is not the reserved opcode from core 14");
  }

  // Bring the model back in step, then check that the slice still serves the block
  env.write_reg(BZD_CNT_REJECT_OFFSET, 0);
  env.model.clear_counter(CNT_REJECT);
  clear_log(env);
  env.caches[4]->store(b);
  env.drain();
  env.check_registers();
  return end(env, "a flit without head after a complete message");
}

// Register map: fixed values, unmapped offsets, writes that must not log, and a refused mode

bool register_map(uint64_t seed) {
  Env env(race_knobs(), seed, "register_map");
  if (!start_race(env)) return false;

  // Give every counter that plain traffic reaches a nonzero value
  for (int core = 0; core < 6; ++core) {
    Addr b = env.address(120 + core, 0x40 + core, core % 4);
    env.caches[core]->load(b);
    env.caches[core + 20]->load(b);
  }
  env.drain();
  env.check_registers();

  // Fixed registers
  bool error = false;
  uint32_t id = env.read_reg(BZD_ID_OFFSET, &error);
  std::printf("  ID 0x%08x, PARAMS 0x%08x\n", id, env.read_reg(BZD_PARAMS_OFFSET));
  if (id != BZD_ID_VALUE || error) env.fail("ID does not read 0x425A4401 without an error");
  if (env.read_reg(BZD_PARAMS_OFFSET) != BZD_PARAMS_RESET) env.fail("PARAMS does not read 0x1F3FAF7F");

  // Unmapped offsets read 0 with PSLVERR
  int unmapped = 0;
  for (uint32_t offset = 0; offset < 0x200; offset += 4) {
    if (mapped(offset)) continue;
    error = false;
    uint32_t value = env.read_reg(offset, &error);
    ++unmapped;
    if (value != 0 || !error) {
      env.fail("unmapped offset 0x" + std::to_string(offset) + " reads " + std::to_string(value) +
               (error ? " with" : " without") + " PSLVERR");
    }
  }
  std::printf("  %d unmapped offsets read\n", unmapped);

  // Writes to RW registers take effect, a read-only write is ignored, and none of them logs
  std::printf("  writing PACE, IRQ_EN, ID and CNT_LOOKUP\n");
  if (!env.write_reg(BZD_PACE_OFFSET, 12)) env.fail("PACE write answered with PSLVERR");
  if (env.read_reg(BZD_PACE_OFFSET) != 12) env.fail("PACE does not read back 12");
  if (!env.write_reg(BZD_PACE_OFFSET, 8)) env.fail("PACE write answered with PSLVERR");
  if (!env.write_reg(BZD_IRQ_EN_OFFSET, 0x1f)) env.fail("IRQ_EN write answered with PSLVERR");
  if (env.read_reg(BZD_IRQ_EN_OFFSET) != 0x1f) env.fail("IRQ_EN does not read back 0x1F");
  if (!env.write_reg(BZD_IRQ_EN_OFFSET, 0x1d)) env.fail("IRQ_EN write answered with PSLVERR");
  if (!env.write_reg(BZD_ID_OFFSET, 0)) env.fail("a write to ID answered with PSLVERR");
  if (env.read_reg(BZD_ID_OFFSET) != BZD_ID_VALUE) env.fail("a write to ID changed it");
  env.write_reg(BZD_CNT_LOOKUP_OFFSET, 0x1234);
  env.model.clear_counter(CNT_LOOKUP);
  env.check_registers();

  // A region above 16 blocks is refused and logged as the first error
  Mode wide = env.model.mode();
  wide.rlog = 5;
  std::printf("  MODE write with a region of 32 blocks\n");
  uint32_t value = (5u << BZD_MODE_RLOG_SHIFT) | (wide.hash ? BZD_MODE_HASH_MASK : 0u) |
                   (wide.lazy ? BZD_MODE_LAZY_MASK : 0u);
  bool accepted = env.write_reg(BZD_MODE_OFFSET, value);
  bool expected = env.model.mode_write(env.cycle(), wide, false);
  if (accepted != expected) env.fail("MODE write with a region of 32 blocks was not refused");
  env.check_registers();
  return end(env, "register map, writes and a refused mode");
}

}  // namespace

std::vector<RaceTest> register_tests() {
  std::vector<RaceTest> tests = {
      {"response_in_rejects", response_in_rejects},
      {"response_in_framing", response_in_framing},
      {"register_map", register_map},
  };
  for (const RaceTest& test : apb_tests()) tests.push_back(test);
  return tests;
}

}  // namespace bzd
