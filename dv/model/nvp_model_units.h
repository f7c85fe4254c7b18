// Register file view shared by the rotator and permute parts of the model
#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nvp_model.h"

namespace nvp {

struct UnitState {
  std::array<std::array<uint32_t, kElems>, kRegs>& vregs;
  std::array<std::array<bool, kElems>, kRegs>& written;
  uint32_t mode;
  uint32_t& flags;
  std::deque<uint32_t>& results;

  uint32_t vl() const { return mode & 0x7f; }
  void write(uint32_t reg, uint32_t elem, uint32_t value) {
    vregs[reg % kRegs][elem] = value;
    written[reg % kRegs][elem] = true;
  }
};

void run_rotator(UnitState& state, const Command& command);
// Rotator constants for the self-test: table 0 circular angle, 1 hyperbolic angle and
// 2 hyperbolic shift of a step, 3 and 4 the circular and hyperbolic gain compensation as
// multiples of 2^-35
int64_t rotator_constant(int table, int step);
void run_permute(UnitState& state, const Command& command);

}  // namespace nvp
