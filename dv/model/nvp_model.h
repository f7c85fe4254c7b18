// Instruction-level reference model of Nyssa-VPU
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace nvp {

constexpr int kLanes = 8;
constexpr int kRegs = 32;
constexpr int kElems = 64;
constexpr int kAregs = 8;
constexpr int kLevels = 3;
constexpr int kTcmWords = 32768;
constexpr int kResultSlots = 8;

struct Command {
  uint64_t instr;
  uint32_t scalar0;
  uint32_t scalar1;
};

struct LoopLevel {
  bool active;
  uint32_t start;
  uint32_t last;
  uint32_t remaining;
};

struct Areg {
  uint32_t addr;
  uint32_t base;
  uint32_t length;
};

// Architectural state visible at a commit
struct Committed {
  uint64_t instr;               // instruction word as committed (a rejected one commits as a NOP)
                                // skipped body entries also commit as a NOP (0)
  std::array<LoopLevel, kLevels> loop;
  uint32_t fill;
  bool filling;
  std::array<Areg, kAregs> areg;
  uint32_t mode;                // MODE register layout
};

class Model {
 public:
  Model();
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  // Reset: control state to reset values; registers, accumulators and TCM keep their contents
  void reset();

  // Commands in arrival order
  void push(const Command& command);

  // Executes the next instruction in commit order; false when none is ready to commit
  // (the body of a loop is not complete yet, or no command is queued)
  bool commit(Committed& out);

  // Results in program order
  bool pop_result(uint32_t& value);

  // Architectural state
  uint32_t vreg(int reg, int elem) const;
  void set_vreg(int reg, int elem, uint32_t value);
  uint32_t tcm(uint32_t word) const;
  void set_tcm(uint32_t word, uint32_t value);
  uint32_t error_bits() const;  // ERROR register
  uint32_t flag_bits() const;   // FLAGS register
  uint32_t mode() const;        // MODE register
  void set_mode(uint32_t mode); // APB write while idle

  // Additions to the first API
  Areg areg(int index) const;
  // Element elem of accumulator vector vec, 80 bits as low 64 and high 16
  void accumulator(int vec, int elem, uint64_t& low, uint16_t& high) const;
  // Written by the model, a set_ call or an initializing instruction since construction
  bool vreg_defined(int reg, int elem) const;
  bool tcm_defined(uint32_t word) const;
  void clear_errors(uint32_t bits);  // W1C write of ERROR
  void clear_flags(uint32_t bits);   // W1C write of FLAGS
  // A load or store failed its checks, or a binary32 element trapped, and the unit stopped
  bool stopped() const;
  // TRAP_CAUSE layout of the trap that stopped the unit, 0 if none
  uint32_t trap_cause() const;
  uint64_t commits() const;         // instructions committed since reset
  size_t pending_results() const;

 private:
  struct Impl;
  Impl* impl_;
};

// ERROR and FLAGS bits
constexpr uint32_t kErrorUndefined = 1u << 0;
constexpr uint32_t kErrorNesting = 1u << 1;
constexpr uint32_t kErrorBody = 1u << 2;
constexpr uint32_t kErrorOverlap = 1u << 3;
constexpr uint32_t kFlagInvalid = 1u << 0;
constexpr uint32_t kFlagOverflow = 1u << 1;
constexpr uint32_t kFlagUnderflow = 1u << 2;
constexpr uint32_t kFlagInexact = 1u << 3;
constexpr uint32_t kFlagSaturation = 1u << 4;

}  // namespace nvp
