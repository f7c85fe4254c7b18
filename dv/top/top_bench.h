// Top-level testbench of Nyssa-VPU around the Verilated tb_top
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "nvp_model.h"
#include "programs.h"

class Vtb_top;
class VerilatedContext;

// MODE after reset, with VL 64, rounding half even and saturation on
constexpr uint32_t kModeReset = 64 | (2u << 7) | (1u << 9);

// Trap entry limit in cycles from detection
constexpr uint64_t kEntryLimit = 32;

// Tags are {phase, slot}: two phase bits over the 16 window slots
constexpr int kTagBits = 6;
constexpr uint32_t kTagMask = (1u << kTagBits) - 1;

// Clear ports of nvp_lsu, nvp_fma and nvp_perm
constexpr int kClearPorts = 3;

std::string hex(uint64_t value);

// Another port model, sampled before and driven after every rising edge
class PortAgent {
 public:
  virtual ~PortAgent() = default;
  virtual void sample() = 0;
  virtual void drive() = 0;
};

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

// What the host does around a program run: requests it raises, regions and watchpoints it sets
// up, and what its trap handler changes before each resume
struct HostPlan {
  std::vector<uint64_t> interrupts;  // cycles after load() at which irq_req_i rises
  std::vector<uint64_t> halts;       // cycles after load() at which CTRL.HALT is written
  std::vector<nvp::Region> regions;  // set up before the first command
  std::vector<nvp::Watchpoint> watchpoints;
  int rearm_percent = 0;             // after a trap, chance of a new region or watchpoint
  uint32_t rearm_low = 0;            // byte range the new ones cover
  uint32_t rearm_high = 0;
  int hold_request_percent = 0;      // leave irq_req_i high through the resume
  int stopped_writes_percent = 0;    // MODE, FLAGS and HALT written while trapped
  int abort_at_trap = -1;            // trap number at which the handler aborts instead
  uint64_t abort_at_cycle = 0;       // cycle after load() of an ABORT while running, 0 for none
  int reset_after_resume = 0;        // cycles from the first RESUME write to a reset, 0 for none
  uint32_t mode_at_trap = 0;         // MODE the handler writes at every trap, 0 for none
  bool unwatch_at_trap = false;      // the handler disables every watchpoint at every trap
  bool schedule_stops = true;        // the request schedule stands still while stopped
};

struct TrapStats {
  uint64_t by_cause[8] = {};
  uint64_t measured = 0;
  uint64_t worst = 0;
  uint64_t total_latency = 0;
  uint64_t fault_measured[4] = {};  // fault entries by cause, timed from detection
  uint64_t fault_worst[4] = {};
  uint64_t abort_measured = 0;      // ABORT entries while running or idle
  uint64_t abort_worst = 0;
  uint64_t filling = 0;          // trap points while the loop buffer fills
  uint64_t from_buffer = 0;      // trap points in a later pass of a body
  uint64_t total() const {
    uint64_t sum = 0;
    for (uint64_t count : by_cause) sum += count;
    return sum;
  }
};

// A fault as the unit boundaries show it: reported by its unit at the horizon, with every lower
// group of its instruction cleared
struct Detection {
  bool valid = false;
  uint64_t cycle = 0;
  uint32_t cause = 0;
  uint32_t element = 0;
  uint32_t tag = 0;
};

class TopBench {
 public:
  TopBench(VerilatedContext* context, const std::string& test, uint32_t seed);
  ~TopBench();

  Vtb_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937& rng() { return rng_; }

  // Clock and reset. Edges are counted from the first rising edge at which the synchronizer
  // sees rst_ni high: the internal reset ends at edge 2 and the readies rise after edge 3.
  static constexpr int kResetEndEdge = 2;
  static constexpr int kReadyEdge = 3;
  void tick();
  void set_reset(bool asserted);
  void reset(int cycles);
  bool in_reset_window() const { return reset_asserted_ || edges_since_release_ < kResetEndEdge; }
  bool readies_held() const { return reset_asserted_ || edges_since_release_ < kReadyEdge; }
  uint64_t release_cycle() const { return release_cycle_; }
  // Edge after the last release at which a transfer sampled in this cycle completes
  int edge_of(uint64_t cycle) const { return static_cast<int>(cycle + 1 - release_cycle_); }
  // Cycles of the first command transfer and APB access phase since the last release, 0 for none
  uint64_t first_command_cycle() const { return first_command_cycle_; }
  uint64_t first_apb_cycle() const { return first_apb_cycle_; }

