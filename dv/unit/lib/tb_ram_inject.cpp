// Macro error injection from C++

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vbzd_ram_sp.h"
#include "Vbzd_ram_sp__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

constexpr int kWidth = 206;
constexpr int kWords = 256;
constexpr int kChunks = (kWidth + 31) / 32;
constexpr const char* kMacroScope = "TOP.bzd_ram_sp.gen_macro.gen_row[0].gen_column[0].u_macro";

struct Word {
  uint32_t chunk[kChunks];
};

int failures = 0;

void tick(Vbzd_ram_sp& ram) {
  ram.clk = 0;
  ram.eval();
  ram.clk = 1;
  ram.eval();
}

void write_word(Vbzd_ram_sp& ram, int address, const Word& word) {
  ram.ce = 1;
  ram.we = 1;
  ram.addr = address;
  for (int index = 0; index < kChunks; ++index) ram.wdata[index] = word.chunk[index];
  tick(ram);
  ram.ce = 0;
  ram.we = 0;
}

Word read_word(Vbzd_ram_sp& ram, int address) {
  ram.ce = 1;
  ram.we = 0;
  ram.addr = address;
  tick(ram);
  ram.ce = 0;
  Word word{};
  for (int index = 0; index < kChunks; ++index) word.chunk[index] = ram.rdata[index];
  return word;
}

void expect(const Word& seen, const Word& wanted, const char* what) {
  for (int index = 0; index < kChunks; ++index) {
    if (seen.chunk[index] != wanted.chunk[index]) {
      std::printf("FAIL %s: chunk %d is %08x, expected %08x\n", what, index, seen.chunk[index],
                  wanted.chunk[index]);
      ++failures;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto ram = std::make_unique<Vbzd_ram_sp>(context.get());
  std::mt19937 random(1);

  // Fill a few words with known data
  Word words[4];
  const int addresses[4] = {0, 1, 128, kWords - 1};
  for (int index = 0; index < 4; ++index) {
    for (auto& chunk : words[index].chunk) chunk = random();
    words[index].chunk[kChunks - 1] &= (1u << (kWidth % 32)) - 1;
    write_word(*ram, addresses[index], words[index]);
  }
  for (int index = 0; index < 4; ++index) expect(read_word(*ram, addresses[index]), words[index], "clean read");
  std::printf("clean reads checked\n");

  // Flip the lowest and highest used bits of one word through the model's export
  const svScope scope = svGetScopeFromName(kMacroScope);
  if (scope == nullptr) {
    std::printf("FAIL no scope %s\n", kMacroScope);
    return 1;
  }
  svSetScope(scope);
  fakeram7_256x256_inject_flip(128, 0);
  fakeram7_256x256_inject_flip(128, kWidth - 1);
  words[2].chunk[0] ^= 1u;
  words[2].chunk[(kWidth - 1) / 32] ^= 1u << ((kWidth - 1) % 32);
  for (int index = 0; index < 4; ++index) expect(read_word(*ram, addresses[index]), words[index], "after flips");
  std::printf("flipped reads checked\n");

  ram->final();
  if (failures != 0) {
    std::printf("TEST FAILED: %d errors\n", failures);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
