// Top-level testbench of Nyssa-VPU: drivers, backdoor and checkers
#include "top_bench.h"

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <type_traits>

#include "Vtb_top.h"
#include "Vtb_top__Syms.h"
#include "Vtb_top___024root.h"
#include "nvp_regs.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

constexpr uint32_t kIrqAll = NVP_IRQ_TRAP | NVP_IRQ_HALT | NVP_IRQ_IDLE | NVP_IRQ_ERROR;

constexpr int kTcmBanks = 16;
constexpr int kTcmMacros = 2;
constexpr int kTcmMacroWords = 1024;
constexpr int kVrfBanks = 4;
constexpr int kVrfBankWords = 64;

// VMUL to VMSUR
constexpr uint32_t kMacMultiplyForms = 6;

constexpr uint64_t kCommitTimeout = 20000;
constexpr int kEdgeCount = 16;
constexpr int kFailureLimit = 20;
// The instructions that are uncleared at dispatch
constexpr uint32_t kAllGroups = 0xFF;
constexpr uint32_t kUnitFma = 2;
constexpr uint32_t kUnitPerm = 4;
constexpr uint32_t kUnitLsu = 5;
constexpr uint32_t kVmvs = 10;

uint32_t* find_array(const char* scope_name, size_t words) {
  const VerilatedScopeNameMap* scopes = Verilated::threadContextp()->scopeNameMap();
  if (!scopes) return nullptr;
  auto scope = scopes->find(scope_name);
  if (scope == scopes->end()) return nullptr;
  const VerilatedVar* var = scope->second->varFind("mem_q");
  if (!var || var->vltype() != VLVT_UINT32 || var->totalSize() != words * sizeof(uint32_t)) {
    return nullptr;
  }
  return static_cast<uint32_t*>(var->datap());
}

// Commits as a host that resumes every binary32 trap would see them, up to the first other
// trap or the end
uint64_t commit_through_binary32(nvp::Model& model) {
  nvp::Committed state{};
  uint64_t commits = 0;
  while (commits < 50'000'000) {
    if (model.commit(state)) {
      commits++;
    } else if (model.trapped() && model.trap_record().cause == nvp::kCauseBinary32) {
      model.resume();
    } else {
      break;
    }
  }
  return commits;
}

uint64_t read_port(const void* data, int bytes) {
  switch (bytes) {
    case 1: return *static_cast<const uint8_t*>(data);
    case 2: return *static_cast<const uint16_t*>(data);
    case 4: return *static_cast<const uint32_t*>(data);
    default: return *static_cast<const uint64_t*>(data);
  }
}

void write_port(void* data, int bytes, uint64_t value) {
  switch (bytes) {
    case 1: *static_cast<uint8_t*>(data) = static_cast<uint8_t>(value); break;
    case 2: *static_cast<uint16_t*>(data) = static_cast<uint16_t>(value); break;
    case 4: *static_cast<uint32_t*>(data) = static_cast<uint32_t>(value); break;
    default: *static_cast<uint64_t*>(data) = value; break;
  }
}

// Coverage counters of the flattened design. The flop checker puts them back after its
// evaluations, so that logic run only under flipped inputs is not counted as covered.
template <typename T, typename = void>
struct HasCounters : std::false_type {};
template <typename T>
struct HasCounters<T, std::void_t<decltype(std::declval<T&>().__Vcoverage)>> : std::true_type {};

template <typename T>
void save_counters(T& scope, std::vector<uint32_t>& copy) {
  if constexpr (HasCounters<T>::value) {
    copy.assign(std::begin(scope.__Vcoverage), std::end(scope.__Vcoverage));
  }
}

template <typename T>
void restore_counters(T& scope, const std::vector<uint32_t>& copy) {
  if constexpr (HasCounters<T>::value) std::copy(copy.begin(), copy.end(), scope.__Vcoverage);
}

// Every scope whose counters the model increments: the flattened design, the cover module
// and the MAC lanes, which Verilator keeps as modules of their own. Package functions count
// in their callers' scopes, and the package objects are never built. A scope renamed by
// Verilator stops the build.
template <typename Root, typename Visit>
void for_each_counter_scope(Root& root, Visit visit) {
  auto& symbols = *root.vlSymsp;
  visit(symbols, 0);
  visit(root, 1);
  visit(symbols.TOP__tb_top__DOT__u_cover, 2);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__0__KET____DOT__u_lane, 3);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__1__KET____DOT__u_lane, 4);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__2__KET____DOT__u_lane, 5);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__3__KET____DOT__u_lane, 6);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__4__KET____DOT__u_lane, 7);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__5__KET____DOT__u_lane, 8);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__6__KET____DOT__u_lane, 9);
  visit(symbols.TOP__tb_top__DOT__u_dut__DOT__u_mac__DOT__g_lane__BRA__7__KET____DOT__u_lane, 10);
}

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

