// Test cases of the top-level testbench, one per +test=NAME
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>

#include "Vtb_top.h"
#include "nvp_asm.h"
#include "nvp_regs.h"
#include "programs.h"
#include "programs_spectral.h"
#include "random_vector.h"
#include "top_bench.h"
#include "top_cases.h"
#include "verilated.h"

// The kernel's MAC utilization, appended to the results file
bool report_utilization(TopBench& bench, const Options& options, const char* kernel,
                        double target) {
  const MacWindow& window = bench.mac_window();
  const double utilization = window.utilization();
  char line[256];
  std::snprintf(line, sizeof line,
                "%s Q31 MAC utilization %.1f%% (%llu MAC cycles in %llu, first to last MAC "
                "group, testbench measurement), target %.0f%% %s\n",
                kernel, 100.0 * utilization, static_cast<unsigned long long>(window.busy),
                static_cast<unsigned long long>(window.busy ? window.last - window.first + 1 : 0),
                100.0 * target, utilization >= target ? "met" : "missed");
  std::fputs(line, stdout);
  if (FILE* file = std::fopen(options.results.c_str(), "a")) {
    std::fputs(line, file);
    std::fclose(file);
  } else {
    bench.fail("cannot write " + options.results);
  }
  if (utilization < target) bench.fail(std::string(kernel) + " Q31 MAC utilization below its target");
  return bench.failures() == 0;
}

// The design's own output, for the accuracy scripts
void note(TopBench& bench, const Options& options, const std::string& line) {
  std::printf("%s\n", line.c_str());
  if (FILE* file = std::fopen(options.results.c_str(), "a")) {
    std::fprintf(file, "%s\n", line.c_str());
    std::fclose(file);
  } else {
    bench.fail("cannot write " + options.results);
  }
}

std::string results_folder(const Options& options) {
  const std::string folder = options.results.substr(0, options.results.find_last_of('/') + 1);
  return folder.empty() ? "." : folder;
}

