// Top-level cases of load and store group rates and of loads held behind waiting stores
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_regs.h"
#include "top_cases.h"

using namespace nvp;

namespace {

constexpr uint32_t kTcmBanks = 16;
constexpr uint32_t kGroups = kElems / kLanes;
constexpr uint32_t kStreamBase = 0x08000;
constexpr uint32_t kBufferLimit = 0x10000;   // largest circular buffer of a strided stream
constexpr uint32_t kIndexWords = 4096;       // random offsets are drawn from these words
constexpr uint32_t kIndexRegs = 8;
constexpr uint32_t kFirstIndexReg = 18;
constexpr uint32_t kDataRegs = 16;

// Strided streams are counted over 192 groups and indexed ones over 512, from the 65th group
constexpr uint32_t kStridedInstructions = 40;
constexpr uint32_t kIndexedInstructions = 80;
constexpr uint64_t kSetupCommits = 3;
constexpr uint64_t kFirstSnapshot = 8;

// A group with all eight words in one bank waits for the bank to empty
constexpr double kOneBankCycles = 12.0;
constexpr double kSpanTolerance = 4.0;
constexpr double kIndexedTolerance = 0.03;
constexpr double kNoCeiling = 1e12;

struct Stream {
  std::string name;
  bool store = false;
  uint32_t stride_words = 0;  // 0 for random indices
  uint32_t seed = 0;
  uint32_t banks = 0;         // random indices crowd into banks 0 to banks-1, 0 for all banks
};

uint32_t buffer_bytes(uint32_t stride_words) {
  const uint32_t block = 256 * stride_words;
  return block * std::clamp(kBufferLimit / block, 1u, 8u);
}

// Byte offsets from X of every element of the index registers, distinct within a register
std::vector<std::vector<uint32_t>> index_offsets(uint32_t seed, uint32_t banks) {
  std::vector<uint32_t> words;
  for (uint32_t word = 0; word < kIndexWords; ++word) {
    if (banks == 0 || word % kTcmBanks < banks) words.push_back(word);
  }
  std::mt19937 random(seed);
  std::vector<std::vector<uint32_t>> offsets;
  for (uint32_t reg = 0; reg < kIndexRegs; ++reg) {
    std::shuffle(words.begin(), words.end(), random);
    std::vector<uint32_t> bytes;
    for (uint32_t elem = 0; elem < kElems; ++elem) bytes.push_back(4 * words[elem]);
    offsets.push_back(bytes);
  }
  return offsets;
}

// Word addresses of every group of the stream's distinct instructions
std::vector<std::vector<uint32_t>> stream_groups(const Stream& stream) {
  std::vector<std::vector<uint32_t>> groups;
  if (stream.stride_words == 0) {
    for (const auto& offsets : index_offsets(stream.seed, stream.banks)) {
      for (uint32_t group = 0; group < kGroups; ++group) {
        std::vector<uint32_t> words;
        for (uint32_t lane = 0; lane < kLanes; ++lane) {
          words.push_back((kStreamBase + offsets[group * kLanes + lane]) / 4);
        }
        groups.push_back(words);
      }
    }
    return groups;
  }

  const uint32_t length = buffer_bytes(stream.stride_words);
  const uint32_t step = 256 * stream.stride_words;
  for (uint32_t start = 0; start < length; start += step) {
    for (uint32_t group = 0; group < kGroups; ++group) {
      std::vector<uint32_t> words;
      for (uint32_t lane = 0; lane < kLanes; ++lane) {
        const uint32_t elem = group * kLanes + lane;
        words.push_back((kStreamBase + (start + 4 * stream.stride_words * elem) % length) / 4);
      }
      groups.push_back(words);
    }
  }
  return groups;
}

uint32_t busiest_bank(const std::vector<uint32_t>& words) {
  uint32_t count[kTcmBanks] = {};
  for (uint32_t word : words) count[word % kTcmBanks]++;
  return *std::max_element(count, count + kTcmBanks);
}

// Cycles per group of a strided stream: max(k, 4W/3, 1), or 12 when a group fills one bank
double strided_figure(const std::vector<std::vector<uint32_t>>& groups) {
  uint32_t k = 0;
  double bank_words[kTcmBanks] = {};
  for (const auto& words : groups) {
    k = std::max(k, busiest_bank(words));
    for (uint32_t word : words) bank_words[word % kTcmBanks] += 1.0;
  }
  if (k == kLanes) return kOneBankCycles;
  const double w = *std::max_element(bank_words, bank_words + kTcmBanks) / groups.size();
  return std::max({double(k), 4.0 * w / 3.0, 1.0});
}

double mean_busiest(const std::vector<std::vector<uint32_t>>& groups) {
  double sum = 0.0;
  for (const auto& words : groups) sum += busiest_bank(words);
  return sum / groups.size();
}

// Least cycles per group of crowded indices: the mean k, and 4/3 cycles per word of the busiest
// bank over the stream
double crowded_floor(const std::vector<std::vector<uint32_t>>& groups) {
  double bank_words[kTcmBanks] = {};
  for (const auto& words : groups) {
    for (uint32_t word : words) bank_words[word % kTcmBanks] += 1.0;
  }
  const double w = *std::max_element(bank_words, bank_words + kTcmBanks) / groups.size();
  return std::max(mean_busiest(groups), 4.0 * w / 3.0);
}

uint32_t instructions(const Stream& stream) {
  return stream.stride_words == 0 ? kIndexedInstructions : kStridedInstructions;
}

Program stream_program(const Stream& stream) {
  Program p;
  p.name = "lsu_rates_" + stream.name;
  std::mt19937 random(500 + stream.stride_words + stream.seed + (stream.store ? 1000 : 0));
  std::vector<uint32_t> touched;
  for (const auto& words : stream_groups(stream)) {
    touched.insert(touched.end(), words.begin(), words.end());
  }
  std::sort(touched.begin(), touched.end());
  touched.erase(std::unique(touched.begin(), touched.end()), touched.end());
  for (uint32_t word : touched) p.tcm_init.push_back({word, static_cast<uint32_t>(random())});
  for (uint32_t reg = 1; reg <= kDataRegs; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      p.vreg_init.push_back({reg, elem, static_cast<uint32_t>(random())});
    }
  }

