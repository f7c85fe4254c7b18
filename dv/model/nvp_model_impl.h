// Internal state of the reference model, shared by the files that model each unit
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "nvp_model.h"

namespace nvp {

using i128 = __int128;

struct Fields {
  uint32_t unit, func, vd, vs1, vs2, vs3, ar, acc, src;
  bool rnd_en;
  uint32_t rnd;
  bool sat_en, sat, postmod, wb;
  int shift;  // signed, -32 to 31
  bool q15;
  uint32_t amode;
  bool circ;
  uint32_t log2n;
  uint32_t imm;
};

Fields decode(uint64_t word);

// Elements of one pass over an instruction. A resumed instruction starts at first with the lanes
// below masked. An interrupt or halt ends the pass at stop. A runner stops early at the first
// element with a cause of its own and then leaves the effects that belong to commit (post-modify)
// undone.
struct Pass {
  uint32_t first = 0;
  uint32_t stop = kElems;
  bool suppress_binary32 = false;  // binary32 cause already taken at first
  bool suppress_watch = false;     // watchpoint already taken at first
  bool scalar_saved = false;       // element operand from TRAP_SCALAR
  uint32_t scalar = 0;
};

struct PassEnd {
  uint32_t cause = kCauseNone;     // kCauseInterrupt when the pass reached stop below VL
  uint32_t element = 0;
  uint32_t detail = 0;
  bool scalar_valid = false;
  uint32_t scalar = 0;
};

struct Model::Impl {
  struct Entry {
    Command command;
    bool rejected;
  };

  struct OpenBody {
    size_t first;
    size_t last;
  };

  // Command stream and static decode
  std::vector<Entry> entries;
  std::vector<OpenBody> decode_bodies;
  uint32_t arrivals_before = 0;  // commands that arrived before entries[0]

  // Sequencer
  size_t pc = 0;
  size_t frontier = 0;  // entries committed at least once
  size_t base = 0;
  uint32_t skip = 0;
  std::array<LoopLevel, kLevels> loop{};
  uint32_t fill = 0;
  bool filling = false;

  // Control state
  std::array<Areg, kAregs> areg{};
  uint32_t mode = 0;
  uint32_t error = 0;
  uint32_t flags = 0;
  std::deque<uint32_t> results;
  uint64_t commits = 0;

  // Trap state. The resume fields belong to the instruction at pc.
  std::array<Region, kRegions> regions{};
  std::array<Watchpoint, kWatchpoints> watchpoints{};
  bool trapped = false;
  TrapRecord record{};
  uint64_t traps = 0;
  uint32_t resume_element = 0;
  bool taken_binary32 = false;
  bool taken_watch = false;
  bool scalar_saved = false;
  uint32_t saved_scalar = 0;

  // Data state
  std::array<std::array<uint32_t, kElems>, kRegs> vregs{};
  std::array<std::array<i128, 8>, kLanes> acc{};
  std::vector<uint32_t> tcm = std::vector<uint32_t>(kTcmWords, 0);
  std::array<std::array<bool, kElems>, kRegs> vreg_written{};
  std::vector<bool> tcm_written = std::vector<bool>(kTcmWords, false);

  void reset_control();
  void decode_push(const Command& command);
  bool step(Committed& out);
  Committed committed_state(uint64_t instr) const;
  Point point_at_pc() const;
  PassEnd run(const Fields& f, const Command& command, const Pass& pass);
  Pass resume_pass() const;
  void take_trap(const PassEnd& end, const Pass& pass);
  void clear_resume();
  void run_ctrl(const Fields& f, const Command& command, int position);
  PassEnd run_mac(const Fields& f, const Command& command, const Pass& pass);
  PassEnd run_lsu(const Fields& f, const Command& command, const Pass& pass);
  PassEnd run_fma(const Fields& f, const Command& command, const Pass& pass);
  uint32_t check_protection(uint32_t address, bool store, bool circular_ok) const;
  bool watch_hit(uint32_t address, bool store) const;
  uint32_t readout(i128 x, const Fields& f, int width, int fraction);
  uint32_t saturate(int64_t x, bool sat, int width);
  uint32_t mac_lane(const Fields& f, uint32_t a, uint32_t b, uint32_t c, i128& acc_value,
                    bool& writes_vd);
  uint32_t post_modify(const Areg& reg, uint32_t step, bool circ) const;
  uint32_t vl() const { return mode & 0x7f; }
  uint32_t rounding(const Fields& f) const { return f.rnd_en ? f.rnd : (mode >> 7) & 3; }
  bool saturating(const Fields& f) const { return f.sat_en ? f.sat : ((mode >> 9) & 1); }
  void write_vreg(uint32_t reg, int elem, uint32_t value) {
    vregs[reg][elem] = value;
    vreg_written[reg][elem] = true;
  }
};

}  // namespace nvp
