// Top-level testbench of Nyssa-VPU around the Verilated tb_top
#pragma once

#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nvp_model.h"
#include "programs.h"

class Vtb_top;
class VerilatedContext;

struct Traffic {
  int command_gap_percent = 0;
  int result_stall_percent = 0;
};

struct MacWindow {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t busy = 0;
  double utilization() const { return busy ? double(busy) / double(last - first + 1) : 0.0; }
};

class TopBench {
 public:
  TopBench(VerilatedContext* context, const std::string& test, uint32_t seed);
  ~TopBench();

  Vtb_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937& rng() { return rng_; }

  // Clock and reset
  void tick();
  void set_reset(bool asserted);
  void reset(int cycles);
  bool in_reset_window() const { return reset_asserted_ || edges_since_release_ < 2; }

  // APB completer access
  void apb_start(bool write, uint32_t addr, uint32_t data, uint32_t strobe);
  bool apb_busy() const { return apb_state_ != ApbState::kIdle; }
  uint32_t apb_read(uint32_t addr, bool expect_error = false);
  void apb_write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF, bool expect_error = false);
  void apb_abort();
  uint32_t apb_rdata() const { return apb_rdata_; }
  bool apb_error() const { return apb_error_; }

  // Register file and TCM backdoor
  bool backdoor_ready();
  uint32_t tcm_read(uint32_t word) const;
  void tcm_write(uint32_t word, uint32_t value);
  uint32_t vreg_read(int reg, int elem) const;
  void vreg_write(int reg, int elem, uint32_t value);

  // Program runs
  void load(const nvp::Program& program, const Traffic& traffic, bool measure_mac = false);
  bool run(uint64_t cycle_limit);
  bool run_to_commit(uint64_t commit);
  bool finish();
  void check_reset_state();
  void drop_traffic();
  uint64_t commits() const { return commits_; }
  uint64_t last_accept_cycle() const { return last_accept_cycle_; }
  void set_slots(uint32_t slots) { slots_ = slots; }
  uint64_t expected_commits() const { return expected_commits_; }
  const MacWindow& mac_window() const { return mac_; }

  // Failures
  void fail(const std::string& what);
  void expect_equal(const std::string& what, uint64_t expected, uint64_t actual);
  int failures() const { return failures_; }

 private:
  enum class ApbState { kIdle, kSetup, kAccess };

  void sample();
  void drive();
  void check_reset_window();
  void check_commit_state();
  void fill_memory(const nvp::Program& program, nvp::Model& scratch);
  void check_images();
  void check_committed_registers();
  void check_error_interrupt();
  bool result_rule_allows(size_t index);

  std::unique_ptr<Vtb_top> dut_;
  VerilatedContext* context_;
  std::string test_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;

  // reset and interrupt enables
  bool reset_asserted_ = true;
  uint32_t irq_enable_ = 0;
  int edges_since_release_ = 0;

  // APB
  ApbState apb_state_ = ApbState::kIdle;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;

  // backdoor arrays, found by scope name
  bool backdoor_searched_ = false;
  bool backdoor_found_ = false;
  std::vector<uint32_t*> tcm_macro_;   // [bank * 2 + macro]
  std::vector<uint32_t*> vrf_bank_;    // [lane * 4 + bank]

  // program and host
  std::unique_ptr<nvp::Model> model_;
  std::string program_name_;
  std::vector<nvp::Command> commands_;
  std::vector<uint32_t> result_counts_;
  Traffic traffic_;
  bool measure_mac_ = false;
  size_t next_command_ = 0;
  bool command_offered_ = false;
  uint64_t results_outstanding_ = 0;
  uint64_t results_received_ = 0;
  uint64_t expected_results_ = 0;
  uint64_t expected_commits_ = 0;
  bool expect_stop_ = false;
  uint64_t commits_ = 0;
  uint64_t last_accept_cycle_ = 0;
  uint64_t last_commit_cycle_ = 0;
  uint64_t result_idle_cycles_ = 0;
  uint32_t slots_ = nvp::kResultSlots;

  // result port stability
  bool result_held_ = false;
  uint32_t result_held_data_ = 0;

  // commit probe
  bool commit_pending_ = false;
  nvp::Committed expected_state_{};
  std::vector<bool> level_armed_;
  nvp::Committed last_state_{};

  MacWindow mac_;
};
