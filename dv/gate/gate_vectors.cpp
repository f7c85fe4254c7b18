// Port-level vectors of the FIR case for the gate-level testbench, from the reference model
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_model.h"
#include "programs.h"

namespace {

// The taps go where the FIR kernel leaves the TCM unused, above its output block
constexpr uint32_t kTapsBase = 0x18000;
constexpr uint32_t kVectorBytes = nvp::kFirChannels * 4;
constexpr int kBurstBeats = 256;
constexpr uint32_t kPageBytes = 4096;

constexpr uint32_t kRegError = 0x00C;
constexpr uint32_t kRegFlags = 0x010;
constexpr uint32_t kRegMode = 0x020;
constexpr uint32_t kRegLoop0 = 0x040;
constexpr uint32_t kRegFill = 0x064;
constexpr uint32_t kRegAreg0 = 0x100;

int fail(const std::string& what) {
  std::fprintf(stderr, "gate_vectors: %s\n", what.c_str());
  return 1;
}

// The FIR case with its taps loaded by the design itself instead of the register file
// backdoor, and its block cut to the first samples
bool port_only_fir(const nvp::FirData& data, int samples, nvp::Program& program) {
  program = nvp::fir_q31(data);
  program.name = "fir_q31_ports";

  for (const nvp::VregInit& element : program.vreg_init) {
    const uint32_t word = kTapsBase / 4 + (element.reg - 16) * nvp::kFirChannels + element.elem;
    program.tcm_init.push_back({word, element.value});
  }
  program.vreg_init.clear();

  // Input vectors past the last sample run are never read
  const uint32_t input_end = nvp::kFirInputBase / 4 + samples * nvp::kFirChannels;
  std::vector<std::pair<uint32_t, uint32_t>> kept;
  for (const auto& word : program.tcm_init) {
    const bool unused_input = word.first >= input_end && word.first < nvp::kFirOutputBase / 4;
    if (!unused_input) kept.push_back(word);
  }
  program.tcm_init = kept;

  int loops_found = 0;
  const uint64_t block_loop = nvp::loop(nvp::kFirSamples, 12).instr;
  for (nvp::Command& command : program.commands) {
    if (command.instr == block_loop && command.scalar0 == nvp::kFirSamples) {
      command = nvp::loop(samples, 12);
      loops_found++;
    }
  }
  if (loops_found != 1) return false;

  std::vector<nvp::Command> prologue = {nvp::seta(0, kTapsBase)};
  for (uint32_t reg = 16; reg < 20; reg++) {
    prologue.push_back(nvp::vld(reg, 0, nvp::kUnitStride, false, true, kVectorBytes));
  }
  program.commands.insert(program.commands.begin() + 1, prologue.begin(), prologue.end());
  return true;
}

// Beats of 64 bits over a set of TCM words, as INCR bursts that stay within a 4 KiB page
struct Beat {
  uint32_t address;
  uint64_t data;
  uint64_t mask;
};

std::vector<std::vector<Beat>> bursts(const std::map<uint32_t, uint32_t>& words) {
  std::map<uint32_t, Beat> beats;
  for (const auto& [word, value] : words) {
    const uint32_t address = (word * 4) & ~7u;
    Beat& beat = beats.emplace(address, Beat{address, 0, 0}).first->second;
    const int shift = (word & 1) ? 32 : 0;
    beat.data |= uint64_t(value) << shift;
    beat.mask |= uint64_t(0xFFFFFFFFu) << shift;
  }

  std::vector<std::vector<Beat>> out;
  for (const auto& [address, beat] : beats) {
    const bool joins = !out.empty() && out.back().back().address + 8 == address &&
                       int(out.back().size()) < kBurstBeats && address % kPageBytes != 0;
    if (!joins) out.emplace_back();
    out.back().push_back(beat);
  }
  return out;
}

uint32_t strobe(uint64_t mask) {
  uint32_t bits = 0;
  for (int byte = 0; byte < 8; byte++) {
    if ((mask >> (8 * byte)) & 0xFF) bits |= 1u << byte;
  }
  return bits;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) return fail("usage: gate_vectors FOLDER SEED SAMPLES");
  const std::string folder = argv[1];
  const uint32_t seed = static_cast<uint32_t>(std::strtoul(argv[2], nullptr, 0));
  const int samples = std::atoi(argv[3]);
  if (samples < 1 || samples > nvp::kFirSamples) return fail("SAMPLES must be 1 to 64");

  const nvp::FirData data = nvp::fir_data(seed);
  nvp::Program program;
  if (!port_only_fir(data, samples, program)) return fail("FIR block loop not found");

  // Model run from reset
  nvp::Model model;
  nvp::load_image(model, program);
  for (const nvp::Command& command : program.commands) model.push(command);