namespace {

constexpr int kRandomItems = 300;
constexpr uint32_t kRandomSeeds = 6;
constexpr uint32_t kMixedSeeds = 4;
constexpr uint32_t kRandomVectorSeeds = 4;
constexpr uint32_t kFftSeeds = 3;
constexpr double kFirTarget = 0.90;
constexpr double kBiquadTarget = 0.85;

bool fir(TopBench& bench, const Options& options) {
  start(bench);
  const nvp::FirData data = nvp::fir_data(options.seed);
  bench.load(nvp::fir_q31(data), Traffic{}, true);

  // MODE and FLAGS refuse APB writes while the kernel runs
  if (bench.run_to_commit(1000)) {
    const uint32_t mode = bench.dut().mode_o;
    bench.apb_write(NVP_REG_MODE, 8, 0xF, true);
    bench.expect_equal("MODE after a refused write", mode, bench.apb_read(NVP_REG_MODE));
    bench.apb_write(NVP_REG_FLAGS, 0x1F, 0xF, true);
  }
  const bool passed = bench.run(kCycleBound);

  // The design's own output block, for the accuracy check against scipy
  const std::string folder = options.results.substr(0, options.results.find_last_of('/') + 1);
  nvp::write_fir_files(folder.empty() ? "." : folder, data,
                       [&bench](uint32_t word) { return bench.tcm_read(word); });

  return report_utilization(bench, options, "fir_q31", kFirTarget) && passed;
}

bool biquad(TopBench& bench, const Options& options) {
  start(bench);
  const nvp::BiquadData data = nvp::biquad_data(options.seed);
  bench.load(nvp::biquad_q31(data), Traffic{}, true);
  const bool passed = bench.run(kCycleBound);

  const std::string folder = options.results.substr(0, options.results.find_last_of('/') + 1);
  nvp::write_biquad_files(folder.empty() ? "." : folder, data,
                          [&bench](uint32_t word) { return bench.tcm_read(word); });
  return report_utilization(bench, options, "biquad_q31", kBiquadTarget) && passed;
}

bool fft(TopBench& bench, const nvp::FftData& data, const Options& options) {
  const bool passed = run_program(bench, nvp::fft_q31(data), Traffic{10, 20});
  nvp::write_fft_files(results_folder(options), data,
                       [&bench](uint32_t word) { return bench.tcm_read(word); });
  return passed;
}

bool polar(TopBench& bench, const Options& options) {
  const nvp::PolarData data = nvp::polar_data(1);
  const bool passed = run_program(bench, nvp::polar_db(data), Traffic{10, 20});
  nvp::write_polar_file(results_folder(options), data,
                        [&bench](uint32_t word) { return bench.tcm_read(word); });
  return passed;
}

// Commands from a text file, one "instr scalar0 scalar1" in hex per line
bool program_file(TopBench& bench, const Options& options) {
  nvp::Program program;
  program.name = options.program;
  std::ifstream file(options.program);
  if (!file) {
    bench.fail("cannot read +program=" + options.program);
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    nvp::Command command{};
    if (fields >> std::hex >> command.instr >> command.scalar0 >> command.scalar1) {
      program.commands.push_back(command);
    }
  }
  return run_program(bench, program, Traffic{0, 0});
}

std::map<std::string, Case> cases() {
  std::map<std::string, Case> all;
  all["fir"] = fir;
  all["biquad"] = biquad;
  add_biquad_eq_cases(all);
  add_permute_zip_cases(all);
  add_cover_cases(all);
  add_lsu_rate_cases(all);
  all["file"] = program_file;
  add_reset_cases(all);
  add_apb_map_cases(all);
  for (uint32_t seed = 1; seed <= kFftSeeds; seed++) {
    all["fft_1024_" + std::to_string(seed)] = [seed](TopBench& bench, const Options& options) {
      return fft(bench, nvp::fft_data(10, seed), options);
    };
  }
  all["fft_1024_headroom"] = [](TopBench& bench, const Options& options) {
    return fft(bench, nvp::fft_headroom(10), options);
  };
  all["fft_4096_1"] = [](TopBench& bench, const Options& options) {
    return fft(bench, nvp::fft_data(12, 1), options);
  };
  all["polar_db"] = polar;
  all["rotator_modes"] = [](TopBench& bench, const Options&) {
    return run_program(bench, nvp::rotator_modes(), Traffic{15, 25});
  };
  all["rotator_small_vectors"] = [](TopBench& bench, const Options&) {
    return run_program(bench, nvp::rotator_small_vectors(), Traffic{15, 25});
  };
  add_rotator_corner_cases(all);
  all["permute_functions"] = [](TopBench& bench, const Options&) {
    return run_program(bench, nvp::permute_functions(), Traffic{15, 25});
  };
  all["permute_q15_reductions"] = [](TopBench& bench, const Options&) {
    return run_program(bench, nvp::permute_q15_reductions(), Traffic{15, 25});
  };

  for (const nvp::Program& program : nvp::directed_programs()) {
    const std::string name = program.name;
    all[name] = [name](TopBench& bench, const Options&) {
      for (const nvp::Program& candidate : nvp::directed_programs()) {
        if (candidate.name == name) return run_program(bench, candidate, Traffic{15, 25});
      }
      return false;
    };
  }

  for (const nvp::Program& program : nvp::binary32_programs()) {
    const std::string name = program.name;
    all[name] = [name](TopBench& bench, const Options&) {
      for (const nvp::Program& candidate : nvp::binary32_programs()) {
        if (candidate.name == name) return run_program(bench, candidate, Traffic{15, 25});
      }
      return false;
    };
  }
  all["fp_corners"] = [](TopBench& bench, const Options&) {
    bool passed = true;
    for (const nvp::Program& program : nvp::binary32_corner_programs()) {
      const int before = bench.failures();
      passed = run_program(bench, program, Traffic{0, 0}) && passed;
      if (bench.failures() != before) std::printf("corner case %s failed\n", program.name.c_str());
    }
    return passed;
  };
  // Mixed-format programs run whole, then again in segments with FLAGS read between them
  auto mixed = [](TopBench& bench, const Options& options, const nvp::Program& program,
                  uint32_t seed) {
    const bool whole = run_program(bench, program, Traffic{30, 40});
    return run_with_flag_reads(bench, program, Traffic{30, 40}, seed, options) && whole;
  };
  for (uint32_t seed = 1; seed <= kMixedSeeds; seed++) {
    all["mixed_" + std::to_string(seed)] = [seed, mixed](TopBench& bench, const Options& options) {
      return mixed(bench, options, nvp::random_program(seed, kRandomItems, nvp::RandomMode::kMixed),
                   seed);
    };
  }
  all["mixed"] = [mixed](TopBench& bench, const Options& options) {
    return mixed(bench, options,
                 nvp::random_program(options.seed, kRandomItems, nvp::RandomMode::kMixed),
                 options.seed);
  };

  add_trap_cases(all);
  add_trap_corner_cases(all);
  add_trap_entry_cases(all);
  add_axi_cases(all);
  add_axi_word_cases(all);
  add_axi_order_cases(all);

  all["random"] = [](TopBench& bench, const Options& options) {
    return run_program(bench, nvp::random_program(options.seed, kRandomItems), Traffic{30, 40});
  };
  for (uint32_t seed = 1; seed <= kRandomSeeds; seed++) {
    all["random_" + std::to_string(seed)] = [seed](TopBench& bench, const Options&) {
      return run_program(bench, nvp::random_program(seed, kRandomItems), Traffic{30, 40});
    };
  }
  all["random_vector"] = [](TopBench& bench, const Options& options) {
    return run_program(bench, nvp::random_vector_program(options.seed, kRandomItems),
                       Traffic{30, 40});
  };
  for (uint32_t seed = 1; seed <= kRandomVectorSeeds; seed++) {
    all["random_vector_" + std::to_string(seed)] = [seed](TopBench& bench, const Options&) {
      return run_program(bench, nvp::random_vector_program(seed, kRandomItems), Traffic{30, 40});
    };
  }
  // Every format and unit in one program: Q15, Q31 and binary32 with rotator and
  // permute instructions, loads, stores and mode changes in flight
  all["random_all"] = [mixed](TopBench& bench, const Options& options) {
    return mixed(bench, options,
                 nvp::random_vector_program(options.seed, kRandomItems, nvp::RandomMode::kMixed),
                 options.seed);
  };
  for (uint32_t seed = 1; seed <= kRandomVectorSeeds; seed++) {
    all["random_all_" + std::to_string(seed)] = [seed, mixed](TopBench& bench,
                                                              const Options& options) {
      return mixed(bench, options,
                   nvp::random_vector_program(seed, kRandomItems, nvp::RandomMode::kMixed), seed);
    };
  }
  return all;
}

}  // namespace