  auto& c = p.commands;
  c.push_back(setvl(64));
  if (stream.stride_words == 0) {
    const auto offsets = index_offsets(stream.seed, stream.banks);
    for (uint32_t reg = 0; reg < kIndexRegs; ++reg) {
      for (uint32_t elem = 0; elem < kElems; ++elem) {
        p.vreg_init.push_back({kFirstIndexReg + reg, elem, offsets[reg][elem]});
      }
    }
    c.push_back(seta(1, kStreamBase));
    c.push_back(nop());
  } else {
    c.push_back(setab(1, kStreamBase, buffer_bytes(stream.stride_words)));
    c.push_back(seta(1, kStreamBase));
  }

  // Sixteen data registers in turn, so that no load waits for the write of an earlier one. The
  // index register of each instruction sits one register bank after its data register, because
  // two operands in one bank would cost the store a second read cycle per group.
  for (uint32_t index = 0; index < instructions(stream); ++index) {
    const uint32_t reg = 1 + index % kDataRegs;
    const uint32_t func = stream.store ? kVst : kVld;
    if (stream.stride_words == 0) {
      const uint32_t index_reg = kFirstIndexReg + index % kIndexRegs;
      c.push_back(memory(func, reg, 1, kIndexed, false, false, 0, 0, index_reg));
    } else {
      const int32_t stride = static_cast<int32_t>(4 * stream.stride_words);
      c.push_back(memory(func, reg, 1, kStrided, true, true, 64 * stride, stride, 0));
    }
  }
  if (!stream.store) {
    c.push_back(seta(2, 0x1C000));
    for (uint32_t reg = 1; reg <= kDataRegs; ++reg) {
      c.push_back(vst(reg, 2, kUnitStride, false, true, 256));
    }
  }
  return p;
}

// Rate lines carry the case name, so that the table rows can be told apart in the results file
void note_rate(TopBench& bench, const Options& options, const std::string& line) {
  note(bench, options, options.test + " " + line);
}

struct Snapshot {
  uint64_t cycles = 0;
  uint64_t groups = 0;
};

// COUNT0 and a group counter read under FREEZE. Both stop together, so the window between two
// snapshots is the unbroken run of counted cycles from one unfreeze to the next freeze.
Snapshot snapshot(TopBench& bench, uint32_t counter) {
  Snapshot shot;
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_FREEZE);
  shot.cycles = bench.apb_read(NVP_REG_COUNT(NVP_COUNT_CYCLES));
  shot.groups = bench.apb_read(NVP_REG_COUNT(counter));
  bench.apb_write(NVP_REG_COUNT_CTRL, 0);
  return shot;
}

