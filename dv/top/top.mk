# Top-level Verilator testbench, included by the main Makefile

TOP_BUILD := $(BUILD)/top
TOP_BIN := $(TOP_BUILD)/Vtb_top

TOP_TESTS := fir biquad \
  loops_two_levels loops_three_levels loop_counts loop_body_64 circular_in_group \
  postmod_commit rounding_q31 rounding_q15 mac_functions_q31 mac_functions_q15 \
  chain_load_mac chain_load_mac_vl20 loops_in_row_kernel_twice rejected_commands \
  geta_ret lsu_modes mac_element_postmod loop_rejected_in_body kernel_twice \
  setvl_in_flight store_same_word readout_shift_q31 readout_shift_q15 readout_shift_rejected \
  random_1 random_2 random_3 random_4 random_5 random_6 \
  reset_mid reset_mid_fir reset_first axi_reset_idle \
  fp_chain fp_modes_in_flight fp_element_operand fp_special_values fp_beside_mac fp_corners \
  fp_trap_overflow fp_trap_invalid \
  mixed_1 mixed_2 mixed_3 mixed_4 \
  rotator_modes rotator_small_vectors rotator_corners permute_functions permute_q15_reductions \
  fft_1024_1 fft_1024_2 fft_1024_3 fft_1024_headroom fft_4096_1 polar_db \
  random_vector_1 random_vector_2 random_vector_3 random_vector_4 \
  random_all_1 random_all_2 random_all_3 random_all_4 \
  trap_random_1 trap_random_2 trap_random_3 trap_random_4 trap_random_3_piled trap_fir \
  trap_fir_piled \
  trap_last_iterations trap_last_element_wrap trap_circular_wrap trap_chained_consumer \
  trap_buffer_fill trap_r1 trap_r3 trap_r4 trap_r5 trap_r12 trap_2_1 trap_2_1_binary32 \
  trap_2_2 trap_2_3 trap_mixed_1 trap_mixed_2 trap_fp_overflow_group trap_fp_full_horizon \
  trap_chained_reduction trap_chained_reduction_watch trap_chained_reduction_random \
  trap_chained_reduction_binary32 trap_chained_reduction_loops trap_chained_reduction_vmvs \
  trap_vmvs_interrupt trap_vmvs_after_reduction trap_vmvs_after_reduction_loop \
  trap_abort trap_abort_queues trap_reset \
  trap_fill_inner_end abort_open_body resume_vl_lowered trap_binary32_write_stall \
  axi_random_1 axi_random_2 axi_random_3 axi_rates axi_attributes axi_errors axi_reset axi_incr_carry \
  fir_axi biquad_axi biquad_eq biquad_eq_axi permute_zip_odd fir_double_buffer biquad_double_buffer \
  axi_core_words_1 axi_core_words_2 axi_core_words_3 axi_core_words_4 axi_core_words_5 \
  axi_core_words_6 axi_reset_bytes loop_limits trap_levels \
  trap_perm_drain lsu_rates lsu_store_hold apb_map_reset apb_map_state apb_read_phases \
  trap_entry_load_queue trap_entry_bank_load trap_entry_bank_store trap_entry_store_range \
  trap_entry_held_load trap_entry_crowded trap_entry_fp_queue trap_entry_fp_read trap_entry_fp_write \
  trap_entry_fp_stall trap_entry_reductions trap_entry_requests

# The longest cases start first, so that the parallel run ends with short ones
TOP_LONG := trap_fir_piled trap_fir loop_limits trap_chained_reduction_loops trap_chained_reduction_vmvs \
  trap_chained_reduction_watch trap_chained_reduction trap_chained_reduction_random trap_random_3_piled \
  trap_2_1_binary32 trap_fp_full_horizon fir_double_buffer
TOP_ORDER := $(filter $(TOP_LONG),$(TOP_TESTS)) $(filter-out $(TOP_LONG),$(TOP_TESTS))

# Cases the binary knows that test-top leaves out on purpose: a program from a
# file, and one random, mixed or vector program on the seed given with +seed=
TOP_EXTRA := file random mixed random_vector random_all

