// FIR and directed programs
#include "programs.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <memory>
#include <random>

#include "nvp_asm.h"

namespace nvp {

namespace {

constexpr double kPi = 3.14159265358979323846;

void fill_words(Program& program, uint32_t byte_address, uint32_t words, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t i = 0; i < words; ++i) {
    program.tcm_init.push_back({byte_address / 4 + i, static_cast<uint32_t>(random())});
  }
}

void set_register(Program& program, uint32_t reg, const std::vector<uint32_t>& values) {
  for (uint32_t i = 0; i < kElems; ++i) {
    program.vreg_init.push_back({reg, i, values[i % values.size()]});
  }
}

std::vector<uint32_t> random_values(uint32_t seed) {
  std::mt19937 random(seed);
  std::vector<uint32_t> values(kElems);
  for (auto& value : values) value = static_cast<uint32_t>(random());
  return values;
}

// Q31 edges first, then ties for shifts of 1, 3 and 4
std::vector<uint32_t> q31_edges() {
  std::vector<uint32_t> values = {
      0,          1,          0xffffffff, 2,          0xfffffffe, 3,          0xfffffffd,
      4,          0xfffffffc, 5,          0xfffffffb, 8,          0xfffffff8, 12,
      0xfffffff4, 20,         0xffffffec, 24,         0xffffffe8, 0x7fffffff, 0x80000000,
      0x80000001, 0x7ffffffe, 0x40000000, 0xc0000000, 0x3fffffff, 0xc0000001, 0x40000001,
      0xbfffffff, 0x00010000, 0xffff0000, 0x00008000, 0xffff8000, 0x7ffffff8, 0x80000008,
      0x7ffffffc, 0x80000004, 0x55555555, 0xaaaaaaaa, 0x0000000c, 0x00000014, 0x0000001c,
      0xffffffe4};
  std::mt19937 random(31);
  while (values.size() < kElems) values.push_back(static_cast<uint32_t>(random()));
  return values;
}

std::vector<uint32_t> q15_edges() {
  const std::vector<uint32_t> halves = {0,      1,      0xffff, 2,      0xfffe, 3,      0xfffd,
                                        4,      0xfffc, 5,      0xfffb, 8,      0xfff8, 12,
                                        0xfff4, 20,     0xffec, 0x7fff, 0x8000, 0x8001, 0x7ffe,
                                        0x4000, 0xc000, 0x3fff, 0xc001, 0x4001, 0xbfff, 0x7ff8,
                                        0x8008, 0x7ffc, 0x8004, 0x5555, 0xaaaa};
  std::vector<uint32_t> values;
  for (size_t i = 0; i < kElems; ++i) {
    const uint32_t low = halves[i % halves.size()];
    const uint32_t high = halves[(i * 7 + 3) % halves.size()];
    values.push_back(high << 16 | low);
  }
  return values;
}

uint32_t pair(uint32_t high, uint32_t low) { return (high & 0xffff) << 16 | (low & 0xffff); }

Program make(const std::string& name) {
  Program program;
  program.name = name;
  return program;
}

Command unit_word(uint32_t unit, uint32_t func) {
  Fields f;
  f.unit = unit;
  f.func = func;
  return command(f);
}

uint64_t field(uint64_t instr, int lo, int width) {
  return (instr >> lo) & ((uint64_t{1} << width) - 1);
}

// Only control instructions shape the loops and the results, so only their encoding rules
// matter here
bool defined_control(const Command& command) {
  const uint64_t func = field(command.instr, 56, 5);
  const uint64_t src = field(command.instr, 28, 2);
  const uint64_t amode = field(command.instr, 12, 2);
  const uint64_t imm = field(command.instr, 0, 7);
  const uint32_t vl = command.scalar0 & 0x7F;
  if (field(command.instr, 61, 3) != 0 || func > 9 || src >= 2 || amode == 3) return false;
  if (func == 1 && (imm == 0 || imm > 64)) return false;
  return func != 2 || (vl != 0 && vl <= 64);
}

// VMVS, the one result outside the control unit
bool returns_element(const Command& command) {
  return field(command.instr, 61, 3) == 4 && field(command.instr, 56, 5) == 10 &&
         field(command.instr, 28, 2) < 2 && field(command.instr, 12, 2) != 3;
}

// Readouts at n = 0 and at the largest n, each with its own rounding and saturation, then with
// both from MODE. SHIFT -1 and -2 are the readouts of Q2.30 and Q3.29 coefficients.
Program readout_shift(bool q15) {
  Program p = make(q15 ? "readout_shift_q15" : "readout_shift_q31");
  set_register(p, 1, q15 ? q15_edges() : q31_edges());
  set_register(p, 2, random_values(q15 ? 72 : 71));
  set_register(p, 3, random_values(q15 ? 74 : 73));
  const int32_t fraction = q15 ? 15 : 31;
  const uint32_t small = q15 ? pair(2, 5) : 5u;
  const uint32_t minus_one = q15 ? pair(0x8000, 0x8000) : 0x80000000u;
  const uint32_t half = q15 ? pair(0x4000, 0x4000) : 0x40000000u;
  auto& c = p.commands;
  auto store = [&c] { c.push_back(vst(8, 1, kUnitStride, false, true, 256)); };
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x8000));

  for (int rnd = 0; rnd < 4; ++rnd) {
    for (int sat = 0; sat < 2; ++sat) {
      for (int32_t shift : {-fraction, 31}) {
        MacOptions o;
        o.rnd = rnd;
        o.sat = sat;
        o.q15 = q15;
        o.shift = shift;
        MacOptions wb = o;
        wb.wb = true;
        c.push_back(vmul(8, 1, 0, kSrcScalar, small, o));
        store();
        c.push_back(vmul(8, 1, 2, kSrcVector, 0, o));
        store();
        c.push_back(vmul(8, 1, 0, kSrcScalar, minus_one, o));
        store();
        c.push_back(vmacs(0, 1, 0, 1, kSrcScalar, minus_one));
        c.push_back(vrdacc(8, 1, o));
        store();
        c.push_back(vmac(8, 2, 3, 1, kSrcVector, 0, wb));
        store();
        c.push_back(vmsu(8, 1, 0, 1, kSrcScalar, half, wb));
        store();
        c.push_back(vmacr(8, 1, 0, 2, 1, kSrcScalar, half, wb));
        store();
      }
      for (int32_t shift : {-1, -2}) {
        MacOptions o;
        o.rnd = rnd;
        o.sat = sat;
        o.q15 = q15;
        o.shift = shift;
        c.push_back(vmul(8, 1, 2, kSrcVector, 0, o));
        store();
      }
    }
  }

  for (int rnd = 0; rnd < 4; ++rnd) {
    for (int sat = 0; sat < 2; ++sat) {
      c.push_back(setmode(mode_bits(static_cast<uint32_t>(rnd), sat)));
      for (int32_t shift : {-fraction, 31}) {
        MacOptions from_mode;
        from_mode.q15 = q15;
        from_mode.shift = shift;
        c.push_back(vmul(8, 1, 0, kSrcScalar, minus_one, from_mode));
        store();
        c.push_back(vrdacc(8, 1, from_mode));
        store();
      }
    }
  }
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  return p;
}

