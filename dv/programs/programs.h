// Test programs. Load tcm_init and vreg_init into the model and the design alike, push the
// commands in order, drain results as they come (loops can return more than the eight result
// slots), then compare every commit, result and the defined final state against the model.
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "nvp_model.h"

namespace nvp {

struct VregInit {
  uint32_t reg;
  uint32_t elem;
  uint32_t value;
};

struct Program {
  std::string name;
  std::vector<Command> commands;
  std::vector<std::pair<uint32_t, uint32_t>> tcm_init;  // word address, value
  std::vector<VregInit> vreg_init;
};

// Loads a program's initial image into the model
void load_image(Model& model, const Program& program);

// Q31 FIR, 256 taps on one 64-sample block of 64 channels
struct FirData {
  std::vector<int32_t> taps;     // 256 Q31 taps
  std::vector<int32_t> history;  // the 256 samples before the block, oldest first
  std::vector<int32_t> input;    // input[sample * 64 + channel], Q31
};

constexpr int kFirTaps = 256;
constexpr int kFirSamples = 64;
constexpr int kFirChannels = 64;
constexpr uint32_t kFirDelayBase = 0x00000;   // 256 vectors, circular, holds the history
constexpr uint32_t kFirInputBase = 0x10000;   // 64 vectors
constexpr uint32_t kFirOutputBase = 0x14000;  // 64 vectors

FirData fir_data(uint32_t seed);
Program fir_q31(const FirData& data);
// Writes fir_taps.txt, fir_input.txt and fir_output.txt for fir_accuracy.py,
// reading the output block with read_word (a TCM word address)
void write_fir_files(const std::string& folder, const FirData& data,
                     const std::function<uint32_t(uint32_t)>& read_word);
inline uint32_t fir_output_word(int sample, int channel) {
  return kFirOutputBase / 4 + sample * kFirChannels + channel;
}

// Directed programs, in this order
constexpr const char* kDirectedPrograms[] = {
    "loops_two_levels",
    "loops_three_levels",
    "loop_counts",
    "loop_body_64",
    "circular_in_group",
    "postmod_commit",
    "rounding_q31",
    "rounding_q15",
    "mac_functions_q31",
    "mac_functions_q15",
    "chain_load_mac",
    "chain_load_mac_vl20",
    "loops_in_row_kernel_twice",
    "rejected_commands",
    "geta_ret",
    "lsu_modes",
    "mac_element_postmod",
    "loop_rejected_in_body",
    "kernel_twice",
    "setvl_in_flight",
    "store_same_word",
};
std::vector<Program> directed_programs();

// Results each command produces over the whole program, from the loop nesting rules (a rejected
// LOOP runs its body as plain instructions)
std::vector<uint32_t> result_counts(const std::vector<Command>& commands);

// First command that a host keeping the result-slot rule can never send, because the results it
// waits for need commands behind it; commands.size() when there is none
size_t result_rule_break(const std::vector<Command>& commands, uint32_t slots);

// Legal random main-path program; the same seed gives the same program
Program random_program(uint32_t seed, int items);

}  // namespace nvp