struct Row {
  std::string name;
  uint64_t groups = 0;
  uint64_t cycles = 0;
  double figure = 0.0;  // cycles per group
  double low = 0.0;     // window bounds in cycles
  double high = 0.0;
  bool met = false;
};

bool measure(TopBench& bench, const Stream& stream, Row& row) {
  const uint32_t counter = stream.store ? NVP_COUNT_STORE : NVP_COUNT_LOAD;
  const uint64_t last_snapshot = instructions(stream) - kFirstSnapshot;

  start(bench);
  bench.load(stream_program(stream), Traffic{});
  bool passed = bench.run_to_commit(kSetupCommits + kFirstSnapshot);
  const Snapshot first = snapshot(bench, counter);
  passed = bench.run_to_commit(kSetupCommits + last_snapshot) && passed;
  const Snapshot second = snapshot(bench, counter);
  passed = bench.run(kCycleBound) && passed;

  row.name = stream.name;
  row.groups = second.groups - first.groups;
  row.cycles = second.cycles - first.cycles;
  const auto groups = stream_groups(stream);
  const double g = double(row.groups);
  if (stream.banks > 0) {
    // Crowded indices have a floor only
    row.figure = crowded_floor(groups);
    row.low = g * row.figure - 2.0 * kLanes;
    row.high = kNoCeiling;
  } else if (stream.stride_words == 0) {
    // Each group costs its own k to within 3 percent. The window may cut a group at either end,
    // so eight cycles, the most one group can cost, are allowed at each.
    row.figure = mean_busiest(groups);
    row.low = g * row.figure * (1.0 - kIndexedTolerance) - 2.0 * kLanes;
    row.high = g * row.figure * (1.0 + kIndexedTolerance) + 2.0 * kLanes;
  } else {
    // The specification times the span from the first to the last group taken. The window
    // also holds part of the gap before the first and after the last.
    row.figure = strided_figure(groups);
    row.low = (g - 1.0) * row.figure - kSpanTolerance;
    row.high = (g + 1.0) * row.figure + kSpanTolerance;
  }
  row.met = row.groups > 0 && row.cycles >= row.low && row.cycles <= row.high;
  if (row.groups == 0) {
    bench.fail(stream.name + ": no group counted between the snapshots");
  } else if (row.cycles > row.high) {
    bench.fail(stream.name + ": " + std::to_string(row.cycles) + " cycles for " +
               std::to_string(row.groups) + " groups, slower than the specified rate");
  } else if (row.cycles < row.low) {
    bench.fail(stream.name + ": " + std::to_string(row.cycles) + " cycles for " +
               std::to_string(row.groups) + " groups, faster than the specified rate");
  }
  return passed;
}

std::vector<Stream> rate_streams() {
  std::vector<Stream> streams;
  for (bool store : {false, true}) {
    const std::string kind = store ? "store" : "load";
    for (uint32_t stride : {1u, 2u, 3u, 4u, 8u, 16u, 64u}) {
      streams.push_back(Stream{kind + "_stride_" + std::to_string(stride), store, stride, 0, 0});
    }
    for (uint32_t seed : {1u, 2u}) {
      const uint32_t drawn = seed + (store ? 10 : 0);
      streams.push_back(Stream{kind + "_indexed_" + std::to_string(seed), store, 0, drawn, 0});
    }
    streams.push_back(Stream{kind + "_crowded", store, 0, store ? 23u : 3u, 4});
  }
  return streams;
}

bool lsu_rates(TopBench& bench, const Options& options) {
  bool passed = true;
  std::vector<Row> rows;
  for (const Stream& stream : rate_streams()) {
    Row row;
    passed = measure(bench, stream, row) && passed;
    rows.push_back(row);
  }

  note_rate(bench, options,
       "stream              groups  cycles  per group  specified  window allowed   result");
  for (const Row& row : rows) {
    char allowed[40];
    if (row.high < kNoCeiling) {
      std::snprintf(allowed, sizeof allowed, "%6.0f to %6.0f", row.low, row.high);
    } else {
      std::snprintf(allowed, sizeof allowed, "%6.0f or more", row.low);
    }
    char line[200];
    std::snprintf(line, sizeof line, "%-18s  %6llu  %6llu  %9.3f  %9.3f  %-16s  %s",
                  row.name.c_str(), static_cast<unsigned long long>(row.groups),
                  static_cast<unsigned long long>(row.cycles),
                  row.groups ? double(row.cycles) / double(row.groups) : 0.0, row.figure, allowed,
                  row.met ? "met" : "MISSED");
    note_rate(bench, options, line);
  }
  return passed && bench.failures() == 0;
}