// Readouts below n = 0 are rejected as a whole: v8 to v15 keep their values, the accumulators,
// FLAGS and a2 are left alone, and a body around one keeps its length. Every legal readout here
// has saturation off, so a stray saturation flag would show at the end.
Program readout_shift_rejected() {
  Program p = make("readout_shift_rejected");
  set_register(p, 1, q31_edges());
  set_register(p, 2, random_values(75));
  for (uint32_t reg = 8; reg < 16; ++reg) set_register(p, reg, random_values(60 + reg));
  auto options = [](int32_t shift, bool q15, bool wb) {
    MacOptions o;
    o.rnd = kHalfUp;
    o.sat = 1;
    o.q15 = q15;
    o.shift = shift;
    o.wb = wb;
    return o;
  };
  MacOptions element = options(-32, false, false);
  element.ar = 2;
  element.postmod = true;
  element.circ = true;
  element.step = 4;

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(setab(2, 0x40, 0x40));
  c.push_back(seta(2, 0x44));
  MacOptions q15;
  q15.q15 = true;
  c.push_back(vmacs(0, 1, 2, 0, kSrcVector));
  c.push_back(vmacs(0, 2, 1, 1, kSrcVector, 0, q15));

  // Q31 at n = -1
  c.push_back(vmul(8, 1, 2, kSrcVector, 0, options(-32, false, false)));
  c.push_back(vmul(9, 1, 2, kSrcElement, 0, element));
  c.push_back(vrdacc(10, 0, options(-32, false, false)));
  c.push_back(vmac(11, 1, 2, 0, kSrcVector, 0, options(-32, false, true)));
  c.push_back(vmsu(12, 1, 1, 0, kSrcVector, 0, options(-32, false, true)));
  c.push_back(vmacs(13, 2, 2, 0, kSrcVector, 0, options(-32, false, true)));
  c.push_back(vmacr(14, 1, 2, 1, 0, kSrcVector, 0, options(-32, false, true)));
  c.push_back(vmsur(15, 1, 2, 1, 0, kSrcVector, 0, options(-32, false, true)));

  // Q15 at n = -1 and below
  c.push_back(vmul(8, 1, 2, kSrcVector, 0, options(-16, true, false)));
  c.push_back(vrdacc(10, 1, options(-32, true, false)));
  c.push_back(vmac(11, 1, 2, 1, kSrcVector, 0, options(-16, true, true)));
  c.push_back(vmsur(15, 1, 2, 1, 1, kSrcVector, 0, options(-20, true, true)));

  // Inside a body
  c.push_back(seta(3, 0));
  c.push_back(loop(3, 3));
  c.push_back(adda(3, 4));
  c.push_back(vrdacc(12, 0, options(-32, false, false)));
  c.push_back(geta(3));
  c.push_back(geta(2));

  // SHIFT is not checked where nothing is read out
  MacOptions raw;
  raw.rnd = kFloor;
  raw.sat = 0;
  MacOptions ignored = raw;
  ignored.shift = -32;
  MacOptions ignored_q15 = ignored;
  ignored_q15.q15 = true;
  c.push_back(vmac(0, 1, 2, 2, kSrcVector, 0, ignored));
  c.push_back(vmacs(0, 1, 2, 3, kSrcVector, 0, ignored_q15));
  c.push_back(valu(kVadd, 16, 1, 2, kSrcVector, 0, ignored));
  c.push_back(valu(kVshr, 17, 1, 2, kSrcVector, 0, ignored_q15));

  // Every accumulator bit, read at n = 0, 31 and 62 (Q31) and 0, 15 and 31 (Q15)
  uint32_t reg = 18;
  for (uint32_t acc = 0; acc < 4; ++acc) {
    const bool half_pairs = acc % 2 == 1;
    for (int32_t shift : {half_pairs ? -15 : -31, 0, half_pairs ? 16 : 31}) {
      MacOptions o = raw;
      o.q15 = half_pairs;
      o.shift = shift;
      c.push_back(vrdacc(reg++, acc, o));
    }
  }
  return p;
}

}  // namespace

std::vector<uint32_t> result_counts(const std::vector<Command>& commands) {
  struct Level {
    size_t last;
    uint64_t count;
  };
  std::vector<Level> levels;
  std::vector<uint32_t> counts;
  size_t outermost_first = 0;

  for (size_t index = 0; index < commands.size(); index++) {
    while (!levels.empty() && index > levels.back().last) levels.pop_back();

    uint64_t times = 1;
    for (const Level& level : levels) times = std::min<uint64_t>(times * level.count, 1u << 24);

    const Command& command = commands[index];
    const bool control = defined_control(command);
    const uint64_t func = field(command.instr, 56, 5);
    const bool returns = control ? (func == 6 || func == 7) : returns_element(command);
    counts.push_back(returns ? static_cast<uint32_t>(times) : 0);

    if (control && func == 1) {
      const size_t last = index + field(command.instr, 0, 7);
      if (levels.empty()) {
        outermost_first = index + 1;
        levels.push_back({last, command.scalar0 & 0xFFFFu});
      } else if (levels.size() < 3 && last - outermost_first < 64 && last <= levels.back().last) {
        levels.push_back({last, command.scalar0 & 0xFFFFu});
      }
    }
  }
  return counts;
}

