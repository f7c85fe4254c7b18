// Instruction-level reference model of Nyssa-VPU
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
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

// Protection region [base, limit) and watchpoint, as in the register map
struct Region {
  uint32_t base;
  uint32_t limit;
  bool enable;
  bool deny_load;
  bool deny_store;
};

struct Watchpoint {
  uint32_t addr;
  uint32_t mask;
  bool enable;
  bool on_load;
  bool on_store;
};

constexpr int kRegions = 4;
constexpr int kWatchpoints = 2;
constexpr int kCmdqDepth = 16;

enum Cause : uint32_t {
  kCauseNone = 0,
  kCauseProtection = 1,
  kCauseBinary32 = 2,
  kCauseWatchpoint = 3,
  kCauseInterrupt = 4,
  kCauseHalt = 5,
  kCauseAbort = 6
};

enum FaultDetail : uint32_t {
  kFaultNone = 0,
  kFaultAlignment = 1,
  kFaultRange = 2,
  kFaultRegion = 3,
  kFaultCircular = 4
};

// The instruction that commits next, as a trap point would name it
struct Point {
  uint64_t instr;
  uint64_t commit;         // commits before it since reset
  uint32_t arrival;        // arrival index of its command since reset
  uint32_t slot;           // command FIFO slot of the oldest command not yet committed
  uint32_t position;       // loop buffer position, 0 outside a body
  bool in_body;
  bool from_buffer;
  uint32_t resume;         // resume element, 0 unless it trapped before
  uint32_t elements;       // VL of the instruction (the loop may skip it, then 0)
  bool may_trap;           // load, store, or binary32 with a trap enabled
  bool skipped;            // a NOP of a skipped body or a rejected command
  bool arrived;            // false for a point at a command the host has not sent
};

struct TrapRecord {
  uint32_t cause;
  uint32_t element;
  uint32_t detail;
  Point point;
  bool watch_taken;
  bool binary32_taken;
  bool scalar_valid;       // the element operand was read and is in TRAP_SCALAR
  uint32_t scalar;
  Committed state;         // committed LOOPn, FILL, An and MODE
};

class Model {
 public:
  Model();
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;
  // Copy of the whole state, commands and trap state included
  std::unique_ptr<Model> clone() const;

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
  void set_mode(uint32_t mode); // APB write while idle, trapped or halted

  // Additions to the first API
  Areg areg(int index) const;
  // Element elem of accumulator vector vec, 80 bits as low 64 and high 16
  void accumulator(int vec, int elem, uint64_t& low, uint16_t& high) const;
  // Written by the model, a set_ call or an initializing instruction since construction
  bool vreg_defined(int reg, int elem) const;
  bool tcm_defined(uint32_t word) const;
  void clear_errors(uint32_t bits);  // W1C write of ERROR
  void clear_flags(uint32_t bits);   // W1C write of FLAGS
  // Traps. A trap leaves the trapping instruction uncommitted with its elements below the trap
  // element done, and commit() returns false until resume().
  void set_region(int index, const Region& region);
  void set_watchpoint(int index, const Watchpoint& watchpoint);
  Region region(int index) const;
  Watchpoint watchpoint(int index) const;
  bool trapped() const;
  const TrapRecord& trap_record() const;
  uint64_t traps() const;
  // The next instruction to commit; false when none is queued
  bool next_point(Point& point) const;
  // Interrupt or halt at element of the next instruction. False with a reason when that is not
  // a legal point (below the resume element, inside a group, or past a fault of the model).
  bool interrupt(uint32_t cause, uint32_t element, std::string& reason);
  void resume();
  // ABORT after the host had sent accepted of the pushed commands: the rest, the instruction at
  // the trap point and the queued results go
  void abort(size_t accepted);
  // Commands accepted by the unit before the first push, for the FIFO slot numbers
  void set_arrival_base(uint32_t arrivals);
  // Byte address of element elem of the next instruction, if it is a load or store
  bool element_address(uint32_t elem, uint32_t& address, bool& store) const;
  // TRAP_CAUSE layout of the last trap record, 0 before the first trap
  uint32_t trap_cause() const;
  uint64_t commits() const;         // instructions committed since reset
  size_t pending_results() const;

 struct Impl;

 private:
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