// Loads behind waiting stores

constexpr uint32_t kFillerBase = 0x10000;
constexpr uint32_t kHoldStoreBase = 0x04000;
constexpr uint32_t kApartBase = 0x06000;
constexpr uint32_t kHoldLoads = 4;
constexpr uint32_t kFillerGroups = 3;
constexpr uint32_t kStoreOffsetReg = 30;
constexpr uint32_t kLoadOffsetReg = 29;
constexpr uint32_t kSharedOffsetReg = 28;
constexpr double kHoldTolerance = 6.0;

// The indexed store puts lane l at word 144 l, so all eight words are in bank 0 and its range
// runs over 1,009 words
uint32_t hold_store_offset(uint32_t lane) { return 4 * 144 * lane; }

// Lane l of load group g reads word 1 + l + 16 (8g + l), in bank 1 + l. Every group's range
// lies inside the store's and no word is shared with it.
uint32_t hold_load_offset(uint32_t elem) { return 4 * (1 + elem % kLanes + 16 * elem); }

enum class Hold { kLoadsAlone, kFillersOnly, kApart, kInside, kShared };
constexpr int kHolds = 5;

const char* hold_name(Hold hold) {
  switch (hold) {
    case Hold::kLoadsAlone: return "loads_alone";
    case Hold::kFillersOnly: return "fillers_only";
    case Hold::kApart: return "apart";
    case Hold::kInside: return "inside";
    case Hold::kShared: return "shared";
  }
  return "";
}

// Three strided groups of eight words into bank 0 go first, and the indexed store of one group
// waits behind them in the store buffer, which then holds four groups. The loads use banks 1
// to 8 only. The shared variant reads the store's word 0 in place of word 1 in lane 0 of its
// first group, so it really overlaps. With fillers only, a fourth strided group takes the
// indexed store's place, so bank 0 sees the same words but no store range comes near the loads.
Program hold_program(Hold hold) {
  Program p;
  p.name = std::string("lsu_store_hold_") + hold_name(hold);
  std::mt19937 random(600);
  for (uint32_t base : {kHoldStoreBase, kApartBase}) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      p.tcm_init.push_back({(base + hold_load_offset(elem)) / 4, static_cast<uint32_t>(random())});
    }
  }
  for (uint32_t reg : {5u, 6u}) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      p.vreg_init.push_back({reg, elem, static_cast<uint32_t>(random())});
    }
  }
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    p.vreg_init.push_back({kStoreOffsetReg, elem, hold_store_offset(elem % kLanes)});
    p.vreg_init.push_back({kLoadOffsetReg, elem, hold_load_offset(elem)});
    const uint32_t shared = elem == 0 ? hold_store_offset(0) : hold_load_offset(elem);
    p.vreg_init.push_back({kSharedOffsetReg, elem, shared});
  }

  const bool near = hold == Hold::kInside || hold == Hold::kShared;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, kFillerBase));
  c.push_back(seta(2, kHoldStoreBase));
  c.push_back(seta(3, near ? kHoldStoreBase : kApartBase));
  if (hold == Hold::kFillersOnly) {
    c.push_back(setvl(8 * (kFillerGroups + 1)));
    c.push_back(vst(5, 1, kStrided, false, false, 0, 64));
    c.push_back(nop());
    c.push_back(nop());
    c.push_back(setvl(64));
  } else if (hold != Hold::kLoadsAlone) {
    c.push_back(setvl(8 * kFillerGroups));
    c.push_back(vst(5, 1, kStrided, false, false, 0, 64));
    c.push_back(setvl(8));
    c.push_back(vst(6, 2, kIndexed, false, false, 0, 0, kStoreOffsetReg));
    c.push_back(setvl(64));
  }
  const uint32_t offsets = hold == Hold::kShared ? kSharedOffsetReg : kLoadOffsetReg;
  for (uint32_t load = 0; load < kHoldLoads; ++load) {
    c.push_back(vld(8 + load, 3, kIndexed, false, false, 0, 0, offsets));
  }
  return p;
}