// Reset, identification and the APB error responses, before every case
void start(TopBench& bench) {
  bench.reset(4);
  bench.check_reset_state();

  const uint32_t id = bench.apb_read(NVP_REG_ID);
  bench.expect_equal("ID", kIdValue, id);
  bench.set_slots((id & 0xFF) ? (id & 0xFF) : nvp::kResultSlots);

  bench.apb_write(NVP_REG_IRQ_EN, 0xF, 0x1, true);
  bench.expect_equal("IRQ_EN after a refused write", 0, bench.apb_read(NVP_REG_IRQ_EN));
  bench.apb_write(NVP_REG_MODE, kModeReset, 0xF, false);
  bench.expect_equal("MODE", kModeReset, bench.apb_read(NVP_REG_MODE));
}

bool run_program(TopBench& bench, const nvp::Program& program, const Traffic& traffic,
                 const HostPlan& plan) {
  start(bench);
  bench.load(program, traffic, false, plan);
  return bench.run(kCycleBound);
}

int main(int argc, char** argv) {
  Options options;
  std::string coverage_file;
  bool seed_given = false;
  for (int index = 1; index < argc; index++) {
    const std::string argument = argv[index];
    if (argument.rfind("+test=", 0) == 0) options.test = argument.substr(6);
    if (argument.rfind("+results=", 0) == 0) options.results = argument.substr(9);
    if (argument.rfind("+program=", 0) == 0) options.program = argument.substr(9);
    if (argument.rfind("+coverage=", 0) == 0) coverage_file = argument.substr(10);
    if (argument.rfind("+seed=", 0) == 0) {
      options.seed = static_cast<uint32_t>(std::strtoul(argument.c_str() + 6, nullptr, 0));
      seed_given = true;
    }
  }

  const std::map<std::string, Case> all = cases();
  if (options.test == "list") {
    for (const auto& entry : all) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  const auto selected = all.find(options.test);
  if (selected == all.end()) {
    std::printf("unknown test '%s', +test=list names them\nTEST FAILED\n", options.test.c_str());
    return 1;
  }

  // Random initial state from a fixed seed unless +verilator+seed+ says otherwise
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(options.seed * 7919 + 17));
  context->commandArgs(argc, argv);

  // A piled-up variant draws the same traffic as its base case
  uint32_t bench_seed = options.seed;
  if (!seed_given) {
    std::string base = options.test;
    const std::string piled = "_piled";
    const size_t stem = base.size() > piled.size() ? base.size() - piled.size() : 0;
    if (stem > 0 && base.compare(stem, piled.size(), piled) == 0) base.resize(stem);
    for (char letter : base) bench_seed = bench_seed * 31 + static_cast<uint8_t>(letter);
  }
  TopBench bench(context.get(), options.test, bench_seed);
  for (int index = 1; index < argc; index++) {
    if (std::string(argv[index]) == "+trace") bench.set_trace(true);
  }
  const bool passed = selected->second(bench, options);
#if VM_COVERAGE
  if (!coverage_file.empty()) context->coveragep()->write(coverage_file.c_str());
#endif

  std::printf("%s: %llu cycles, %llu commits, outputs held against same-cycle input flips in "
              "%llu cycles\n",
              options.test.c_str(), static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(bench.commits()),
              static_cast<unsigned long long>(bench.path_checks()));
  if (passed && bench.failures() == 0) {
    std::printf("TEST PASSED\n");
    return 0;
  }
  std::printf("TEST FAILED (%d errors)\n", bench.failures());
  return 1;
}
