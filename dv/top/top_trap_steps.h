// Trap case steps shared between the trap case files
#pragma once

#include <cstdint>
#include <vector>

#include "programs.h"
#include "top_bench.h"
#include "top_cases.h"

struct Step {
  nvp::Program program;
  HostPlan plan;
  Traffic traffic;
};

struct FaultCounts {
  uint64_t protection = 0;
  uint64_t binary32 = 0;
  uint64_t watchpoint = 0;
};

// The program with the accumulators cleared ahead of it and read out behind it
nvp::Program with_readout(nvp::Program program);
// The readouts again after an aborted run, once the clearing commands have committed
bool probe_accumulators(TopBench& bench, uint64_t& probed);
// One step per interrupt delay from first to last
void sweep(std::vector<Step>& steps, const nvp::Program& program, const HostPlan& base,
           uint64_t first, uint64_t last, uint64_t step);
// Every step probed at each trap point, and each must take exactly its faults
bool run_counted_steps(TopBench& bench, const Options& options, const std::vector<Step>& steps,
                       const FaultCounts& per_step);