// The host sends while the rule allows and the model commits whatever it has, which is the
// fastest any unit can drain results
size_t result_rule_break(const std::vector<Command>& commands, uint32_t slots,
                         const Model* start) {
  const std::vector<uint32_t> counts = result_counts(commands);
  std::unique_ptr<Model> owned = start ? start->clone() : std::make_unique<Model>();
  Model& model = *owned;
  // Results left in the copy are no longer counted by the host
  uint32_t value;
  while (model.pop_result(value)) {
  }
  for (int index = 0; index < kRegions; index++) model.set_region(index, Region{});
  for (int index = 0; index < kWatchpoints; index++) model.set_watchpoint(index, Watchpoint{});
  uint64_t outstanding = 0;
  size_t sent = 0;
  Committed state;
  while (sent < commands.size()) {
    if (counts[sent] == 0 || outstanding + counts[sent] <= slots) {
      model.push(commands[sent]);
      outstanding += counts[sent];
      sent++;
      continue;
    }
    // The host resumes every binary32 trap as it comes
    bool progress = false;
    while (outstanding + counts[sent] > slots) {
      if (model.commit(state)) {
        progress = true;
        while (model.pop_result(value)) outstanding--;
      } else if (model.trapped() && model.trap_record().cause == kCauseBinary32) {
        model.resume();
      } else {
        break;
      }
    }
    while (model.pop_result(value)) {
      outstanding--;
      progress = true;
    }
    if (!progress && outstanding + counts[sent] > slots) return sent;
  }
  return commands.size();
}

void load_image(Model& model, const Program& program) {
  for (const auto& word : program.tcm_init) model.set_tcm(word.first, word.second);
  for (const auto& element : program.vreg_init) {
    model.set_vreg(element.reg, element.elem, element.value);
  }
}

FirData fir_data(uint32_t seed) {
  FirData data;

  // Hamming-windowed sinc low-pass, cut-off at a tenth of the sample rate, unity DC gain
  std::vector<double> taps(kFirTaps);
  double sum = 0;
  for (int k = 0; k < kFirTaps; ++k) {
    const double t = k - (kFirTaps - 1) / 2.0;
    const double cutoff = 0.1;
    const double sinc = std::sin(2 * kPi * cutoff * t) / (kPi * t);
    const double window = 0.54 - 0.46 * std::cos(2 * kPi * k / (kFirTaps - 1));
    taps[k] = sinc * window;
    sum += taps[k];
  }
  for (double tap : taps) {
    data.taps.push_back(static_cast<int32_t>(std::lround(tap / sum * 2147483648.0)));
  }

  // Half-scale uniform noise per channel, with a tone that differs per channel
  std::mt19937 random(seed);
  for (int n = -kFirTaps; n < kFirSamples; ++n) {
    for (int channel = 0; channel < kFirChannels; ++channel) {
      const double noise = static_cast<int32_t>(random()) / 4294967296.0;
      const double tone = 0.25 * std::sin(2 * kPi * (channel + 1) * n / 512.0);
      const int32_t sample = static_cast<int32_t>(std::lround((noise + tone) * 2147483648.0));
      (n < 0 ? data.history : data.input).push_back(sample);
    }
  }
  return data;
}

// a0 input, a1 delay line (circular), a2 tap index (circular over v16..v19, stepped by the
// tap MAC's own post-modify), a3 output.
// The delay line head moves one vector per sample and the taps walk it backwards from there,
// so after 256 taps both a1 and a2 are back where the sample started. Vector j of the delay
// line starts as sample j - 256, and vector 0 is overwritten before it is read.
Program fir_q31(const FirData& data) {
  Program p = make("fir_q31");
  for (uint32_t word = 0; word < kFirTaps * kFirChannels; ++word) {
    p.tcm_init.push_back({kFirDelayBase / 4 + word, static_cast<uint32_t>(data.history[word])});
  }
  for (uint32_t i = 0; i < data.input.size(); ++i) {
    p.tcm_init.push_back({kFirInputBase / 4 + i, static_cast<uint32_t>(data.input[i])});
  }
  for (uint32_t k = 0; k < kFirTaps; ++k) {
    p.vreg_init.push_back({16 + k / 64, k % 64, static_cast<uint32_t>(data.taps[k])});
  }

  MacOptions tap;
  tap.ar = 2;
  tap.postmod = true;
  tap.circ = true;
  tap.step = 1;
  MacOptions readout;
  readout.rnd = kHalfEven;
  readout.sat = 1;
  const int32_t vector_bytes = kFirChannels * 4;

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(setab(1, kFirDelayBase, kFirTaps * vector_bytes));
  c.push_back(seta(1, kFirDelayBase));
  c.push_back(setab(2, 0, kFirTaps));
  c.push_back(seta(2, 0));
  c.push_back(seta(0, kFirInputBase));
  c.push_back(seta(3, kFirOutputBase));

  c.push_back(loop(kFirSamples, 12));
  c.push_back(vld(0, 0, kUnitStride, false, true, vector_bytes));
  c.push_back(vst(0, 1));
  c.push_back(vmacs(0, 0, 0, 0, kSrcScalar, 0));

  // Taps in pairs, each load one tap ahead of its MAC so that the load
  // latency stays hidden. The last load of a sample fetches one vector more
  // than it needs, which the pointer step below accounts for.
  c.push_back(vld(1, 1, kUnitStride, true, true, -vector_bytes));
  c.push_back(loop(kFirTaps / 2, 4));
  c.push_back(vld(4, 1, kUnitStride, true, true, -vector_bytes));
  c.push_back(vmac(0, 1, 16, 0, kSrcElement, 0, tap));
  c.push_back(vld(1, 1, kUnitStride, true, true, -vector_bytes));
  c.push_back(vmac(0, 4, 16, 0, kSrcElement, 0, tap));

  c.push_back(adda(1, 2 * vector_bytes, true));
  c.push_back(vrdacc(2, 0, readout));
  c.push_back(vst(2, 3, kUnitStride, false, true, vector_bytes));
  return p;
}