  nvp::Committed state{};
  nvp::Committed last{};
  last.mode = model.mode();
  std::vector<bool> armed(nvp::kLevels, false);
  uint64_t commits = 0;
  while (model.commit(state)) {
    for (int level = 0; level < nvp::kLevels; level++) {
      if (state.loop[level].active) armed[level] = true;
    }
    last = state;
    commits++;
  }
  if (model.trapped()) return fail("the model trapped");

  std::vector<uint32_t> results;
  uint32_t value = 0;
  while (model.pop_result(value)) results.push_back(value);

  // Commands with the results each one returns
  const std::vector<uint32_t> counts = nvp::result_counts(program.commands);
  std::ofstream commands(folder + "/commands.txt");
  for (size_t index = 0; index < program.commands.size(); index++) {
    const nvp::Command& command = program.commands[index];
    char line[96];
    std::snprintf(line, sizeof line, "%016llx %08x %08x %x\n",
                  static_cast<unsigned long long>(command.instr), command.scalar0,
                  command.scalar1, counts[index]);
    commands << line;
  }

  std::ofstream results_file(folder + "/results.txt");
  for (uint32_t result : results) {
    char line[16];
    std::snprintf(line, sizeof line, "%08x\n", result);
    results_file << line;
  }

  // TCM image in over AXI
  std::map<uint32_t, uint32_t> loaded;
  for (const auto& [word, init] : program.tcm_init) loaded[word] = init;
  std::ofstream writes(folder + "/axi_write.txt");
  for (const std::vector<Beat>& burst : bursts(loaded)) {
    char line[64];
    std::snprintf(line, sizeof line, "%08x %x\n", burst.front().address, unsigned(burst.size()));
    writes << line;
    for (const Beat& beat : burst) {
      std::snprintf(line, sizeof line, "%016llx %02x\n", static_cast<unsigned long long>(beat.data),
                    strobe(beat.mask));
      writes << line;
    }
  }

  // Every word the program wrote, read back over AXI. The model marks a word defined once a
  // load of the image or a store of defined data writes it.
  std::map<uint32_t, uint32_t> written;
  for (uint32_t word = 0; word < nvp::kTcmWords; word++) {
    if (!model.tcm_defined(word)) continue;
    const auto before = loaded.find(word);
    if (before == loaded.end() || before->second != model.tcm(word)) written[word] = model.tcm(word);
  }
  for (int sample = 0; sample < samples; sample++) {
    for (int channel = 0; channel < nvp::kFirChannels; channel++) {
      const uint32_t word = nvp::fir_output_word(sample, channel);
      if (!model.tcm_defined(word)) return fail("output word not written by the model");
      written[word] = model.tcm(word);
    }
  }
  std::ofstream reads(folder + "/axi_read.txt");
  for (const std::vector<Beat>& burst : bursts(written)) {
    char line[64];
    std::snprintf(line, sizeof line, "%08x %x\n", burst.front().address, unsigned(burst.size()));
    reads << line;
    for (const Beat& beat : burst) {
      std::snprintf(line, sizeof line, "%016llx %016llx\n",
                    static_cast<unsigned long long>(beat.data),
                    static_cast<unsigned long long>(beat.mask));
      reads << line;
    }
  }

  // Committed registers at the end, as the RTL case reads them over APB
  std::ofstream registers(folder + "/apb_read.txt");
  auto expect = [&registers](uint32_t address, uint32_t want, const std::string& name) {
    char line[96];
    std::snprintf(line, sizeof line, "%03x %08x %s\n", address, want, name.c_str());
    registers << line;
  };
  expect(kRegError, model.error_bits(), "ERROR");
  expect(kRegFlags, model.flag_bits(), "FLAGS");
  expect(kRegMode, model.mode(), "MODE");
  for (int level = 0; level < nvp::kLevels; level++) {
    const uint32_t base = kRegLoop0 + 12 * level;
    const nvp::LoopLevel& loop = last.loop[level];
    const std::string name = "LOOP" + std::to_string(level);
    expect(base, (uint32_t(loop.active) << 16) | loop.remaining, name);
    if (armed[level]) {
      expect(base + 4, loop.start, name + ".start");
      expect(base + 8, loop.last, name + ".last");
    }
  }
  expect(kRegFill, (uint32_t(last.filling) << 8) | last.fill, "FILL");
  for (int n = 0; n < nvp::kAregs; n++) {
    const uint32_t base = kRegAreg0 + 12 * n;
    const std::string name = "A" + std::to_string(n);
    expect(base, last.areg[n].addr, name + ".ADDR");
    expect(base + 4, last.areg[n].base, name + ".BASE");
    expect(base + 8, last.areg[n].length, name + ".LENGTH");
  }

  std::printf("%s: seed %u, %d samples, %zu commands, %llu commits, %zu results, %zu words in, "
              "%zu words checked\n",
              program.name.c_str(), seed, samples, program.commands.size(),
              static_cast<unsigned long long>(commits), results.size(), loaded.size(),
              written.size());
  return commands && results_file && writes && reads && registers ? 0 : fail("cannot write vectors");
}