struct HoldTimes {
  uint64_t stores_taken = 0;  // cycles from CLEAR, 0 without stores
  uint64_t loads_taken = 0;
  uint64_t idle = 0;
};

// Polls COUNT7 until every store group is taken and COUNT6 until every load group is, from the
// CLEAR before the first command. A time is late by at most one read.
bool hold_times(TopBench& bench, Hold hold, HoldTimes& times) {
  start(bench);
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_CLEAR);
  const uint64_t clear = bench.cycle();
  bench.load(hold_program(hold), Traffic{});
  const uint32_t store_groups = hold == Hold::kLoadsAlone ? 0 : kFillerGroups + 1;
  const uint64_t limit = bench.cycle() + 5000;
  while (bench.cycle() < limit && times.loads_taken == 0) {
    if (store_groups > 0 && times.stores_taken == 0 &&
        bench.apb_read(NVP_REG_COUNT(NVP_COUNT_STORE)) >= store_groups) {
      times.stores_taken = bench.cycle() - clear;
    }
    if (bench.apb_read(NVP_REG_COUNT(NVP_COUNT_LOAD)) >= kHoldLoads * kGroups) {
      times.loads_taken = bench.cycle() - clear;
    }
  }
  if (times.loads_taken == 0) {
    bench.fail(std::string(hold_name(hold)) + ": the loads were not all taken");
  }

  bool passed = bench.run_to_commit(bench.expected_commits());
  bench.wait_status(NVP_STATUS_IDLE, NVP_STATUS_IDLE, 2000, "after the loads");
  times.idle = bench.cycle() - clear;
  return bench.run(kCycleBound) && passed;
}

bool lsu_store_hold(TopBench& bench, const Options& options) {
  const Hold holds[kHolds] = {Hold::kLoadsAlone, Hold::kFillersOnly, Hold::kApart, Hold::kInside,
                              Hold::kShared};
  HoldTimes times[kHolds];
  bool passed = true;
  for (int index = 0; index < kHolds; ++index) {
    passed = hold_times(bench, holds[index], times[index]) && passed;
  }
  const double fillers = double(times[1].loads_taken);
  const double apart = double(times[2].loads_taken) - fillers;
  const double inside = double(times[3].loads_taken) - fillers;
  const double shared = double(times[4].loads_taken) - fillers;

  note_rate(bench, options, "stores ahead of the loads              stores taken  loads taken  idle");
  const char* labels[kHolds] = {"none", "four strided groups in bank 0",
                                "indexed store, loads apart",
                                "indexed store, loads inside", "indexed store, one word shared"};
  for (int index = 0; index < kHolds; ++index) {
    char line[160];
    std::snprintf(line, sizeof line, "%-36s  %12llu  %11llu  %4llu", labels[index],
                  static_cast<unsigned long long>(times[index].stores_taken),
                  static_cast<unsigned long long>(times[index].loads_taken),
                  static_cast<unsigned long long>(times[index].idle));
    note_rate(bench, options, line);
  }
  char line[320];
  std::snprintf(line, sizeof line,
                "hold on the last load group taken, against four strided groups: loads apart %.0f "
                "cycles (specified 0), loads inside the range %.0f and sharing a word %.0f "
                "(specified equal, both held), tolerance %.0f",
                apart, inside, shared, kHoldTolerance);
  note_rate(bench, options, line);

  if (std::fabs(apart) > kHoldTolerance) {
    bench.fail("loads apart from the store's range took " + std::to_string(apart) +
               " cycles more than behind strided stores alone");
  }
  if (std::fabs(inside - shared) > kHoldTolerance) {
    bench.fail("loads inside the range and loads sharing a word were held for different times");
  }
  if (shared <= kHoldTolerance) {
    bench.fail("loads sharing a word with a waiting store were not held");
  }
  return passed && bench.failures() == 0;
}

}  // namespace

void add_lsu_rate_cases(std::map<std::string, Case>& all) {
  all["lsu_rates"] = lsu_rates;
  all["lsu_store_hold"] = lsu_store_hold;
}