  // Image check of the TCM without [low, high), for words that an AXI master checks itself
  void skip_tcm_check(uint32_t low, uint32_t high) {
    skip_low_ = low;
    skip_high_ = high;
  }
  // load() takes the TCM as it stands instead of seeding it
  void keep_tcm(bool keep) { keep_tcm_ = keep; }
  uint64_t path_checks() const { return path_checks_; }

  // Port models beside the command, result and APB drivers
  void attach(PortAgent* agent) { agents_.push_back(agent); }
  void detach(PortAgent* agent);
  void set_axi_driven(bool driven) { axi_driven_ = driven; }

  // APB completer access
  void apb_start(bool write, uint32_t addr, uint32_t data, uint32_t strobe);
  bool apb_busy() const { return apb_state_ != ApbState::kIdle; }
  uint32_t apb_read(uint32_t addr, bool expect_error = false);
  void apb_write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF, bool expect_error = false);
  void apb_abort();
  uint32_t apb_rdata() const { return apb_rdata_; }
  bool apb_error() const { return apb_error_; }
  // Access phase of an accepted CTRL write with one of bits set, the cycle before its detection
  bool ctrl_access(uint32_t bits) const;
  // prdata_o of this cycle with PADDR at addr for one evaluation, and with PSEL high and PWRITE
  // low when read is set. The inputs and the coverage counters are put back.
  uint32_t prdata_at(uint32_t addr, bool read);

  // Register file and TCM backdoor
  bool backdoor_ready();
  uint32_t tcm_read(uint32_t word) const;
  void tcm_write(uint32_t word, uint32_t value);
  // A TCM word written from outside the program, for the final image checks
  void expect_tcm(uint32_t word, uint32_t value);
  // A register element whose value the specification leaves open, once the case has checked it
  void expect_vreg(int reg, int elem, uint32_t value);
  uint32_t vreg_read(int reg, int elem) const;
  void vreg_write(int reg, int elem, uint32_t value);

  // Program runs
  void load(const nvp::Program& program, const Traffic& traffic, bool measure_mac = false,
            const HostPlan& plan = HostPlan{});
  void append(const nvp::Program& program);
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
  const TrapStats& trap_stats() const { return stats_; }
  void set_trap_stats(const TrapStats& stats) { stats_ = stats; }
  // TRAP_CAUSE and TRAP_POS of every trap since load()
  const std::vector<std::pair<uint32_t, uint32_t>>& trap_log() const { return trap_log_; }
  bool aborted() const { return aborted_; }
  nvp::Model* model() { return model_.get(); }
  const HostPlan& plan() const { return plan_; }
  HostPlan& plan() { return plan_; }
  bool trap_seen() const { return irq_seen_; }
  bool reset_hit() const { return reset_hit_; }
  void set_trace(bool trace) { trace_ = trace; }
  void report_traps(const std::string& results_file);

  // Host side of traps
  void raise_interrupt();
  void request_halt();
  void request_abort();
  bool handle_trap();
  uint32_t wait_status(uint32_t mask, uint32_t value, int limit, const std::string& what);

  // Failures
  void fail(const std::string& what);
  void expect_equal(const std::string& what, uint64_t expected, uint64_t actual);
  int failures() const { return failures_; }

 private:
  enum class ApbState { kIdle, kSetup, kAccess };

  void sample();
  void drive();
  void check_same_cycle_paths();
  void save_coverage();
  void restore_coverage();
  void check_reset_window();
  void check_commit_state();
  void fill_memory(const nvp::Program& program, nvp::Model& scratch);
  void check_images();
  void check_committed_registers();
  void check_loop_registers(const nvp::Committed& want, const std::string& prefix);
  bool result_rule_allows(size_t index);
  void check_result_rule(const nvp::Model* start = nullptr);
  void check_irq_status();
  void check_against_reference();
  void track_window();
  void check_fault_entry(uint32_t cause, uint32_t element, uint64_t entry);
  void check_trap_point(uint32_t cause, uint32_t element, uint32_t detail, uint32_t position,
                        uint32_t flags, uint32_t scalar);
  void check_stopped_state(const nvp::Committed& want);
  void remove_cause(uint32_t cause, uint32_t element);
  void rearm();
  void write_region(int index, const nvp::Region& region);
  void write_watchpoint(int index, const nvp::Watchpoint& watchpoint);
  void host_requests();
  void time_abort_entry();
  void stop_sending();
  void after_abort();

  std::unique_ptr<Vtb_top> dut_;
  VerilatedContext* context_;
  std::string test_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;

  std::vector<PortAgent*> agents_;
  bool axi_driven_ = false;

  // reset and interrupt enables
  bool reset_asserted_ = true;
  uint32_t irq_enable_ = 0;
  int edges_since_release_ = 0;
  uint64_t release_cycle_ = 0;
  uint64_t first_command_cycle_ = 0;
  uint64_t first_apb_cycle_ = 0;

  // same-cycle input changes and PPROT, on generators of their own so that traffic keeps its
  // seeds
  struct Port {
    const char* name;
    void* data;
    int bytes;
    uint64_t mask;
    uint64_t allowed = 0;  // inputs an output may follow in its own cycle
  };
  std::vector<Port> inputs_;
  std::vector<Port> outputs_;
  uint64_t apb_inputs_ = 0;
  uint64_t prdata_inputs_ = 0;
  std::mt19937 flip_rng_;
  std::mt19937 prot_rng_;
  uint64_t path_checks_ = 0;
  std::vector<std::vector<uint32_t>> coverage_copy_;

  uint32_t skip_low_ = 0;
  uint32_t skip_high_ = 0;
  bool keep_tcm_ = false;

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
  bool expect_trap_end_ = false;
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

  // host model of traps
  std::unique_ptr<nvp::Model> reference_;
  HostPlan plan_;
  TrapStats stats_;
  uint64_t load_cycle_ = 0;
  uint32_t arrivals_ = 0;
  size_t next_interrupt_ = 0;
  size_t next_halt_ = 0;
  bool interrupt_pending_ = false;
  bool halt_pending_ = false;
  uint64_t interrupt_detect_ = 0;
  uint64_t halt_detect_ = 0;
  bool irq_seen_ = false;
  uint64_t irq_seen_cycle_ = 0;
  bool aborted_ = false;
  bool abort_done_ = false;
  bool hold_request_ = false;

  // ABORT entry as the ports show it, with the record read in the access phase of the write
  struct AbortEntry {
    bool open = false;
    uint64_t detection = 0;
    uint32_t cause = 0;
    uint32_t position = 0;
    uint32_t scalar = 0;
  };
  AbortEntry abort_entry_;

  // commit tags
  bool tag_known_ = false;
  uint32_t last_tag_ = 0;
  bool resume_scalar_ = false;       // the last resume had a saved element operand
  bool went_busy_ = false;
  bool rule_broken_ = false;
  bool aborting_ = false;
  bool reset_hit_ = false;
  bool trace_ = false;

  // uncleared instructions in dispatch order, rebuilt from the dispatch and clear reports
  struct WindowEntry {
    uint32_t tag = 0;
    uint32_t cleared = 0;  // one bit per group, set at and above the group count
    bool fault = false;
    uint32_t fault_cause = 0;
    uint32_t fault_group = 0;
    uint32_t fault_lane = 0;
    bool detected = false;
  };
  std::deque<WindowEntry> window_;
  Detection detection_;
  uint64_t traps_at_load_ = 0;
  uint32_t flags_cleared_ = 0;       // FLAGS bits the handler wrote while stopped
  std::vector<std::pair<uint32_t, uint32_t>> trap_log_;
};
