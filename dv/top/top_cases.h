// Test cases of the top-level testbench
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>

#include "nvp_regs.h"
#include "programs.h"
#include "top_bench.h"

struct Options {
  std::string test;
  uint32_t seed = 1;
  std::string results = "build/top/results.txt";
  std::string program;
};

using Case = std::function<bool(TopBench&, const Options&)>;

constexpr uint32_t kIdValue = 0x4E561008;
constexpr uint64_t kCycleBound = 3'000'000;

void start(TopBench& bench);
bool run_program(TopBench& bench, const nvp::Program& program, const Traffic& traffic,
                 const HostPlan& plan = HostPlan{});
void add_trap_cases(std::map<std::string, Case>& all);
void add_trap_corner_cases(std::map<std::string, Case>& all);
void add_trap_entry_cases(std::map<std::string, Case>& all);
void add_axi_cases(std::map<std::string, Case>& all);
void add_axi_word_cases(std::map<std::string, Case>& all);
void add_axi_order_cases(std::map<std::string, Case>& all);
bool run_with_flag_reads(TopBench& bench, const nvp::Program& program, const Traffic& traffic,
                         uint32_t seed, const Options& options);

// The kernel's MAC utilization from the testbench's window, appended to the results file
bool report_utilization(TopBench& bench, const Options& options, const char* kernel, double target);
// A result line, printed and appended to the results file
void note(TopBench& bench, const Options& options, const std::string& line);
// Folder of the results file, where the accuracy scripts find the design's output
std::string results_folder(const Options& options);

// Use case 1 for a kernel of another file: runs without and with AXI writes, counted over APB
bool kernel_under_axi_writes(TopBench& bench, const Options& options, const nvp::Program& program,
                             double target);
void add_biquad_eq_cases(std::map<std::string, Case>& all);
void add_permute_zip_cases(std::map<std::string, Case>& all);
void add_rotator_corner_cases(std::map<std::string, Case>& all);
void add_cover_cases(std::map<std::string, Case>& all);
void add_lsu_rate_cases(std::map<std::string, Case>& all);
void add_reset_cases(std::map<std::string, Case>& all);
void add_apb_map_cases(std::map<std::string, Case>& all);

namespace axi {
class Master;
}

// The APB read held through a release, and a prefix for its failure messages
struct ResetProbe {
  uint32_t apb_addr = NVP_REG_ID;
  uint32_t apb_expected = kIdValue;
  std::string where;
};

// Called with the reset asserted. A command, an APB read and an AW, W and AR are offered from
// the reset on, the reset is released after cycles more cycles, the edge of each port's first
// transfer is checked, and the probe program runs to its end.
bool release_with_probe(TopBench& bench, axi::Master& master, const ResetProbe& probe, int cycles);
// The same with an AXI master of its own, after a reset during a trap case
bool release_after_trap(TopBench& bench, const ResetProbe& probe);
