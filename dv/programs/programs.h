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

// Biquad cascade, eight DF2T sections on one 64-sample block of 64 channels, in place. Samples
// are Q31, and each section keeps its coefficients and states with fractions[section] fraction
// bits (31 throughout for the Q31 kernel).
struct BiquadData {
  std::vector<int32_t> coefficients;  // [(section * 5 + k) * 64 + channel], b0 b1 b2 a1 a2
  std::vector<int32_t> state;         // [(section * 2 + k) * 64 + channel], s1 s2
  std::vector<int32_t> input;         // [sample * 64 + channel]
  std::vector<int> fractions;         // [section]
};

constexpr int kBiquadSections = 8;
constexpr int kBiquadSamples = 64;
constexpr int kBiquadChannels = 64;
constexpr uint32_t kBiquadCoefficientBase = 0x00000;  // 40 vectors
constexpr uint32_t kBiquadStateBase = 0x04000;        // 16 vectors
constexpr uint32_t kBiquadBlockBase = 0x08000;        // 64 vectors, with one vector either side

BiquadData biquad_data(uint32_t seed);
Program biquad_q31(const BiquadData& data);
// The kernel of any BiquadData, one section loop per run of sections in the same format
Program biquad_cascade(const std::string& name, const BiquadData& data);
// Writes biquad_sections.txt, biquad_states.txt, biquad_fractions.txt, biquad_input.txt and
// biquad_output.txt for biquad_accuracy.py
void write_biquad_files(const std::string& folder, const BiquadData& data,
                        const std::function<uint32_t(uint32_t)>& read_word);
inline uint32_t biquad_output_word(int sample, int channel) {
  return kBiquadBlockBase / 4 + sample * kBiquadChannels + channel;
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
    "readout_shift_q31",
    "readout_shift_q15",
    "readout_shift_rejected",
};
std::vector<Program> directed_programs();

// binary32 programs: fp_chain, fp_modes_in_flight, fp_element_operand, fp_special_values,
// fp_beside_mac
std::vector<Program> binary32_programs();
// One-instruction cases of single readings, run one after another by fp_corners
std::vector<Program> binary32_corner_programs();
// An enabled overflow and an enabled invalid, each trapping at its element
std::vector<Program> binary32_trap_programs();

// Results each command produces over the whole program, from the loop nesting rules (a rejected
// LOOP runs its body as plain instructions)
std::vector<uint32_t> result_counts(const std::vector<Command>& commands);

// First command that a host keeping the result-slot rule can never send, because the results it
// waits for need commands behind it; commands.size() when there is none. The commands run on a
// model from reset, or on a copy of start without its regions and watchpoints.
size_t result_rule_break(const std::vector<Command>& commands, uint32_t slots,
                         const Model* start = nullptr);

// Legal random program; the same seed and mode give the same program. The mixed mode adds
// binary32 instructions and binary32 mode changes to the main path, and kMixedTraps also puts
// trapping binary32 instructions inside its trap-enable windows.
enum class RandomMode { kMainPath, kMixed, kMixedTraps };
Program random_program(uint32_t seed, int items, RandomMode mode = RandomMode::kMainPath);

}  // namespace nvp