TopBench::TopBench(VerilatedContext* context, const std::string& test, uint32_t seed)
    : dut_(new Vtb_top(context)), context_(context), test_(test), rng_(seed) {
  level_armed_.assign(nvp::kLevels, false);

  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->cmd_valid_i = 0;
  dut_->res_ready_i = 0;
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  dut_->irq_req_i = 0;
  dut_->s_axi_awvalid_i = 0;
  dut_->s_axi_wvalid_i = 0;
  dut_->s_axi_bready_i = 0;
  dut_->s_axi_arvalid_i = 0;
  dut_->s_axi_rready_i = 0;
  dut_->eval();

  // Synchronous inputs with their widths. The Verilated model needs the bits above a port's
  // width clear, so a flip stays inside them.
#define NVP_PORT(name, width) \
  Port { #name, &dut_->name, int(sizeof dut_->name), ~uint64_t{0} >> (64 - (width)) }
  inputs_ = {NVP_PORT(cmd_valid_i, 1),     NVP_PORT(cmd_instr_i, 64),
             NVP_PORT(cmd_scalar0_i, 32),  NVP_PORT(cmd_scalar1_i, 32),
             NVP_PORT(res_ready_i, 1),     NVP_PORT(psel_i, 1),
             NVP_PORT(penable_i, 1),       NVP_PORT(pwrite_i, 1),
             NVP_PORT(paddr_i, 12),        NVP_PORT(pwdata_i, 32),
             NVP_PORT(pstrb_i, 4),         NVP_PORT(pprot_i, 3),
             NVP_PORT(s_axi_awid_i, 4),
             NVP_PORT(s_axi_awaddr_i, 32), NVP_PORT(s_axi_awlen_i, 8),
             NVP_PORT(s_axi_awsize_i, 3),  NVP_PORT(s_axi_awburst_i, 2),
             NVP_PORT(s_axi_awlock_i, 1),  NVP_PORT(s_axi_awcache_i, 4),
             NVP_PORT(s_axi_awprot_i, 3),  NVP_PORT(s_axi_awqos_i, 4),
             NVP_PORT(s_axi_awvalid_i, 1), NVP_PORT(s_axi_wdata_i, 64),
             NVP_PORT(s_axi_wstrb_i, 8),   NVP_PORT(s_axi_wlast_i, 1),
             NVP_PORT(s_axi_wvalid_i, 1),  NVP_PORT(s_axi_bready_i, 1),
             NVP_PORT(s_axi_arid_i, 4),    NVP_PORT(s_axi_araddr_i, 32),
             NVP_PORT(s_axi_arlen_i, 8),   NVP_PORT(s_axi_arsize_i, 3),
             NVP_PORT(s_axi_arburst_i, 2), NVP_PORT(s_axi_arlock_i, 1),
             NVP_PORT(s_axi_arcache_i, 4), NVP_PORT(s_axi_arprot_i, 3),
             NVP_PORT(s_axi_arqos_i, 4),   NVP_PORT(s_axi_arvalid_i, 1),
             NVP_PORT(s_axi_rready_i, 1),  NVP_PORT(irq_req_i, 1)};

  // Every output of nvp_top. Only prdata_o and pslverr_o may follow inputs of their own
  // cycle, and only the APB inputs the specification lists for them.
  outputs_ = {NVP_PORT(cmd_ready_o, 1),     NVP_PORT(res_valid_o, 1),
              NVP_PORT(res_data_o, 32),     NVP_PORT(prdata_o, 32),
              NVP_PORT(pready_o, 1),        NVP_PORT(pslverr_o, 1),
              NVP_PORT(s_axi_awready_o, 1), NVP_PORT(s_axi_wready_o, 1),
              NVP_PORT(s_axi_bid_o, 4),     NVP_PORT(s_axi_bresp_o, 2),
              NVP_PORT(s_axi_bvalid_o, 1),  NVP_PORT(s_axi_arready_o, 1),
              NVP_PORT(s_axi_rid_o, 4),     NVP_PORT(s_axi_rdata_o, 64),
              NVP_PORT(s_axi_rresp_o, 2),   NVP_PORT(s_axi_rlast_o, 1),
              NVP_PORT(s_axi_rvalid_o, 1),  NVP_PORT(irq_o, 1)};
#undef NVP_PORT

  auto inputs_named = [this](std::initializer_list<const char*> names) {
    uint64_t set = 0;
    for (const char* name : names) {
      for (size_t n = 0; n < inputs_.size(); n++) {
        if (std::string(inputs_[n].name) == name) set |= uint64_t{1} << n;
      }
    }
    return set;
  };
  apb_inputs_ = inputs_named({"psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i"});
  prdata_inputs_ = inputs_named({"psel_i", "pwrite_i", "paddr_i"});
  for (Port& port : outputs_) {
    if (std::string(port.name) == "prdata_o") port.allowed = prdata_inputs_;
    if (std::string(port.name) == "pslverr_o") port.allowed = apb_inputs_;
  }
  flip_rng_.seed(seed ^ 0x5A5A5A5Au);
  prot_rng_.seed(seed ^ 0x3C3C3C3Cu);

  // A synchronizer that starts at 0 gives the units no reset edge, so their
  // random flops would hold until a clock edge. One edge in reset here stands
  // in for the level-sensitive clear of the real flops at power-up.
  dut_->rst_ni = 0;
  dut_->eval();
  dut_->clk_i = 1;
  dut_->eval();
  dut_->clk_i = 0;
  dut_->eval();
}

TopBench::~TopBench() { dut_->final(); }

void TopBench::fail(const std::string& what) {
  failures_++;
  if (failures_ <= kFailureLimit) {
    std::printf("ERROR %s program=%s cycle=%llu: %s\n", test_.c_str(),
                program_name_.empty() ? "-" : program_name_.c_str(),
                static_cast<unsigned long long>(cycle_), what.c_str());
  }
}

void TopBench::expect_equal(const std::string& what, uint64_t expected, uint64_t actual) {
  if (expected != actual) fail(what + " expected " + hex(expected) + " actual " + hex(actual));
}

// Clock and reset

void TopBench::tick() {
  dut_->clk_i = 0;
  dut_->eval();
  check_same_cycle_paths();
  sample();
  for (PortAgent* agent : agents_) agent->sample();

  // One time unit per cycle, so assertion messages carry the cycle number
  dut_->clk_i = 1;
  dut_->eval();
  context_->timeInc(1);
  cycle_++;
  if (!reset_asserted_ && edges_since_release_ < kEdgeCount) edges_since_release_++;

  drive();
  for (PortAgent* agent : agents_) agent->drive();
  dut_->clk_i = 0;
  dut_->eval();
}

void TopBench::detach(PortAgent* agent) {
  agents_.erase(std::remove(agents_.begin(), agents_.end(), agent), agents_.end());
}

void TopBench::set_reset(bool asserted) {
  reset_asserted_ = asserted;
  edges_since_release_ = 0;
  release_cycle_ = cycle_;
  first_command_cycle_ = 0;
  first_apb_cycle_ = 0;
  dut_->rst_ni = asserted ? 0 : 1;
  dut_->eval();

  if (asserted) {
    commit_pending_ = false;
    result_held_ = false;
    irq_enable_ = 0;
    apb_abort();
    arrivals_ = 0;
    tag_known_ = false;
    went_busy_ = false;
    irq_seen_ = false;
    interrupt_pending_ = false;
    halt_pending_ = false;
    hold_request_ = false;
    dut_->irq_req_i = 0;
    window_.clear();
    detection_ = Detection{};
    abort_entry_ = AbortEntry{};
  }
}

void TopBench::reset(int cycles) {
  set_reset(true);
  for (int count = 0; count < cycles; count++) tick();
  set_reset(false);
  tick();
  tick();
}

void TopBench::check_reset_window() {
  if (in_reset_window() && dut_->axi_active_o) fail("AXI ready or valid output high during reset");
  // With no master the slave waits with its address readies up and everything else down
  if (!axi_driven_ && (dut_->s_axi_wready_o || dut_->s_axi_bvalid_o || dut_->s_axi_rvalid_o)) {
    fail("AXI wready or valid output high with the AXI inputs idle");
  }
  if (!axi_driven_ && !readies_held() && !(dut_->s_axi_awready_o && dut_->s_axi_arready_o)) {
    fail("AXI awready or arready low with no burst open");
  }
  if (irq_enable_ == 0 && dut_->irq_o) fail("irq_o high with IRQ_EN clear");
  if (!in_reset_window() && readies_held()) {
    const std::string edge = " at edge " + std::to_string(edges_since_release_ + 1) +
                             ", before the readies may rise";
    if (dut_->cmd_ready_o) fail("cmd_ready_o high" + edge);
    if (dut_->pready_o) fail("pready_o high" + edge);
    if (dut_->s_axi_awready_o) fail("s_axi_awready_o high" + edge);
    if (dut_->s_axi_wready_o) fail("s_axi_wready_o high" + edge);
    if (dut_->s_axi_arready_o) fail("s_axi_arready_o high" + edge);
  }
  if (!in_reset_window()) return;

  if (dut_->cmd_ready_o) fail("cmd_ready_o high during reset");
  if (dut_->pready_o) fail("pready_o high during reset");
  if (dut_->res_valid_o) fail("res_valid_o high during reset");
  if (dut_->irq_o) fail("irq_o high during reset");
  if (dut_->commit_valid_o) fail("commit during reset");
}

// No output may follow an input of its own cycle, apart from the APB paths the specification
// lists. Every cycle the inputs are inverted in four sets (all of them, all but those of
// pslverr_o, all but those of prdata_o, and a random half) and then replaced by random values,
// all of them or all but those of pslverr_o in turn. Each output is compared after every set
// that leaves alone the inputs it may follow, and the inputs are put back before the clock edge.
void TopBench::check_same_cycle_paths() {
  path_checks_++;
  uint64_t outputs[32];
  uint64_t inputs[64];
  uint64_t inverted[64];
  uint64_t random[64];
  for (size_t n = 0; n < outputs_.size(); n++) {
    outputs[n] = read_port(outputs_[n].data, outputs_[n].bytes);
  }
  for (size_t n = 0; n < inputs_.size(); n++) {
    inputs[n] = read_port(inputs_[n].data, inputs_[n].bytes);
    inverted[n] = inputs[n] ^ inputs_[n].mask;
    random[n] = (uint64_t{flip_rng_()} << 32 | flip_rng_()) & inputs_[n].mask;
  }

  save_coverage();

  auto replace = [&](uint64_t set, const uint64_t* values) {
    for (size_t n = 0; n < inputs_.size(); n++) {
      write_port(inputs_[n].data, inputs_[n].bytes, (set >> n) & 1 ? values[n] : inputs[n]);
    }
    dut_->eval();
  };
  auto moved = [&](uint64_t set) {
    std::string names;
    for (size_t n = 0; n < outputs_.size(); n++) {
      if ((set & outputs_[n].allowed) != 0) continue;
      if (read_port(outputs_[n].data, outputs_[n].bytes) != outputs[n]) {
        names += std::string(names.empty() ? "" : ", ") + outputs_[n].name;
      }
    }
    return names;
  };

  struct Set {
    uint64_t inputs;
    const uint64_t* values;
    const char* name;
  };
  const uint64_t all = inputs_.size() >= 64 ? ~uint64_t{0} : (uint64_t{1} << inputs_.size()) - 1;
  const bool keep_apb = path_checks_ % 2 == 0;
  const Set sets[] = {
      {all, inverted, "every input inverted"},
      {all & ~apb_inputs_, inverted, "every input but those of pslverr_o inverted"},
      {all & ~prdata_inputs_, inverted, "every input but psel_i, pwrite_i and paddr_i inverted"},
      {all & (uint64_t{flip_rng_()} << 32 | flip_rng_()), inverted,
       "a random half of the inputs inverted"},
      {keep_apb ? all & ~apb_inputs_ : all, random,
       keep_apb ? "every input but those of pslverr_o at random values"
                : "every input at random values"},
  };
  for (const Set& set : sets) {
    replace(set.inputs, set.values);
    const std::string names = moved(set.inputs);
    if (names.empty()) continue;

    // Name the inputs that move an output on their own, for the failure report
    std::string culprits;
    for (size_t n = 0; n < inputs_.size(); n++) {
      if (!((set.inputs >> n) & 1)) continue;
      replace(uint64_t{1} << n, set.values);
      if (!moved(uint64_t{1} << n).empty()) {
        culprits += std::string(culprits.empty() ? "" : ", ") + inputs_[n].name;
      }
    }
    fail(names + " changed with the inputs of the same cycle (" + set.name + "), alone by " +
         (culprits.empty() ? "no single input" : culprits));
    break;
  }

  replace(0, inputs);
  if (!moved(0).empty()) fail("outputs did not return after the inputs were put back");
  restore_coverage();
}

void TopBench::save_coverage() {
#if VM_COVERAGE
  for_each_counter_scope(*dut_->rootp, [&](auto& scope, size_t index) {
    if (coverage_copy_.size() <= index) coverage_copy_.resize(index + 1);
    save_counters(scope, coverage_copy_[index]);
  });
#endif
}

void TopBench::restore_coverage() {
#if VM_COVERAGE
  for_each_counter_scope(*dut_->rootp, [&](auto& scope, size_t index) {
    restore_counters(scope, coverage_copy_[index]);
  });
#endif
}

// Monitors, sampled before the rising edge

void TopBench::sample() {
  check_reset_window();

  // First transfers after the release, seen inside the reset window too
  if (!reset_asserted_) {
    if (!first_command_cycle_ && dut_->cmd_valid_i && dut_->cmd_ready_o) {
      first_command_cycle_ = cycle_;
    }
    if (!first_apb_cycle_ && dut_->psel_i && dut_->penable_i && dut_->pready_o) {
      first_apb_cycle_ = cycle_;
    }
  }
  if (in_reset_window()) return;

  // APB. An access phase offered before the readies rise waits for them.
  if (apb_state_ == ApbState::kAccess && !apb_done_) {
    if (dut_->pready_o) {
      apb_done_ = true;
      apb_rdata_ = dut_->prdata_o;
      apb_error_ = dut_->pslverr_o;
    } else if (!readies_held()) {
      fail("APB wait state in the access phase");
    }
  }

  // Commit probe. The tag steps by one per commit from the first after reset, across traps,
  // resumes and aborts, because a squash cuts the window back to the trapping instruction.
  const uint32_t tag = dut_->commit_tag_o;
  if (dut_->commit_valid_o) {
    if (tag_known_) {
      expect_equal("tag of commit " + std::to_string(commits_), (last_tag_ + 1) & kTagMask, tag);
    }
    tag_known_ = true;
    last_tag_ = tag;
  }
  if (model_) {
    check_commit_state();
    if (dut_->commit_valid_o) {
      nvp::Committed state{};
      if (!model_->commit(state)) {
        fail("commit " + std::to_string(commits_) + " but the model has no instruction to commit");
      } else {
        // nvp_loop dispatches a resumed instruction whose element operand was saved at the
        // trap with SRC 1 and the saved value as S0, so that SRC is what the probe sees
        uint64_t instr = state.instr;
        const uint64_t src_field = uint64_t{3} << 28;
        if (dut_->commit_resumed_o && resume_scalar_ && (instr & src_field) == uint64_t{2} << 28) {
          instr = (instr & ~src_field) | uint64_t{1} << 28;
        }
        expect_equal("instruction of commit " + std::to_string(commits_) + " (tag " +
                         std::to_string(tag) + ")",
                     instr, dut_->commit_instr_o);
        commit_pending_ = true;
        expected_state_ = state;
      }
      commits_++;
      last_commit_cycle_ = cycle_;
    }
  }

  // result port
  if (dut_->res_valid_o) {
    result_idle_cycles_ = 0;
    if (result_held_ && dut_->res_data_o != result_held_data_) {
      fail("res_data_o changed while the result waited for res_ready_i");
    }
    if (dut_->res_ready_i) {
      uint32_t expected = 0;
      if (!model_ || !model_->pop_result(expected)) {
        fail("result " + hex(dut_->res_data_o) + " with none expected");
      } else {
        expect_equal("result " + std::to_string(results_received_), expected, dut_->res_data_o);
      }
      results_received_++;
      if (results_outstanding_) results_outstanding_--;
      result_held_ = false;
    } else {
      result_held_ = true;
      result_held_data_ = dut_->res_data_o;
    }
  } else {
    if (result_held_ && !aborting_) fail("res_valid_o dropped before the result was taken");
    result_held_ = false;
    result_idle_cycles_++;
  }

  track_window();
  time_abort_entry();

  // trap entry as the host sees it
  if (dut_->irq_o && (irq_enable_ & 3) && !irq_seen_) {
    irq_seen_ = true;
    irq_seen_cycle_ = cycle_;
  }

  // command port
  if (dut_->cmd_valid_i && dut_->cmd_ready_o) arrivals_++;
  if (dut_->cmd_valid_i && dut_->cmd_ready_o && command_offered_) {
    went_busy_ = true;
    results_outstanding_ += result_counts_[next_command_];
    next_command_++;
    command_offered_ = false;
    last_accept_cycle_ = cycle_;
  }

  // MAC utilization window
  if (measure_mac_ && dut_->mac_fire_o && !dut_->mac_q15_o &&
      dut_->mac_func_o < kMacMultiplyForms) {
    if (mac_.busy == 0) mac_.first = cycle_;
    mac_.last = cycle_;
    mac_.busy++;
  }
}

// The window of uncleared instructions as the dispatch and clear reports show it, and the cycle
// in which a fault becomes the first of the horizon instruction with every lower group cleared.
// Loads, stores, binary32 instructions with a trap enabled and VMVS are uncleared until each of
// their groups has cleared. A squash cuts the window back to a trap point with nothing older
// left uncleared, so it empties ours.
void TopBench::track_window() {
  const Vtb_top& top = *dut_;

  // clear reports
  for (int port = 0; port < kClearPorts; port++) {
    if (!((top.clear_valid_o >> port) & 1)) continue;
    const uint32_t tag = (top.clear_tag_o >> (kTagBits * port)) & kTagMask;
    const uint32_t group = (top.clear_group_o >> (3 * port)) & 7;
    auto entry = std::find_if(window_.begin(), window_.end(),
                              [tag](const WindowEntry& held) { return held.tag == tag; });
    if (entry == window_.end()) continue;
    if ((top.clear_fault_o >> port) & 1) {
      if (!entry->fault) {
        entry->fault = true;
        entry->fault_cause = (top.clear_cause_o >> (3 * port)) & 7;
        entry->fault_group = group;
        entry->fault_lane = (top.clear_lane_o >> (3 * port)) & 7;
      }
    } else {
      entry->cleared |= 1u << group;
    }
  }
  window_.erase(std::remove_if(window_.begin(), window_.end(),
                               [](const WindowEntry& held) { return held.cleared == kAllGroups; }),
                window_.end());

  // detection at the horizon
  if (!window_.empty() && window_.front().fault && !window_.front().detected) {
    WindowEntry& horizon = window_.front();
    const uint32_t lower = (1u << horizon.fault_group) - 1;
    if ((horizon.cleared & lower) == lower) {
      horizon.detected = true;
      if (trace_) {
        std::printf("fault cause %u detected at cycle %llu: tag %u element %u\n",
                    horizon.fault_cause, static_cast<unsigned long long>(cycle_), horizon.tag,
                    8 * horizon.fault_group + horizon.fault_lane);
      }
      if (!detection_.valid) {
        detection_.valid = true;
        detection_.cycle = cycle_;
        detection_.cause = horizon.fault_cause;
        detection_.element = 8 * horizon.fault_group + horizon.fault_lane;
        detection_.tag = horizon.tag;
      }
    }
  }

  if (top.squash_valid_o) window_.clear();

  // dispatch
  if (!top.dispatch_valid_o) return;
  const uint32_t tag = top.dispatch_tag_o;
  const uint32_t groups = top.dispatch_groups_o;
  const bool uncleared =
      !top.dispatch_rejected_o && (top.dispatch_unit_o == kUnitLsu ||
                                   (top.dispatch_unit_o == kUnitFma && top.dispatch_trap_enable_o) ||
                                   (top.dispatch_unit_o == kUnitPerm && top.dispatch_func_o == kVmvs));
  if (groups > 0 && !top.dispatch_rejected_o && uncleared != bool(top.dispatch_may_trap_o)) {
    fail("dispatch of tag " + std::to_string(tag) + " (unit " +
         std::to_string(top.dispatch_unit_o) + ", function " +
         std::to_string(top.dispatch_func_o) + ") with may_trap " +
         std::to_string(top.dispatch_may_trap_o) + ", but it is " +
         (uncleared ? "uncleared" : "cleared") + " at dispatch");
  }
  for (const WindowEntry& held : window_) {
    if (held.tag == tag) {
      fail("dispatch of tag " + std::to_string(tag) + " while an older use of it has not cleared");
    }
  }
  if (!uncleared) return;

  WindowEntry entry;
  entry.tag = tag;
  entry.cleared = kAllGroups & ~((1u << std::min<uint32_t>(groups, 8)) - 1);
  // A resumed instruction starts at the group of its resume element. With MODE.VL lowered to
  // that element or below while stopped it has no element left to run and counts as cleared.
  if (top.dispatch_resumed_o) {
    const uint32_t resume = top.dispatch_resume_elem_o;
    entry.cleared |= (1u << std::min<uint32_t>(resume / 8, 8)) - 1;
    if (resume >= (top.mode_o & 0x7F)) entry.cleared = kAllGroups;
  }
  entry.cleared &= kAllGroups;
  if (entry.cleared != kAllGroups) window_.push_back(entry);
}

void TopBench::check_commit_state() {
  if (!commit_pending_) return;
  commit_pending_ = false;

  const nvp::Committed& want = expected_state_;
  const std::string at =
      "commit " + std::to_string(commits_ - 1) + " (instr " + hex(want.instr) + ") ";

  for (int level = 0; level < nvp::kLevels; level++) {
    const std::string name = at + "LOOP" + std::to_string(level);
    if (want.loop[level].active) level_armed_[level] = true;
    expect_equal(name + ".active", want.loop[level].active, (dut_->loop_active_o >> level) & 1);
    expect_equal(name + ".remaining", want.loop[level].remaining,
                 (dut_->loop_remaining_o >> (16 * level)) & 0xFFFF);
    if (level_armed_[level]) {
      expect_equal(name + ".start", want.loop[level].start,
                   (dut_->loop_start_o >> (6 * level)) & 0x3F);
      expect_equal(name + ".last", want.loop[level].last,
                   (dut_->loop_last_o >> (6 * level)) & 0x3F);
    }
  }

  expect_equal(at + "FILL", want.fill, dut_->fill_o);
  expect_equal(at + "FILL.FILLING", want.filling, dut_->filling_o);

  for (int n = 0; n < nvp::kAregs; n++) {
    const std::string name = at + "A" + std::to_string(n);
    expect_equal(name + ".ADDR", want.areg[n].addr, dut_->areg_addr_o[n]);
    expect_equal(name + ".BASE", want.areg[n].base, dut_->areg_base_o[n]);
    expect_equal(name + ".LENGTH", want.areg[n].length, dut_->areg_length_o[n]);
  }

  expect_equal(at + "MODE", want.mode, dut_->mode_o);
  last_state_ = want;
}

// Drivers, updated after the rising edge

bool TopBench::result_rule_allows(size_t index) {
  const uint32_t count = result_counts_[index];
  return count == 0 || results_outstanding_ + count <= slots_;
}

void TopBench::check_result_rule(const nvp::Model* start) {
  const size_t index = nvp::result_rule_break(commands_, slots_, start);
  rule_broken_ = index < commands_.size();
  if (rule_broken_) {
    fail("program breaks the result-slot rule: command " + std::to_string(index) + " (" +
         std::to_string(result_counts_[index]) + " results) can never be sent");
  }
}

void TopBench::drive() {
  // APB
  if (apb_state_ == ApbState::kSetup) {
    dut_->penable_i = 1;
    apb_state_ = ApbState::kAccess;
  } else if (apb_state_ == ApbState::kAccess && apb_done_) {
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    apb_state_ = ApbState::kIdle;
  }
  // PPROT is ignored, so it takes a new random value whenever no transfer is open
  if (apb_state_ == ApbState::kIdle) dut_->pprot_i = prot_rng_() & 7;

  // command port, valid held until the transfer
  if (!command_offered_ && next_command_ < commands_.size()) {
    // While reset is asserted valid stays high, to show that the port refuses it
    const bool gap = !reset_asserted_ && traffic_.command_gap_percent > 0 &&
                     int(rng_() % 100) < traffic_.command_gap_percent;
    if (!gap && (reset_asserted_ || result_rule_allows(next_command_))) {
      const nvp::Command& command = commands_[next_command_];
      dut_->cmd_instr_i = command.instr;
      dut_->cmd_scalar0_i = command.scalar0;
      dut_->cmd_scalar1_i = command.scalar1;
      command_offered_ = true;
    }
  }
  dut_->cmd_valid_i = command_offered_ || reset_asserted_;

  // result port
  dut_->res_ready_i = traffic_.result_stall_percent == 0 ||
                      int(rng_() % 100) >= traffic_.result_stall_percent;
}

// APB

void TopBench::apb_start(bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
  dut_->psel_i = 1;
  dut_->penable_i = 0;
  dut_->pwrite_i = write;
  dut_->paddr_i = addr;
  dut_->pwdata_i = data;
  dut_->pstrb_i = write ? strobe : 0;
  dut_->pprot_i = prot_rng_() & 7;
  apb_state_ = ApbState::kSetup;
  apb_done_ = false;
}

uint32_t TopBench::prdata_at(uint32_t addr, bool read) {
  save_coverage();
  const uint8_t psel = dut_->psel_i;
  const uint8_t pwrite = dut_->pwrite_i;
  const uint16_t paddr = dut_->paddr_i;
  if (read) {
    dut_->psel_i = 1;
    dut_->pwrite_i = 0;
  }
  dut_->paddr_i = addr & 0xFFF;
  dut_->eval();
  const uint32_t data = dut_->prdata_o;

  dut_->psel_i = psel;
  dut_->pwrite_i = pwrite;
  dut_->paddr_i = paddr;
  dut_->eval();
  restore_coverage();
  return data;
}

bool TopBench::ctrl_access(uint32_t bits) const {
  return dut_->psel_i && dut_->penable_i && dut_->pready_o && !dut_->pslverr_o &&
         dut_->pwrite_i && dut_->paddr_i == NVP_REG_CTRL && (dut_->pwdata_i & bits) != 0;
}

void TopBench::apb_abort() {
  apb_state_ = ApbState::kIdle;
  dut_->psel_i = 0;
  dut_->penable_i = 0;
}

uint32_t TopBench::apb_read(uint32_t addr, bool expect_error) {
  apb_start(false, addr, 0, 0);
  for (int count = 0; count < 100 && apb_busy(); count++) tick();
  if (apb_busy()) {
    fail("APB read of " + hex(addr) + " did not complete");
    apb_abort();
    return 0;
  }
  expect_equal("PSLVERR of APB read " + hex(addr), expect_error, apb_error_);
  return apb_rdata_;
}

void TopBench::apb_write(uint32_t addr, uint32_t data, uint32_t strobe, bool expect_error) {
  apb_start(true, addr, data, strobe);
  for (int count = 0; count < 100 && apb_busy(); count++) tick();
  if (apb_busy()) {
    fail("APB write of " + hex(addr) + " did not complete");
    apb_abort();
    return;
  }
  expect_equal("PSLVERR of APB write " + hex(addr), expect_error, apb_error_);
  if (addr == NVP_REG_IRQ_EN && !apb_error_) irq_enable_ = data & 0xF;
}

// Backdoor

bool TopBench::backdoor_ready() {
  if (backdoor_searched_) return backdoor_found_;
  backdoor_searched_ = true;
  backdoor_found_ = true;

  for (int bank = 0; bank < kTcmBanks; bank++) {
    for (int macro = 0; macro < kTcmMacros; macro++) {
      const std::string name = "TOP.tb_top.u_dut.u_tcm.g_bank[" + std::to_string(bank) +
                               "].g_macro[" + std::to_string(macro) + "].u_ram";
      uint32_t* words = find_array(name.c_str(), kTcmMacroWords);
      if (!words && backdoor_found_) fail("backdoor array " + name + ".mem_q not found");
      backdoor_found_ = backdoor_found_ && words;
      tcm_macro_.push_back(words);
    }
  }

  for (int lane = 0; lane < nvp::kLanes; lane++) {
    for (int bank = 0; bank < kVrfBanks; bank++) {
      const std::string name = "TOP.tb_top.u_dut.u_vrf.g_lane[" + std::to_string(lane) +
                               "].g_bank[" + std::to_string(bank) + "].u_ram";
      uint32_t* words = find_array(name.c_str(), kVrfBankWords);
      if (!words && backdoor_found_) fail("backdoor array " + name + ".mem_q not found");
      backdoor_found_ = backdoor_found_ && words;
      vrf_bank_.push_back(words);
    }
  }
  return backdoor_found_;
}

uint32_t TopBench::tcm_read(uint32_t word) const {
  const uint32_t bank = word % kTcmBanks;
  const uint32_t row = word / kTcmBanks;
  return tcm_macro_[bank * kTcmMacros + row / kTcmMacroWords][row % kTcmMacroWords];
}

void TopBench::tcm_write(uint32_t word, uint32_t value) {
  const uint32_t bank = word % kTcmBanks;
  const uint32_t row = word / kTcmBanks;
  tcm_macro_[bank * kTcmMacros + row / kTcmMacroWords][row % kTcmMacroWords] = value;
}

void TopBench::expect_tcm(uint32_t word, uint32_t value) {
  if (model_) model_->set_tcm(word, value);
  if (reference_) reference_->set_tcm(word, value);
}

void TopBench::expect_vreg(int reg, int elem, uint32_t value) {
  if (model_) model_->set_vreg(reg, elem, value);
  if (reference_) reference_->set_vreg(reg, elem, value);
}

uint32_t TopBench::vreg_read(int reg, int elem) const {
  const int group = elem / nvp::kLanes;
  const int lane = elem % nvp::kLanes;
  const int bank = (reg + group) % kVrfBanks;
  return vrf_bank_[lane * kVrfBanks + bank][2 * reg + group / 4];
}

void TopBench::vreg_write(int reg, int elem, uint32_t value) {
  const int group = elem / nvp::kLanes;
  const int lane = elem % nvp::kLanes;
  const int bank = (reg + group) % kVrfBanks;
  vrf_bank_[lane * kVrfBanks + bank][2 * reg + group / 4] = value;
}

// Programs

void TopBench::fill_memory(const nvp::Program& program, nvp::Model& scratch) {
  const bool backdoor = backdoor_ready();

  // Every word gets a seeded value, so the whole image can be compared later
  for (uint32_t word = 0; word < nvp::kTcmWords; word++) {
    const bool keep = keep_tcm_ && backdoor;
    const uint32_t value = keep ? tcm_read(word) : rng_();
    model_->set_tcm(word, value);
    scratch.set_tcm(word, value);
    if (backdoor && !keep) tcm_write(word, value);
  }
  for (int reg = 0; reg < nvp::kRegs; reg++) {
    for (int elem = 0; elem < nvp::kElems; elem++) {
      const uint32_t value = rng_();
      model_->set_vreg(reg, elem, value);
      scratch.set_vreg(reg, elem, value);
      if (backdoor) vreg_write(reg, elem, value);
    }
  }

  nvp::load_image(*model_, program);
  nvp::load_image(scratch, program);
  if (!backdoor) return;
  for (const auto& [word, value] : program.tcm_init) tcm_write(word, value);
  for (const nvp::VregInit& element : program.vreg_init) {
    vreg_write(element.reg, element.elem, element.value);
  }
}

void TopBench::load(const nvp::Program& program, const Traffic& traffic, bool measure_mac,
                    const HostPlan& plan) {
  model_.reset(new nvp::Model());
  reference_.reset(new nvp::Model());
  program_name_ = program.name;
  plan_ = plan;

  // Regions, watchpoints and interrupt enables go in while the unit is idle, before any command
  // is offered. A program loaded in reset gets no host handler.
  commands_.clear();
  command_offered_ = false;
  if (!in_reset_window()) {
    for (size_t index = 0; index < plan_.regions.size(); index++) {
      write_region(static_cast<int>(index), plan_.regions[index]);
    }
    for (size_t index = 0; index < plan_.watchpoints.size(); index++) {
      write_watchpoint(static_cast<int>(index), plan_.watchpoints[index]);
    }
    apb_write(NVP_REG_IRQ_EN, 0x3);
  }

  commands_ = program.commands;
  result_counts_ = nvp::result_counts(commands_);
  traffic_ = traffic;
  measure_mac_ = measure_mac;
  mac_ = MacWindow{};

  // The reference runs the program without a trap other than binary32 ones, which it resumes,
  // for the totals and the final image. A reference that traps anyway has a fault the host
  // cannot remove, and the host aborts there.
  fill_memory(program, *reference_);
  model_->set_arrival_base(arrivals_);
  for (const nvp::Command& command : commands_) {
    model_->push(command);
    reference_->push(command);
  }
  expected_commits_ = commit_through_binary32(*reference_);
  uint32_t value = 0;
  expected_results_ = 0;
  while (reference_->pop_result(value)) expected_results_++;
  expect_trap_end_ = reference_->trapped();
  check_result_rule();

  next_command_ = 0;
  command_offered_ = false;
  results_outstanding_ = 0;
  results_received_ = 0;
  commits_ = 0;
  commit_pending_ = false;
  last_commit_cycle_ = cycle_;
  result_idle_cycles_ = 0;
  result_held_ = false;
  level_armed_.assign(nvp::kLevels, false);
  last_state_ = nvp::Committed{};
  last_state_.mode = model_->mode();

  load_cycle_ = cycle_;
  next_interrupt_ = 0;
  next_halt_ = 0;
  aborted_ = false;
  abort_done_ = false;
  irq_seen_ = false;
  reset_hit_ = false;
  traps_at_load_ = stats_.total();
  flags_cleared_ = 0;
  trap_log_.clear();
}

// More commands for the same model, after an abort or at an idle point. Totals come from a copy
// of the model.
void TopBench::append(const nvp::Program& program) {
  // IRQ_EN goes in before any command of the new program is offered, as in load(). With the
  // old send index left in place, the APB write offered a command from the middle of the new
  // program.
  commands_.clear();
  next_command_ = 0;
  command_offered_ = false;
  apb_write(NVP_REG_IRQ_EN, 0x3);

  program_name_ = program.name;
  commands_ = program.commands;
  result_counts_ = nvp::result_counts(commands_);
  // The rule check starts from the state the new commands meet, not from reset
  const std::unique_ptr<nvp::Model> before = model_->clone();
  for (const nvp::Command& command : commands_) model_->push(command);
  reference_.reset();
  plan_ = HostPlan{};

  // The totals come from a run without regions or watchpoints, as in load(), because the
  // handler removes every region fault and resumes past every watchpoint
  std::unique_ptr<nvp::Model> scratch = model_->clone();
  for (int index = 0; index < nvp::kRegions; index++) scratch->set_region(index, nvp::Region{});
  for (int index = 0; index < nvp::kWatchpoints; index++) {
    scratch->set_watchpoint(index, nvp::Watchpoint{});
  }
  const uint64_t more = commit_through_binary32(*scratch);
  uint32_t value = 0;
  uint64_t results = 0;
  while (scratch->pop_result(value)) results++;
  expected_commits_ = commits_ + more;
  expected_results_ = results_received_ + results;
  expect_trap_end_ = scratch->trapped();
  check_result_rule(before.get());

  next_command_ = 0;
  command_offered_ = false;
  results_outstanding_ = 0;
  last_commit_cycle_ = cycle_;
  load_cycle_ = cycle_;
  aborted_ = false;
}

void TopBench::drop_traffic() {
  commands_.clear();
  result_counts_.clear();
  next_command_ = 0;
  command_offered_ = false;
  dut_->cmd_valid_i = 0;
  traffic_ = Traffic{};
  model_.reset();
  reference_.reset();
  commit_pending_ = false;
  plan_ = HostPlan{};
}

bool TopBench::run(uint64_t cycle_limit) {
  const uint64_t start = cycle_;
  if (rule_broken_) return false;
  while (failures_ < kFailureLimit) {
    host_requests();
    tick();
    if (irq_seen_ && !handle_trap()) break;

    const bool sent = next_command_ == commands_.size();
    const bool done = sent && commits_ >= expected_commits_ &&
                      results_received_ >= expected_results_ && !model_->trapped() &&
                      !interrupt_pending_ && !halt_pending_;
    if (done || aborted_) break;

    if (cycle_ - last_commit_cycle_ > kCommitTimeout) {
      fail("watchdog: no commit for " + std::to_string(kCommitTimeout) + " cycles, " +
           std::to_string(commits_) + " of " + std::to_string(expected_commits_) +
           " commits, " + std::to_string(next_command_) + " of " +
           std::to_string(commands_.size()) + " commands sent, " +
           std::to_string(results_received_) + " of " + std::to_string(expected_results_) +
           " results, STATUS " + hex(apb_read(NVP_REG_STATUS)));
      return false;
    }
    if (cycle_ - start > cycle_limit) {
      fail("watchdog: cycle bound " + std::to_string(cycle_limit) + " exceeded");
      return false;
    }
  }
  if (reset_hit_) return failures_ == 0;
  return finish();
}

bool TopBench::run_to_commit(uint64_t commit) {
  while (commits_ < commit && failures_ < kFailureLimit) {
    host_requests();
    tick();
    if (irq_seen_ && !handle_trap()) return false;
    if (cycle_ - last_commit_cycle_ > kCommitTimeout) {
      fail("watchdog: no commit for " + std::to_string(kCommitTimeout) + " cycles, " +
           std::to_string(commits_) + " commits");
      return false;
    }
  }
  return commits_ >= commit;
}

bool TopBench::finish() {
  // FLAGS goes in the access right after the first STATUS read that shows IDLE, the earliest
  // point at which the specification promises every flag has arrived
  wait_status(NVP_STATUS_IDLE, NVP_STATUS_IDLE, 200 * 18, "at the end");
  expect_equal("FLAGS in the access after STATUS.IDLE", model_->flag_bits(),
               apb_read(NVP_REG_FLAGS));

  // Wait for every effect to land, then look for stray commits and results
  const uint32_t settled = NVP_STATUS_IDLE | NVP_STATUS_QUIESCENT;
  const uint32_t status = wait_status(NVP_STATUS_BUSY | settled, settled, 200 * 18, "at the end");
  expect_equal("STATUS.IDLE and QUIESCENT at the end", settled,
               status & (NVP_STATUS_BUSY | settled));
  for (int count = 0; count < 64; count++) tick();
  if (!aborted_) {
    expect_equal("commits", expected_commits_, commits_);
    expect_equal("results", expected_results_, results_received_);
  }

  check_images();
  check_committed_registers();
  check_irq_status();
  // A MODE written while stopped changes what the rest of the program does, so the run without
  // traps is no reference for it
  if (!aborted_ && !expect_trap_end_ && plan_.mode_at_trap == 0) check_against_reference();
  expect_equal("traps taken, as the model counts them", model_->traps(),
               stats_.total() - traps_at_load_);
  apb_write(NVP_REG_IRQ_EN, 0);
  return failures_ == 0;
}

// Every IRQ_STATUS bit against what the run has shown, its irq_o and its write-one-to-clear.
// The handler has cleared TRAP and HALT, and the unit went idle at least once if it ever ran.
void TopBench::check_irq_status() {
  const uint32_t error = model_->error_bits();
  uint32_t expected = error != 0 ? NVP_IRQ_ERROR : 0;
  if (went_busy_) expected |= NVP_IRQ_IDLE;
  expect_equal("IRQ_STATUS", expected, apb_read(NVP_REG_IRQ_STATUS));

  for (uint32_t bit = 1; bit <= 8; bit <<= 1) {
    apb_write(NVP_REG_IRQ_EN, bit);
    tick();
    expect_equal("irq_o with IRQ_EN " + hex(bit), (expected & bit) != 0, dut_->irq_o);
  }

  apb_write(NVP_REG_IRQ_EN, kIrqAll);
  apb_write(NVP_REG_ERROR, error);
  model_->clear_errors(error);
  apb_write(NVP_REG_IRQ_STATUS, kIrqAll);
  tick();
  expect_equal("ERROR after its write-one-to-clear", 0, apb_read(NVP_REG_ERROR));
  expect_equal("IRQ_STATUS after its write-one-to-clear", 0, apb_read(NVP_REG_IRQ_STATUS));
  expect_equal("irq_o after clearing IRQ_STATUS", 0, dut_->irq_o);
  apb_write(NVP_REG_IRQ_EN, 0);

  // irq_o went high above with IRQ_EN.TRAP set, which is no trap
  irq_seen_ = false;
}

void TopBench::check_reset_state() {
  expect_equal("ERROR after reset", 0, apb_read(NVP_REG_ERROR));
  expect_equal("FLAGS after reset", 0, apb_read(NVP_REG_FLAGS));
  expect_equal("IRQ_EN after reset", 0, apb_read(NVP_REG_IRQ_EN));
  expect_equal("MODE after reset", kModeReset, apb_read(NVP_REG_MODE));
  for (int level = 0; level < nvp::kLevels; level++) {
    expect_equal("LOOP" + std::to_string(level) + ".active after reset", 0,
                 (apb_read(NVP_REG_LOOP_REMAINING(level)) >> 16) & 1);
  }
  expect_equal("FILL after reset", 0, apb_read(NVP_REG_FILL));
  expect_equal("STATUS.TRAPPED and HALTED after reset", 0,
               apb_read(NVP_REG_STATUS) & (NVP_STATUS_TRAPPED | NVP_STATUS_HALTED));
  expect_equal("TRAP_CAUSE after reset", 0, apb_read(NVP_REG_TRAP_CAUSE));
  expect_equal("TRAP_POS after reset", 0, apb_read(NVP_REG_TRAP_POS));
  expect_equal("TRAP_SCALAR after reset", 0, apb_read(NVP_REG_TRAP_SCALAR));
  for (uint32_t offset = 0; offset < 12 * nvp::kAregs; offset += 4) {
    expect_equal("A" + std::to_string(offset / 12) + " word " + std::to_string(offset % 12 / 4) +
                     " after reset",
                 0, apb_read(NVP_REG_AREG_ADDR(0) + offset));
  }
}

void TopBench::check_images() {
  if (!backdoor_ready()) return;
  int mismatches = 0;

  for (uint32_t word = 0; word < nvp::kTcmWords; word++) {
    if (word >= skip_low_ / 4 && word < skip_high_ / 4) continue;
    const uint32_t expected = model_->tcm(word);
    const uint32_t actual = tcm_read(word);
    if (expected != actual && ++mismatches <= 8) {
      expect_equal("TCM word " + hex(word) + " (byte " + hex(4 * word) + ")", expected, actual);
    }
  }
  for (int reg = 0; reg < nvp::kRegs; reg++) {
    for (int elem = 0; elem < nvp::kElems; elem++) {
      const uint32_t expected = model_->vreg(reg, elem);
      const uint32_t actual = vreg_read(reg, elem);
      if (expected != actual && ++mismatches <= 16) {
        const std::string name = "v" + std::to_string(reg) + "[" + std::to_string(elem) + "]";
        expect_equal(name, expected, actual);
      }
    }
  }
  if (mismatches > 16) fail(std::to_string(mismatches) + " image mismatches in total");
}

void TopBench::check_committed_registers() {
  expect_equal("ERROR", model_->error_bits(), apb_read(NVP_REG_ERROR));
  expect_equal("FLAGS", model_->flag_bits(), apb_read(NVP_REG_FLAGS));
  expect_equal("MODE", model_->mode(), apb_read(NVP_REG_MODE));
  check_loop_registers(last_state_, "");
}

// LOOPn, FILL and An against a committed state
void TopBench::check_loop_registers(const nvp::Committed& want, const std::string& prefix) {
  for (int level = 0; level < nvp::kLevels; level++) {
    const uint32_t base = NVP_REG_LOOP_REMAINING(level);
    const nvp::LoopLevel& loop = want.loop[level];
    const std::string name = prefix + "LOOP" + std::to_string(level);
    expect_equal(name + " word 0", (uint32_t(loop.active) << 16) | loop.remaining, apb_read(base));
    if (level_armed_[level]) {
      expect_equal(name + " start", loop.start, apb_read(base + 4));
      expect_equal(name + " last", loop.last, apb_read(base + 8));
    }
  }
  expect_equal(prefix + "FILL", (uint32_t(want.filling) << 8) | want.fill,
               apb_read(NVP_REG_FILL));

  for (int n = 0; n < nvp::kAregs; n++) {
    const uint32_t base = NVP_REG_AREG_ADDR(n);
    const std::string name = prefix + "A" + std::to_string(n);
    expect_equal(name + ".ADDR", want.areg[n].addr, apb_read(base));
    expect_equal(name + ".BASE", want.areg[n].base, apb_read(base + 4));
    expect_equal(name + ".LENGTH", want.areg[n].length, apb_read(base + 8));
  }
}