TOP_SV := dv/top/top.vlt dv/top/tb_top.sv dv/top/tb_cover.sv
# Model parts and programs beyond the main path
MODEL_UNITS_SRC := dv/model/nvp_model_fp.cpp dv/model/nvp_model_rot.cpp dv/model/nvp_model_perm.cpp \
  dv/programs/biquad.cpp dv/programs/biquad_eq.cpp dv/programs/fp_programs.cpp \
  dv/programs/programs_spectral.cpp dv/programs/random_vector.cpp

TOP_CPP := dv/top/top_main.cpp dv/top/top_bench.cpp dv/top/top_host.cpp dv/top/top_traps.cpp dv/top/top_reset.cpp \
  dv/top/top_trap_corners.cpp dv/top/top_trap_entry.cpp \
  dv/top/top_axi.cpp dv/top/top_axi_cases.cpp dv/top/top_axi_words.cpp dv/top/top_axi_order.cpp \
  dv/top/top_core_words.cpp \
  dv/top/top_flags.cpp \
  dv/top/top_biquad_eq.cpp dv/top/top_permute_zip.cpp dv/top/top_cover_cases.cpp dv/top/top_lsu_rates.cpp \
  dv/top/top_rotator_corners.cpp dv/top/top_apb_map.cpp \
  dv/model/nvp_model.cpp dv/model/nvp_model_trap.cpp dv/programs/programs.cpp \
  dv/programs/random_program.cpp $(MODEL_UNITS_SRC)
TOP_INCLUDES := -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model -I$(CURDIR)/dv/programs -I$(CURDIR)/sw
# The run-time code and the harness are compiled with -O2. The cold code (the
# constructors and the coverage set-up, one function of some 15,000 points) is
# left unoptimized, because optimizing it took over ten minutes of one core.
TOP_FLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl -O2 --build-jobs 4 $(COVERAGE_FLAGS) \
  -CFLAGS "-std=c++17 $(TOP_INCLUDES)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0"

$(TOP_BIN): $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) $(TOP_SV) $(TOP_CPP) \
  $(wildcard dv/top/*.h dv/model/*.h dv/programs/*.h sw/*.h)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_FLAGS) -Mdir $(TOP_BUILD)/obj --top-module tb_top -f $(RTL_F) \
	  $(TOP_SV) $(TOP_CPP) -o ../Vtb_top > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/build.log; exit 1; }

# The main Makefile builds the testbench through $(TOP_BUILD)
.PHONY: test-top $(TOP_BUILD)
$(TOP_BUILD): $(TOP_BIN)

test-top: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/results.txt $(TOP_BUILD)/*.rc $(TOP_BUILD)/fft*_*.txt $(TOP_BUILD)/polar_db.txt \
	  $(TOP_BUILD)/biquad*_*.txt $(TOP_BUILD)/coverage
	@mkdir -p $(TOP_BUILD)/coverage
	@printf '%s\n' $(TOP_ORDER) | xargs -P $(JOBS) -I{} sh -c \
	  '$(TOP_BIN) +test={} +results=$(TOP_BUILD)/results.txt +coverage=$(TOP_BUILD)/coverage/{}.dat $(RUN_FLAGS) \
	   > $(TOP_BUILD)/{}.log 2>&1; echo $$? > $(TOP_BUILD)/{}.rc'
	@failed=0; for name in $(TOP_TESTS); do \
	  if [ "$$(cat $(TOP_BUILD)/$$name.rc 2>/dev/null)" = 0 ] && \
	     grep -q "TEST PASSED" $(TOP_BUILD)/$$name.log; then echo "PASS $$name"; \
	  else echo "FAIL $$name"; failed=1; fi; done; \
	  missing=$$($(TOP_BIN) +test=list | grep -vxF $(addprefix -e ,$(TOP_TESTS) $(TOP_EXTRA))); \
	  if [ -n "$$missing" ]; then echo "FAIL top-cases (not in TOP_TESTS:" $$missing")"; failed=1; fi; \
	  [ -f $(TOP_BUILD)/results.txt ] && cat $(TOP_BUILD)/results.txt; exit $$failed