void write_fir_files(const std::string& folder, const FirData& data,
                     const std::function<uint32_t(uint32_t)>& read_word) {
  std::ofstream taps(folder + "/fir_taps.txt");
  for (int32_t tap : data.taps) taps << tap << "\n";

  // Input rows are the history and then the block, output rows the block
  std::ofstream input(folder + "/fir_input.txt");
  std::ofstream output(folder + "/fir_output.txt");
  for (int n = -kFirTaps; n < kFirSamples; ++n) {
    for (int channel = 0; channel < kFirChannels; ++channel) {
      const char* separator = channel + 1 < kFirChannels ? " " : "\n";
      input << (n < 0 ? data.history[(n + kFirTaps) * kFirChannels + channel]
                      : data.input[n * kFirChannels + channel])
            << separator;
      if (n >= 0) output << static_cast<int32_t>(read_word(fir_output_word(n, channel))) << separator;
    }
  }
}

std::vector<Program> directed_programs() {
  std::vector<Program> programs;

  // Two levels whose last entries coincide
  {
    Program p = make("loops_two_levels");
    auto& c = p.commands;
    c.push_back(ret(0xa0));
    c.push_back(loop(2, 4));
    c.push_back(ret(1));
    c.push_back(loop(2, 2));
    c.push_back(ret(2));
    c.push_back(ret(3));
    c.push_back(ret(0xe0));
    programs.push_back(p);
  }

  // Three levels ending on one entry
  {
    Program p = make("loops_three_levels");
    auto& c = p.commands;
    c.push_back(seta(0, 0));
    c.push_back(loop(2, 6));
    c.push_back(ret(1));
    c.push_back(loop(2, 4));
    c.push_back(ret(2));
    c.push_back(loop(3, 2));
    c.push_back(adda(0, 1));
    c.push_back(adda(0, 2));
    c.push_back(geta(0));
    c.push_back(ret(0xe0));
    programs.push_back(p);
  }

  // Counts 0, 1 and 65,535, and skipped bodies inside and at the end of a body
  {
    Program p = make("loop_counts");
    auto& c = p.commands;
    c.push_back(seta(0, 0));
    c.push_back(loop(0, 2));
    c.push_back(ret(1));
    c.push_back(ret(2));
    c.push_back(loop(1, 1));
    c.push_back(ret(3));
    c.push_back(loop(65535, 1));
    c.push_back(adda(0, 1));
    c.push_back(geta(0));
    c.push_back(loop(0, 3));
    c.push_back(ret(4));
    c.push_back(loop(2, 1));
    c.push_back(ret(5));
    c.push_back(loop(2, 4));
    c.push_back(ret(6));
    c.push_back(loop(0, 2));
    c.push_back(ret(7));
    c.push_back(ret(8));
    c.push_back(loop(1, 2));
    c.push_back(loop(1, 1));
    c.push_back(ret(9));
    programs.push_back(p);
  }

  // Bodies of exactly 64 entries, flat and with a nested body to the last entry
  {
    Program p = make("loop_body_64");
    auto& c = p.commands;
    c.push_back(seta(0, 0));
    c.push_back(loop(3, 64));
    for (int i = 0; i < 63; ++i) c.push_back(adda(0, 1));
    c.push_back(geta(0));
    c.push_back(loop(2, 64));
    c.push_back(loop(2, 63));
    for (int i = 0; i < 62; ++i) c.push_back(adda(0, 4));
    c.push_back(geta(0));
    programs.push_back(p);
  }

  // Circular buffers that wrap inside one group
  {
    Program p = make("circular_in_group");
    fill_words(p, 0x1000, 256, 5);
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(setab(1, 0x1100, 48));
    c.push_back(seta(1, 0x1100 + 40));
    c.push_back(vld(1, 1, kUnitStride, true, true, 44));
    c.push_back(vld(2, 1, kStrided, true, true, -48, -4));
    c.push_back(setab(3, 0x1180, 96));
    c.push_back(seta(3, 0x1180 + 92));
    c.push_back(vld(3, 3, kStrided, true, true, 96, 12));
    c.push_back(setab(2, 0x1200, 32));
    c.push_back(seta(2, 0x1200 + 28));
    c.push_back(setvl(8));
    c.push_back(vst(1, 2, kUnitStride, true, true, -32));
    c.push_back(setab(4, 0x1240, 40));
    c.push_back(seta(4, 0x1240 + 36));
    c.push_back(vst(3, 4, kStrided, true, false, 0, -4));
    c.push_back(geta(1));
    c.push_back(geta(2));
    c.push_back(geta(3));
    c.push_back(setvl(64));
    c.push_back(seta(5, 0x1400));
    c.push_back(vst(2, 5));
    c.push_back(seta(5, 0x1500));
    c.push_back(vst(3, 5));
    programs.push_back(p);
  }

  // Post-modify as seen by the next instruction and at commit
  {
    Program p = make("postmod_commit");
    fill_words(p, 0x2000, 256, 6);
    auto& c = p.commands;
    c.push_back(setvl(16));
    c.push_back(setab(3, 0x2000, 256));
    c.push_back(seta(3, 0x2000, true, 8));
    c.push_back(geta(3, true, 16));
    c.push_back(adda(3, -0x18));
    c.push_back(seta(3, 0x20f0, true, 0x20, true));
    c.push_back(geta(3, true, -0x20, true));
    c.push_back(vld(4, 3, kUnitStride, false, true, 4));
    c.push_back(vst(4, 3, kUnitStride, false, true, -4));
    c.push_back(geta(3));
    c.push_back(adda(3, 0x100, true));
    c.push_back(geta(3));
    c.push_back(adda(3, -0x100, true));
    c.push_back(geta(3));
    c.push_back(seta(6, 0xfffffffc, true, 8));
    c.push_back(geta(6));
    programs.push_back(p);
  }

  // Every rounding and saturation choice in both formats, results stored in order
  for (int q15 = 0; q15 < 2; ++q15) {
    Program p = make(q15 ? "rounding_q15" : "rounding_q31");
    set_register(p, 1, q15 ? q15_edges() : q31_edges());
    set_register(p, 9, random_values(9));
    const uint32_t half = q15 ? pair(0x4000, 0x4000) : 0x40000000u;
    const uint32_t minus_one = q15 ? pair(0x8000, 0x8000) : 0x80000000u;
    const uint32_t eighth = q15 ? pair(0x1000, 0x1000) : 0x10000000u;
    const uint32_t shift3 = q15 ? pair(3, 3) : 3u;
    const uint32_t shift4 = q15 ? pair(4, 4) : 4u;
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(seta(1, 0x8000));
    for (int rnd = 0; rnd < 4; ++rnd) {
      for (int sat = 0; sat < 2; ++sat) {
        MacOptions o;
        o.rnd = rnd;
        o.sat = sat;
        o.q15 = q15;
        auto store = [&] { c.push_back(vst(8, 1, kUnitStride, false, true, 256)); };
        c.push_back(vmul(8, 1, 0, kSrcScalar, half, o));
        store();
        c.push_back(vmul(8, 1, 0, kSrcScalar, minus_one, o));
        store();
        c.push_back(vmacs(0, 1, 0, 1, kSrcScalar, eighth, o));
        c.push_back(vrdacc(8, 1, o));
        store();
        MacOptions shifted = o;
        shifted.shift = 1;
        c.push_back(vrdacc(8, 1, shifted));
        store();
        c.push_back(valu(kVshr, 8, 1, 0, kSrcScalar, shift3, o));
        store();
        c.push_back(valu(kVshl, 8, 1, 0, kSrcScalar, shift4, o));
        store();
        c.push_back(valu(kVadd, 8, 1, 1, kSrcVector, 0, o));
        store();
        c.push_back(valu(kVsub, 8, 9, 1, kSrcVector, 0, o));
        store();
        c.push_back(vabs(8, 1, o));
        store();
        MacOptions wb = o;
        wb.wb = true;
        c.push_back(vmacr(8, 1, 0, 9, 2, kSrcScalar, half, wb));
        store();
        c.push_back(vmul(8, 1, 9, kSrcVector, 0, o));
        store();

        // Same through the mode register
        MacOptions from_mode;
        from_mode.q15 = q15;
        c.push_back(setmode(mode_bits(rnd, sat)));
        c.push_back(vmul(8, 1, 0, kSrcScalar, half, from_mode));
        store();
        c.push_back(vrdacc(8, 1, from_mode));
        store();
      }
    }
    c.push_back(setmode(mode_bits(kHalfEven, true)));
    programs.push_back(p);
  }

  // Every fixed-point function, each operand source, accumulator overlap and a short VL
  for (int q15 = 0; q15 < 2; ++q15) {
    Program p = make(q15 ? "mac_functions_q15" : "mac_functions_q31");
    set_register(p, 1, q15 ? q15_edges() : q31_edges());
    set_register(p, 2, random_values(2));
    set_register(p, 3, random_values(3));
    set_register(p, 4, random_values(4));
    set_register(p, 5, random_values(5));
    set_register(p, 6, random_values(6));
    set_register(p, 7, random_values(7));
    MacOptions o;
    o.q15 = q15;
    o.ar = 4;
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(seta(1, 0x9000));
    c.push_back(seta(4, 0x54));
    auto store = [&](uint32_t reg) {
      c.push_back(vst(reg, 1, kUnitStride, false, true, 256));
    };
    const uint32_t functions[] = {kVmul, kVadd, kVsub, kVshl, kVshr, kVseq, kVslt, kVsle,
                                  kVmin, kVmax, kVand, kVor,  kVxor};
    for (uint32_t func : functions) {
      for (uint32_t src = 0; src < 3; ++src) {
        c.push_back(mac(func, 8, 1, 2, 0, 0, src, 0x00030007, o));
        store(8);
      }
      c.push_back(mac(func, 8, 1, 1, 0, 0, kSrcVector, 0, o));
      store(8);
    }
    c.push_back(vabs(8, 2, o));
    store(8);

    // Accumulating forms, with and without write-back
    MacOptions wb = o;
    wb.wb = true;
    c.push_back(vmacs(0, 1, 2, 0, kSrcVector, 0, o));
    c.push_back(vmac(9, 3, 0, 0, kSrcScalar, 0x7fff7fff, wb));
    store(9);
    c.push_back(vmsu(9, 4, 5, 0, kSrcElement, 0, wb));
    store(9);
    c.push_back(vmac(9, 4, 5, 0, kSrcVector, 0, o));
    c.push_back(vrdacc(10, 0, o));
    store(10);
    c.push_back(vmacr(9, 5, 6, 7, 3, kSrcVector, 0, wb));
    store(9);
    c.push_back(vmsur(9, 5, 6, 7, 3, kSrcElement, 0, wb));
    store(9);
    c.push_back(vmsu(11, 2, 3, 3, kSrcVector, 0, o));
    c.push_back(vrdacc(11, 3, o));
    store(11);

    // Accumulator vectors overlap at VL 64 and are apart at VL 8
    c.push_back(vmacs(0, 2, 3, 4, kSrcVector, 0, o));
    c.push_back(vmac(0, 4, 5, 5, kSrcVector, 0, o));
    c.push_back(vrdacc(12, 4, o));
    store(12);
    c.push_back(setvl(8));
    for (uint32_t acc = 0; acc < 8; ++acc) {
      c.push_back(vmacs(0, 6, 7, acc, kSrcScalar, 0x12345 * (acc + 1), o));
    }
    c.push_back(setvl(64));
    c.push_back(vrdacc(13, 0, o));
    store(13);
    c.push_back(vrdacc(13, 5, o));
    store(13);

    // Short VL leaves the upper elements alone
    c.push_back(setvl(13));
    c.push_back(vmul(14, 1, 2, kSrcVector, 0, o));
    c.push_back(vmac(15, 2, 3, 6, kSrcScalar, 0x40004000, wb));
    c.push_back(setvl(64));
    store(14);
    store(15);

    // The element operand is read once, before VD is written
    c.push_back(seta(4, 0x40 + 20));
    c.push_back(vmul(5, 1, 4, kSrcElement, 0, o));
    store(5);
    for (uint32_t reg = 8; reg < 16; ++reg) p.vreg_init.push_back({reg, 63, 0x5a5a5a5a});
    programs.push_back(p);
  }

  // Load, MAC and store chained on the same registers
  for (uint32_t vl : {64u, 20u}) {
    Program p = make(vl == 64 ? "chain_load_mac" : "chain_load_mac_vl20");
    fill_words(p, 0x3000, 512, 8);
    set_register(p, 3, random_values(13));
    set_register(p, 5, random_values(15));
    MacOptions wb;
    wb.wb = true;
    auto& c = p.commands;
    c.push_back(setvl(vl));
    c.push_back(seta(0, 0x3000));
    c.push_back(seta(1, 0x3800));
    c.push_back(seta(2, 0x3c00));
    c.push_back(vld(1, 0, kUnitStride, false, true, 256));
    c.push_back(vmul(2, 1, 1, kSrcVector));
    c.push_back(vmacs(3, 2, 0, 2, kSrcScalar, 0x30000000, wb));
    c.push_back(vst(3, 1));
    c.push_back(vld(4, 1));
    c.push_back(valu(kVadd, 5, 4, 1, kSrcVector));
    c.push_back(vst(5, 2));
    c.push_back(vld(1, 0, kUnitStride, false, true, 256));
    c.push_back(vmac(6, 1, 1, 2, kSrcVector, 0, wb));
    c.push_back(vld(6, 0));
    c.push_back(vst(6, 2, kUnitStride, false, true, 256));
    c.push_back(vmul(6, 6, 3, kSrcVector));
    c.push_back(vst(6, 2));
    programs.push_back(p);
  }

  // Two loops in a row, then one kernel pushed twice
  {
    Program p = make("loops_in_row_kernel_twice");
    fill_words(p, 0x4000, 1024, 10);
    auto& c = p.commands;
    c.push_back(seta(0, 0));
    c.push_back(loop(3, 4));
    c.push_back(ret(1));
    c.push_back(adda(0, 4));
    c.push_back(adda(0, 1));
    c.push_back(geta(0));
    c.push_back(loop(8, 4));
    c.push_back(adda(0, 8));
    c.push_back(adda(0, 2));
    c.push_back(ret(6));
    c.push_back(adda(0, 1));
    c.push_back(geta(0));

    c.push_back(setvl(64));
    c.push_back(seta(5, 0x4000));
    c.push_back(seta(6, 0x5000));
    for (int copy = 0; copy < 2; ++copy) {
      c.push_back(vmacs(0, 0, 0, 3, kSrcScalar, 0));
      c.push_back(loop(4, 2));
      c.push_back(vld(6, 5, kUnitStride, false, true, 256));
      c.push_back(vmac(0, 6, 0, 3, kSrcScalar, 0x20000000));
      c.push_back(vrdacc(7, 3));
      c.push_back(vst(7, 6, kUnitStride, false, true, 256));
      c.push_back(geta(5));
    }
    programs.push_back(p);
  }

  // Rejected commands keep their place and the body lengths around them
  {
    Program p = make("rejected_commands");
    auto& c = p.commands;
    c.push_back(loop(3, 3));
    c.push_back(ret(1));
    c.push_back(unit_word(6, 0));
    c.push_back(ret(2));

    c.push_back(setvl(0));
    c.push_back(setvl(65));
    c.push_back(setvl(0x80));

    // S0 above bit 6 is ignored, so this one is legal
    c.push_back(setvl(0x88));
    c.push_back(unit_word(7, 3));
    c.push_back(unit_word(kUnitCtrl, 10));
    c.push_back(unit_word(kUnitMac, 7));
    c.push_back(unit_word(kUnitMac, 21));
    c.push_back(unit_word(kUnitFma, 15));
    c.push_back(unit_word(kUnitRot, 11));
    c.push_back(unit_word(kUnitPerm, 12));
    c.push_back(unit_word(kUnitLsu, 2));
    c.push_back(mac(kVadd, 1, 1, 1, 0, 0, 3));
    {
      Fields f;
      f.unit = kUnitLsu;
      f.func = kVld;
      f.amode = 3;
      c.push_back(command(f));
      f.amode = kIndexed;
      f.circ = true;
      c.push_back(command(f));
    }

    // SRC 2 without a b operand or outside MAC and binary32, SRC 3 and AMODE 3 anywhere
    c.push_back(vabs(1, 1));
    c.back().instr |= uint64_t{kSrcElement} << 28;
    c.push_back(mac(kVrdacc, 1, 0, 0, 0, 0, kSrcElement));
    for (uint32_t unit : {kUnitCtrl, kUnitFma, kUnitRot, kUnitPerm, kUnitLsu}) {
      Fields f;
      f.unit = unit;
      f.func = unit == kUnitFma ? 11u : (unit == kUnitCtrl ? 0u : 1u);
      f.log2n = 4;
      f.src = kSrcElement;
      c.push_back(command(f));
      f.src = 3;
      f.func = 0;
      c.push_back(command(f));
      f.src = 0;
      f.amode = 3;
      c.push_back(command(f));
    }
    {
      Fields f;
      f.unit = kUnitMac;
      f.func = kVadd;
      f.amode = 3;
      c.push_back(command(f));
    }

    // VROTK twiddle size and VBFLY distance out of range
    for (uint32_t log2n : {0u, 13u, 15u}) {
      Fields f;
      f.unit = kUnitRot;
      f.log2n = log2n;
      c.push_back(command(f));
    }
    {
      Fields f;
      f.unit = kUnitPerm;
      f.func = 7;
      f.imm = 6;
      c.push_back(command(f));
    }
    c.push_back(ret(3));

    // Bad body lengths
    c.push_back(loop(2, 0));
    c.push_back(ret(4));
    c.push_back(loop(2, 65));
    c.push_back(ret(5));

    // A fourth level
    c.push_back(loop(1, 5));
    c.push_back(loop(2, 4));
    c.push_back(loop(2, 3));
    c.push_back(loop(2, 1));
    c.push_back(ret(6));
    c.push_back(ret(7));

    // Inner body past the outer one
    c.push_back(loop(2, 3));
    c.push_back(ret(8));
    c.push_back(loop(2, 3));
    c.push_back(ret(9));
    c.push_back(ret(10));
    c.push_back(ret(11));

    // Inner body past entry 63 of the outermost body
    c.push_back(loop(1, 64));
    for (int i = 0; i < 62; ++i) c.push_back(nop());
    c.push_back(loop(2, 5));
    c.push_back(ret(12));
    c.push_back(ret(13));

    // Rejected command inside a skipped body
    c.push_back(loop(0, 2));
    c.push_back(unit_word(6, 1));
    c.push_back(ret(14));
    c.push_back(ret(15));
    programs.push_back(p);
  }

  // Scalar results
  {
    Program p = make("geta_ret");
    auto& c = p.commands;
    c.push_back(ret(0));
    c.push_back(ret(0xffffffff));
    c.push_back(ret(0x80000000));
    for (uint32_t ar = 0; ar < kAregs; ++ar) {
      c.push_back(setab(ar, 0x100 * ar, 0x40));
      c.push_back(seta(ar, 0x100 * ar + 4 * ar));
    }
    for (uint32_t ar = 0; ar < kAregs; ++ar) c.push_back(geta(ar, true, 0x3c, true));
    for (uint32_t ar = 0; ar < kAregs; ++ar) c.push_back(geta(ar, true, -0x40, true));
    for (uint32_t ar = 0; ar < kAregs; ++ar) c.push_back(geta(ar));
    c.push_back(loop(4, 2));
    c.push_back(geta(7, true, 4, true));
    c.push_back(ret(0x5555aaaa));
    programs.push_back(p);
  }

  // Addressing modes with a short VL
  {
    Program p = make("lsu_modes");
    fill_words(p, 0x6000, 2048, 11);
    std::vector<uint32_t> offsets;
    for (int i = 0; i < kElems; ++i) {
      offsets.push_back(static_cast<uint32_t>(((i * 37) % 61 - 30) * 4));
    }
    set_register(p, 20, offsets);
    set_register(p, 21, random_values(21));
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(seta(0, 0x6800));
    c.push_back(vld(1, 0, kStrided, false, true, 512, 12));
    c.push_back(vld(2, 0, kStrided, false, false, 0, -8));
    c.push_back(vld(3, 0, kStrided, false, false, 0, 0));
    c.push_back(vld(4, 0, kIndexed, false, false, 0, 0, 20));
    c.push_back(setvl(13));
    c.push_back(vst(21, 0, kIndexed, false, true, -256, 0, 20));
    c.push_back(vst(1, 0, kStrided, false, false, 0, -20));
    c.push_back(vld(5, 0));
    c.push_back(vld(20, 0, kIndexed, false, false, 0, 0, 20));
    c.push_back(setvl(64));
    c.push_back(seta(1, 0x7000));
    for (uint32_t reg = 1; reg <= 5; ++reg) {
      c.push_back(vst(reg, 1, kUnitStride, false, true, 256));
    }
    c.push_back(vst(20, 1));
    c.push_back(geta(0));
    programs.push_back(p);
  }

  // Element operand with post-modify, wrapping across a register boundary and past v31
  {
    Program p = make("mac_element_postmod");
    set_register(p, 1, q31_edges());
    set_register(p, 2, random_values(22));
    set_register(p, 31, random_values(31));
    set_register(p, 0, random_values(40));
    set_register(p, 30, random_values(30));
    auto stepped = [](uint32_t ar, int32_t step, bool circ) {
      MacOptions o;
      o.ar = ar;
      o.postmod = true;
      o.circ = circ;
      o.step = step;
      return o;
    };
    MacOptions wb = stepped(4, 5, true);
    wb.wb = true;
    auto& c = p.commands;
    c.push_back(setvl(16));
    c.push_back(setab(4, 0x70, 0x30));
    c.push_back(seta(4, 0x9c));
    c.push_back(vmacs(20, 1, 30, 0, kSrcElement, 0, wb));
    c.push_back(vmac(21, 1, 30, 0, kSrcElement, 0, wb));
    c.push_back(vmul(22, 1, 30, kSrcElement, 0, stepped(4, -0x30, true)));
    c.push_back(vmul(23, 1, 30, kSrcElement, 0, stepped(4, -7, true)));
    c.push_back(valu(kVadd, 24, 1, 30, kSrcElement, 0, stepped(4, 0x30, true)));

    // POSTMOD is ignored for SRC 0 and SRC 1
    c.push_back(vmul(25, 1, 2, kSrcVector, 0, stepped(4, 0x100, false)));
    c.push_back(valu(kVadd, 26, 1, 0, kSrcScalar, 0x1234, stepped(4, 0x100, false)));
    c.push_back(geta(4));

    // Linear post-modify, and an element index above VL
    c.push_back(seta(5, 0x3e));
    c.push_back(vmul(27, 1, 30, kSrcElement, 0, stepped(5, 0x40, false)));
    c.push_back(geta(5));

    // Walking the buffer from a loop. The MAC writes back into v0, where some of its later
    // element operands come from.
    MacOptions walk = stepped(4, 0x14, true);
    walk.wb = true;
    c.push_back(vmacs(0, 0, 0, 1, kSrcScalar, 0));
    c.push_back(loop(10, 1));
    c.push_back(vmac(0, 1, 30, 1, kSrcElement, 0, walk));
    c.push_back(vrdacc(28, 1));
    c.push_back(geta(4));

    c.push_back(seta(6, 0xa000));
    for (uint32_t reg = 20; reg <= 28; ++reg) {
      c.push_back(vst(reg, 6, kUnitStride, false, true, 64));
    }
    c.push_back(vst(0, 6));
    programs.push_back(p);
  }

  // A rejected command inside a body keeps its place on every iteration
  {
    Program p = make("loop_rejected_in_body");
    auto& c = p.commands;
    c.push_back(seta(0, 0));
    c.push_back(loop(5, 3));
    c.push_back(adda(0, 4));
    c.push_back(vabs(1, 1));
    c.back().instr |= uint64_t{kSrcElement} << 28;
    c.push_back(geta(0));
    c.push_back(ret(0xd));
    programs.push_back(p);
  }

  // One kernel pushed twice, the second LOOP right after the entry that ends both levels
  {
    Program p = make("kernel_twice");
    fill_words(p, 0xb000, 512, 12);
    set_register(p, 12, random_values(12));
    MacOptions tap;
    tap.ar = 4;
    tap.postmod = true;
    tap.circ = true;
    tap.step = 4;
    tap.wb = true;
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(setab(4, 0x80, 0x40));
    c.push_back(seta(4, 0x80));
    c.push_back(seta(5, 0xb000));
    c.push_back(seta(6, 0xc000));
    for (int copy = 0; copy < 2; ++copy) {
      c.push_back(loop(3, 5));
      c.push_back(vld(6, 5, kUnitStride, false, true, 256));
      c.push_back(vmacs(0, 6, 0, 3, kSrcScalar, 0x20000000));
      c.push_back(loop(2, 2));
      c.push_back(vmac(7, 6, 10, 3, kSrcElement, 0, tap));
      c.push_back(vst(7, 6, kUnitStride, false, true, 256));
    }
    c.push_back(geta(4));
    c.push_back(geta(5));
    c.push_back(geta(6));
    programs.push_back(p);
  }

  // SETVL right behind a long MAC, then a short MAC on the same registers and accumulators
  {
    Program p = make("setvl_in_flight");
    fill_words(p, 0xd000, 64, 13);
    set_register(p, 1, random_values(41));
    set_register(p, 2, random_values(42));
    set_register(p, 4, random_values(44));
    set_register(p, 9, random_values(49));
    MacOptions wb;
    wb.wb = true;
    auto& c = p.commands;
    c.push_back(setvl(64));
    c.push_back(vmacs(3, 1, 2, 0, kSrcVector, 0, wb));
    c.push_back(setvl(8));
    c.push_back(vmac(3, 3, 1, 0, kSrcVector, 0, wb));
    c.push_back(vmac(4, 1, 0, 1, kSrcScalar, 0x40000000, wb));

    // A long load, then a short store of the same register
    c.push_back(setvl(64));
    c.push_back(seta(0, 0xd000));
    c.push_back(vld(9, 0));
    c.push_back(setvl(8));
    c.push_back(seta(1, 0xd200));
    c.push_back(vst(9, 1));

    c.push_back(setvl(64));
    c.push_back(vrdacc(5, 0));
    c.push_back(seta(2, 0xd400));
    for (uint32_t reg = 3; reg <= 5; ++reg) {
      c.push_back(vst(reg, 2, kUnitStride, false, true, 256));
    }
    programs.push_back(p);
  }

  // Elements of one store that land on one word, the higher element wins
  {
    Program p = make("store_same_word");
    fill_words(p, 0xe000, 1024, 14);
    set_register(p, 1, random_values(51));
    set_register(p, 2, random_values(52));
    std::vector<uint32_t> offsets;
    for (uint32_t i = 0; i < kElems; ++i) offsets.push_back(4 * ((i * 5) % 7));
    set_register(p, 20, offsets);
    auto& c = p.commands;
    c.push_back(setvl(16));
    c.push_back(seta(0, 0xe000));
    c.push_back(vst(1, 0, kStrided, false, false, 0, 0));
    c.push_back(vld(2, 0, kStrided, false, false, 0, 0));
    c.push_back(setab(1, 0xe100, 32));
    c.push_back(seta(1, 0xe110));
    c.push_back(vst(1, 1, kUnitStride, true));
    c.push_back(setab(1, 0xe180, 32));
    c.push_back(seta(1, 0xe184));
    c.push_back(vst(1, 1, kStrided, true, false, 0, -4));
    c.push_back(seta(2, 0xe200));
    c.push_back(vst(1, 2, kIndexed, false, false, 0, 0, 20));
    c.push_back(setvl(64));
    c.push_back(seta(3, 0xe300));
    c.push_back(vst(1, 3, kStrided, false, false, 0, 0));
    c.push_back(setab(4, 0xe400, 32));
    c.push_back(seta(4, 0xe41c));
    c.push_back(vst(1, 4, kUnitStride, true));
    c.push_back(vld(3, 4, kUnitStride, true));
    c.push_back(seta(5, 0xe800));
    c.push_back(vst(2, 5, kUnitStride, false, true, 256));
    c.push_back(vst(3, 5));
    programs.push_back(p);
  }

  programs.push_back(readout_shift(false));
  programs.push_back(readout_shift(true));
  programs.push_back(readout_shift_rejected());
  return programs;
}

}  // namespace nvp
