// Random programs run in segments, with FLAGS read and cleared at the idle points between them
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_regs.h"
#include "top_cases.h"

namespace {

constexpr uint32_t kAllFlags = 0x1F;
constexpr uint32_t kShortestSegment = 10;
constexpr uint32_t kSegmentSpread = 31;

// Command counts after which no loop body is left open, so the unit can go idle there. Nested
// bodies lie inside the outermost one in a legal program, so only outermost LOOPs count.
std::vector<size_t> idle_points(const std::vector<nvp::Command>& commands) {
  std::vector<size_t> points;
  size_t body_end = 0;
  for (size_t index = 0; index < commands.size(); ++index) {
    const uint64_t word = commands[index].instr;
    const bool is_loop = (word >> 61) == nvp::kUnitCtrl && ((word >> 56) & 31) == nvp::kLoop;
    if (is_loop && index >= body_end) body_end = index + 1 + (word & 127);
    if (index + 1 >= body_end) points.push_back(index + 1);
  }
  return points;
}

nvp::Program segment(const nvp::Program& program, size_t first, size_t end, size_t number) {
  nvp::Program part;
  part.name = program.name + " segment " + std::to_string(number);
  part.commands.assign(program.commands.begin() + static_cast<std::ptrdiff_t>(first),
                       program.commands.begin() + static_cast<std::ptrdiff_t>(end));
  return part;
}

}  // namespace

// The unit is idle at the end of every segment, where finish() compares FLAGS with the model.
// The host then clears all flags or a random subset through the W1C write, checks the value
// left, and sends the next segment.
bool run_with_flag_reads(TopBench& bench, const nvp::Program& program, const Traffic& traffic,
                         uint32_t seed, const Options& options) {
  std::mt19937 random(seed);
  const size_t size = program.commands.size();

  std::vector<size_t> ends;
  size_t next = kShortestSegment + random() % kSegmentSpread;
  for (size_t point : idle_points(program.commands)) {
    if (point >= next && point < size) {
      ends.push_back(point);
      next = point + kShortestSegment + random() % kSegmentSpread;
    }
  }
  ends.push_back(size);

  start(bench);
  nvp::Program first = segment(program, 0, ends[0], 0);
  first.tcm_init = program.tcm_init;
  first.vreg_init = program.vreg_init;
  bench.load(first, traffic);
  bool passed = bench.run(kCycleBound);
  uint32_t seen_set = bench.model()->flag_bits();
  uint32_t seen_clear = ~seen_set & kAllFlags;

  for (size_t index = 1; index < ends.size() && passed; ++index) {
    const uint32_t clear = random() % 2 ? kAllFlags : 1 + random() % kAllFlags;
    bench.apb_write(NVP_REG_FLAGS, clear);
    bench.model()->clear_flags(clear);
    bench.expect_equal("FLAGS after a write of " + std::to_string(clear),
                       bench.model()->flag_bits(), bench.apb_read(NVP_REG_FLAGS));

    bench.append(segment(program, ends[index - 1], ends[index], index));
    passed = bench.run(kCycleBound) && passed;
    seen_set |= bench.model()->flag_bits();
    seen_clear |= ~bench.model()->flag_bits() & kAllFlags;
  }

  // Which flags were read set and clear is counted by cg_flags in tb_cover, not checked here
  char line[200];
  std::snprintf(line, sizeof line,
                "%s FLAGS read at %zu idle points, bits seen set 0x%x and seen clear 0x%x\n",
                options.test.c_str(), ends.size(), seen_set, seen_clear);
  std::fputs(line, stdout);
  if (FILE* file = std::fopen(options.results.c_str(), "a")) {
    std::fputs(line, file);
    std::fclose(file);
  } else {
    bench.fail("cannot write " + options.results);
  }
  return passed && bench.failures() == 0;
}
