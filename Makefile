# Nyssa-VPU build and test
SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD := build
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

RTL_F := rtl/nvp.f
RTL_SRC := $(wildcard rtl/*.sv rtl/*.svh)
# Every simulation build counts line, branch and cover-property hits, so that
# make coverage reads what make test leaves and needs no build of its own
COVERAGE_FLAGS := --coverage-line --coverage-user
SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl -O2 --build-jobs 4 $(COVERAGE_FLAGS)
RUN_FLAGS := +verilator+rand+reset+2

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
# Tests that fail today, each listed with its reason in the README's known issues
KNOWN_FAILURES := $(strip $(shell grep -v '^\#' dv/known_failures.txt 2>/dev/null | cut -d' ' -f1))

.PHONY: all lint elab test units model-test fir-accuracy biquad-accuracy biquad-eq-accuracy mutants \
  synth pnr pnr-unit pnr-irdrop pnr-drc pnr-drc-test clean coverage formal formal-proof formal-sim formal-induction
all: lint elab test

# Lint: Verilator -Wall and slang on the simulation build and on the shipped
# build. Verilator reads the PDK's SRAM models in their functional view
# (FUNCTIONAL, no specify blocks), slang takes them as black boxes.
PDK_ROOT ?= /opt/pdk
SRAM_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SRAM_MODEL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
MACRO_MODELS := $(SRAM_MODEL)/RM_IHPSG13_2P_64x32_c2.v \
  $(SRAM_MODEL)/RM_IHPSG13_1P_1024x32_c2_bm_bist.v \
  $(SRAM_MODEL)/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
  $(SRAM_MODEL)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_MODEL)/RM_IHPSG13_2P_core_behavioral_ideal.v
MACRO_LIBS := $(SRAM_LIB)/RM_IHPSG13_2P_64x32_c2_typ_1p20V_25C.lib \
  $(SRAM_LIB)/RM_IHPSG13_1P_1024x32_c2_bm_bist_typ_1p20V_25C.lib \
  $(SRAM_LIB)/RM_IHPSG13_1P_64x64_c2_bm_bist_typ_1p20V_25C.lib

lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/nvp_lint.vlt -f $(RTL_F) --top-module nvp_top
	@for model in $(MACRO_MODELS); do [ -f $$model ] || { echo "missing $$model"; exit 1; }; done
	$(VERILATOR) --lint-only -Wall -Irtl -DSYNTHESIS -DNVP_USE_MACROS -DFUNCTIONAL \
	  rtl/nvp_lint.vlt rtl/nvp_lint_shipped.vlt -f $(RTL_F) $(MACRO_MODELS) --top-module nvp_top
	$(SLANG) -q -Werror -f $(RTL_F) --top nvp_top
	$(SLANG) -q -Werror -DSYNTHESIS -DNVP_USE_MACROS --ignore-unknown-modules -f $(RTL_F) --top nvp_top
	@echo "lint clean"

# Elaboration of the shipped build: no latch, combinational loop, multiple or
# missing driver, no same-cycle path from an input to an output beyond those
# the specification lists, and the reset on asynchronous flop pins only
elab:
	@mkdir -p $(BUILD)/elab
	@for lib in $(MACRO_LIBS); do [ -f $$lib ] || { echo "missing $$lib"; exit 1; }; done
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log \
	  -p "read_liberty -lib $(MACRO_LIBS); script syn/elab.ys"
	@echo "elab clean: latches, loops, drivers, port paths and reset net"

# Unit testbenches: dv/unit/NAME/tb.f names the sources, top module tb_NAME.
# The pieces that several testbenches include are in dv/unit/common.
.SECONDEXPANSION:
$(BUILD)/unit/%/Vtb: dv/unit/%/tb.f $(RTL_SRC) $$(wildcard dv/unit/$$*/*.sv dv/unit/$$*/*.svh) \
  $(wildcard dv/unit/common/*.svh)
	@mkdir -p $(@D)
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_$* -f dv/unit/$*/tb.f -o Vtb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/Vtb
	@rm -f $(BUILD)/unit/$*/coverage.dat
	@$(BUILD)/unit/$*/Vtb $(RUN_FLAGS) +verilator+coverage+file+$(BUILD)/unit/$*/coverage.dat \
	  > $(BUILD)/unit/$*/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/unit/$*/run.log; then echo "PASS unit-$*"; \
	  else tail -5 $(BUILD)/unit/$*/run.log; echo "FAIL unit-$*"; exit 1; fi

units: $(foreach t,$(UNIT_TESTS),$(BUILD)/unit/$(t)/Vtb)

# binary32 vectors with SoftFloat results, made again on every run so that a
# missing softfloatpy fails the test instead of leaving old vectors in use
.PHONY: fma-vectors
fma-vectors:
	@mkdir -p $(BUILD)/unit/fma
	@rm -f $(BUILD)/unit/fma/vectors.txt
	@$(PYTHON) dv/unit/fma/make_vectors.py $(BUILD)/unit/fma/vectors.txt.tmp \
	  && mv $(BUILD)/unit/fma/vectors.txt.tmp $(BUILD)/unit/fma/vectors.txt

unit-fma: fma-vectors

-include dv/top/top.mk

# Reference model self-test
MODEL_SRC := dv/model/nvp_model.cpp dv/model/nvp_model_trap.cpp dv/programs/programs.cpp \
  dv/programs/random_program.cpp $(MODEL_UNITS_SRC)
MODEL_TEST_SRC := dv/model/test_model.cpp dv/model/test_binary32.cpp dv/model/test_model_perm.cpp \
  dv/model/test_model_rot.cpp dv/model/test_model_biquad.cpp
$(BUILD)/model/test_model: $(MODEL_SRC) $(MODEL_TEST_SRC) $(wildcard dv/model/*.h dv/programs/*.h)
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Idv/model -Idv/programs $(MODEL_SRC) $(MODEL_TEST_SRC) -o $@

# The binary32 vectors come from softfloatpy at test time, so a missing package fails the test
model-test: $(BUILD)/model/test_model
	@$(PYTHON) dv/model/binary32_vectors.py $(BUILD)/model/binary32_vectors.txt > $(BUILD)/model/vectors.log 2>&1 \
	  || { tail -5 $(BUILD)/model/vectors.log; echo "FAIL model-test"; exit 1; }
	@$< $(BUILD)/model > $(BUILD)/model/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/model/run.log; then echo "PASS model-test"; \
	  else tail -5 $(BUILD)/model/run.log; echo "FAIL model-test"; exit 1; fi

# The model's rotator against double precision
$(BUILD)/model/rotator_accuracy: dv/model/rotator_accuracy.cpp $(MODEL_SRC) $(wildcard dv/model/*.h dv/programs/*.h)
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Idv/model -Idv/programs $(MODEL_SRC) dv/model/rotator_accuracy.cpp -o $@

rotator-accuracy: $(BUILD)/model/rotator_accuracy
	@$< > $(BUILD)/model/rotator_accuracy.log 2>&1; rc=$$?; grep -E '^V|FAIL' $(BUILD)/model/rotator_accuracy.log; \
	  if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/model/rotator_accuracy.log; then echo "PASS rotator-accuracy"; \
	  else echo "FAIL rotator-accuracy"; exit 1; fi

# Accuracy of the design's FIR output (written by the top-level fir case)
fir-accuracy:
	@$(PYTHON) dv/programs/fir_accuracy.py $(TOP_BUILD) > $(TOP_BUILD)/fir_accuracy.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/fir_accuracy.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS fir-accuracy"; else echo "FAIL fir-accuracy"; exit 1; fi

# Accuracy of the design's biquad output (written by the top-level biquad case)
biquad-accuracy:
	@$(PYTHON) dv/programs/biquad_accuracy.py $(TOP_BUILD) > $(TOP_BUILD)/biquad_accuracy.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/biquad_accuracy.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS biquad-accuracy"; else echo "FAIL biquad-accuracy"; exit 1; fi

# The same for the equalizer kernel (written by the top-level biquad_eq case)
biquad-eq-accuracy:
	@$(PYTHON) dv/programs/biquad_accuracy.py $(TOP_BUILD) --prefix biquad_eq \
	  > $(TOP_BUILD)/biquad_eq_accuracy.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/biquad_eq_accuracy.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS biquad-eq-accuracy"; else echo "FAIL biquad-eq-accuracy"; exit 1; fi

# Accuracy of the FFT and polar programs against NumPy, on the design's output
# (written by the top-level cases) and on the model's (written by model-test)
SPECTRAL_TOP_CHECKS := fft-accuracy polar-accuracy
SPECTRAL_CHECKS := $(SPECTRAL_TOP_CHECKS) rotator-accuracy fft-accuracy-model polar-accuracy-model
.PHONY: $(SPECTRAL_CHECKS)
define accuracy
	@$(PYTHON) dv/programs/$(1) $(2) > $(2)/$@.log 2>&1; rc=$$?; cat $(2)/$@.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS $@"; else echo "FAIL $@"; exit 1; fi
endef
fft-accuracy:
	$(call accuracy,fft_accuracy.py,$(TOP_BUILD))
polar-accuracy:
	$(call accuracy,polar_accuracy.py,$(TOP_BUILD))
fft-accuracy-model:
	$(call accuracy,fft_accuracy.py,$(BUILD)/model)
polar-accuracy-model:
	$(call accuracy,polar_accuracy.py,$(BUILD)/model)

# All tests; prints one PASS or FAIL line per test and a closing count
test:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -j$(JOBS) -k units $(TOP_BUILD) $(BUILD)/model/test_model \
	  $(BUILD)/model/rotator_accuracy > $(BUILD)/test-build.log 2>&1 || true
	@rm -f $(BUILD)/test-results.txt $(BUILD)/unit-*.result; \
	printf '%s\n' $(UNIT_TESTS) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory -s unit-{} 2>&1 | grep -E "^(PASS|FAIL) " > $(BUILD)/unit-{}.result \
	   || echo "FAIL unit-{}" > $(BUILD)/unit-{}.result' & units_pid=$$!; \
	if [ -n "$(TOP_BUILD)" ]; then $(MAKE) --no-print-directory -s test-top > $(BUILD)/test-top.log 2>&1; rc=$$?; fi; \
	wait $$units_pid; \
	for t in $(UNIT_TESTS); do cat $(BUILD)/unit-$$t.result 2>/dev/null >> $(BUILD)/test-results.txt \
	  || echo "FAIL unit-$$t (no result)" >> $(BUILD)/test-results.txt; done; \
	if [ -n "$(TOP_BUILD)" ]; then \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/test-top.log >> $(BUILD)/test-results.txt; \
	  if [ $$rc -ne 0 ] && ! grep -q '^FAIL ' $(BUILD)/test-top.log; then echo "FAIL test-top (did not run)" >> $(BUILD)/test-results.txt; fi; \
	  $(MAKE) --no-print-directory -s fir-accuracy 2>&1 | grep -E '^(PASS|FAIL) ' >> $(BUILD)/test-results.txt \
	    || echo "FAIL fir-accuracy" >> $(BUILD)/test-results.txt; \
	  $(MAKE) --no-print-directory -s biquad-accuracy 2>&1 | grep -E '^(PASS|FAIL) ' >> $(BUILD)/test-results.txt \
	    || echo "FAIL biquad-accuracy" >> $(BUILD)/test-results.txt; \
	  $(MAKE) --no-print-directory -s biquad-eq-accuracy 2>&1 | grep -E '^(PASS|FAIL) ' >> $(BUILD)/test-results.txt \
	    || echo "FAIL biquad-eq-accuracy" >> $(BUILD)/test-results.txt; \
	  for t in $(SPECTRAL_TOP_CHECKS); do $(MAKE) --no-print-directory -s $$t 2>&1 | grep -E '^(PASS|FAIL) ' \
	    >> $(BUILD)/test-results.txt || echo "FAIL $$t" >> $(BUILD)/test-results.txt; done; fi; \
	$(MAKE) --no-print-directory -s model-test 2>&1 | grep -E '^(PASS|FAIL) ' >> $(BUILD)/test-results.txt \
	  || echo "FAIL model-test" >> $(BUILD)/test-results.txt; \
	for t in $(filter-out $(SPECTRAL_TOP_CHECKS),$(SPECTRAL_CHECKS)); do \
	  $(MAKE) --no-print-directory -s $$t 2>&1 | grep -E '^(PASS|FAIL) ' >> $(BUILD)/test-results.txt \
	    || echo "FAIL $$t" >> $(BUILD)/test-results.txt; done; \
	known=" $(KNOWN_FAILURES) "; pass=0; fail=0; xfail=0; \
	while read -r verdict name rest; do \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass+1)); echo "PASS $$name"; \
	  elif [[ "$$known" == *" $$name "* ]]; then xfail=$$((xfail+1)); echo "FAIL $$name (known issue)"; \
	  else fail=$$((fail+1)); echo "FAIL $$name $$rest"; fi; \
	done < $(BUILD)/test-results.txt; \
	echo "$$xfail known failures, listed in the README"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$pass -gt 0 ] && [ $$fail -eq 0 ]

# Formal: SymbiYosys tasks on the two-lane harness of dv/formal, then the
# same properties as assertions in a random Verilator run of the harness. An
# undecided or timed-out task counts as a failure.
SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TASKS := pdr read write squash places lanes abort reach
FORMAL_SV := $(wildcard dv/formal/*.sv)

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/results.txt; start=$$(date +%s); \
	$(MAKE) --no-print-directory -s formal-proof; \
	$(MAKE) --no-print-directory -s formal-sim 2>&1 | tee $(FORMAL_BUILD)/sim.txt | grep -v -E '^(PASS|FAIL) '; \
	grep -E '^(PASS|FAIL) ' $(FORMAL_BUILD)/sim.txt >> $(FORMAL_BUILD)/results.txt \
	  || echo "FAIL formal-sim" >> $(FORMAL_BUILD)/results.txt; \
	cat $(FORMAL_BUILD)/results.txt; \
	pass=$$(grep -c '^PASS ' $(FORMAL_BUILD)/results.txt); fail=$$(grep -c '^FAIL ' $(FORMAL_BUILD)/results.txt); \
	echo "formal took $$(( $$(date +%s) - start )) s"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$pass -gt 0 ] && [ $$fail -eq 0 ]

# One line per task in results.txt, from the status sby leaves in its folder,
# with the task's wall-clock time.
formal-proof: dv/formal/formal.sby $(FORMAL_SV) $(RTL_SRC)
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P 4 -I{} sh -c \
	  'cd dv/formal && $(SBY) -f -d $(CURDIR)/$(FORMAL_BUILD)/{} formal.sby {} > $(CURDIR)/$(FORMAL_BUILD)/{}.log 2>&1; true'
	@for t in $(FORMAL_TASKS); do status=$$(cat $(FORMAL_BUILD)/$$t/status 2>/dev/null | cut -d' ' -f1); \
	  took=$$(grep -o 'Elapsed clock time.*([0-9]*)' $(FORMAL_BUILD)/$$t.log 2>/dev/null | grep -o '([0-9]*)' | tr -d '()'); \
	  if [ "$$status" = PASS ]; then echo "PASS formal-$$t ($${took} s)" >> $(FORMAL_BUILD)/results.txt; \
	  else echo "FAIL formal-$$t ($${status:-no status}, see $(FORMAL_BUILD)/$$t.log)" >> $(FORMAL_BUILD)/results.txt; fi; done

# Unbounded proof of the read and write properties, one sby task per property
# of dv/formal/induction.sby, on three builds of the harness: traps tied off,
# traps without ABORT, and traps with ABORT. Its tasks together take far
# longer than make formal, which leaves it out. FORMAL_JOBS sets how many
# tasks run at once.
FORMAL_JOBS ?= 2
INDUCTION_TASKS := $(shell sed -n '/^\[tasks\]/,/^$$/{/^[a-z]/s/ .*//p}' dv/formal/induction.sby)

INDUCTION_IL := $(FORMAL_BUILD)/induction.il $(FORMAL_BUILD)/induction_traps.il $(FORMAL_BUILD)/induction_abort.il

$(INDUCTION_IL): $(FORMAL_BUILD)/%.il: dv/formal/%.ys $(FORMAL_SV) $(RTL_SRC)
	@mkdir -p $(@D)
	@cd dv/formal && $(YOSYS) -q -l $(CURDIR)/$(FORMAL_BUILD)/$*_il.log \
	  -p "script $*.ys; write_rtlil $(CURDIR)/$@"

formal-induction: $(INDUCTION_IL) dv/formal/induction.sby
	@rm -f $(FORMAL_BUILD)/induction.txt; start=$$(date +%s); \
	printf '%s\n' $(INDUCTION_TASKS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'cd dv/formal && $(SBY) -f -d $(CURDIR)/$(FORMAL_BUILD)/induction_{} induction.sby {} \
	  > $(CURDIR)/$(FORMAL_BUILD)/induction_{}.log 2>&1; true'; \
	for t in $(INDUCTION_TASKS); do status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/induction_$$t/status 2>/dev/null); \
	  took=$$(grep -o 'Elapsed clock time.*([0-9]*)' $(FORMAL_BUILD)/induction_$$t.log 2>/dev/null | grep -o '([0-9]*)' | tr -d '()'); \
	  cpu=$$(grep -o 'Elapsed process time.*([0-9]*)' $(FORMAL_BUILD)/induction_$$t.log 2>/dev/null | grep -o '([0-9]*)' | tr -d '()'); \
	  if [ "$$status" = PASS ]; then echo "PASS induction-$$t ($${took} s, $${cpu} s of processor time)"; \
	  else echo "FAIL induction-$$t ($${status:-no status}, see $(FORMAL_BUILD)/induction_$$t.log)"; fi; \
	done | tee $(FORMAL_BUILD)/induction.txt; \
	echo "formal-induction took $$(( $$(date +%s) - start )) s"; \
	! grep -q '^FAIL ' $(FORMAL_BUILD)/induction.txt

# formal-sim runs the harness at the window of the proofs (two slots) and at
# the shipped window of 16
FORMAL_SIM_WINDOWS := 2 16

$(FORMAL_BUILD)/sim%/Vtb: dv/formal/tb.f $(FORMAL_SV) $(RTL_SRC)
	@mkdir -p $(@D)
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_formal -f dv/formal/tb.f \
	  +define+NVP_WINDOW_DEPTH=$* -o Vtb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# The run goes on past a failed assertion and lists every one that failed
formal-sim: $(foreach w,$(FORMAL_SIM_WINDOWS),$(FORMAL_BUILD)/sim$(w)/Vtb)
	@status=0; for w in $(FORMAL_SIM_WINDOWS); do dir=$(FORMAL_BUILD)/sim$$w; \
	  $$dir/Vtb $(RUN_FLAGS) +verilator+error+limit+100000000 +verilator+coverage+file+$$dir/coverage.dat \
	  > $$dir/run.log 2>&1; rc=$$?; \
	  failed=$$(grep -o 'Assertion failed in [^:]*' $$dir/run.log | sort | uniq -c); \
	  if [ $$rc -eq 0 ] && [ -z "$$failed" ] && grep -q "TEST PASSED" $$dir/run.log; then \
	    echo "PASS formal-sim-window$$w"; \
	  else echo "$$failed"; grep -E "TEST FAILED|%Error" $$dir/run.log | grep -v Assertion | head -3; \
	    echo "FAIL formal-sim-window$$w"; status=1; fi; done; exit $$status

# Coverage of the shipped RTL over the unit and top-level tests, read from the
# files that make test leaves. A missing file fails, so make test runs first.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_FILES := $(foreach t,$(UNIT_TESTS),$(BUILD)/unit/$(t)/coverage.dat) \
  $(foreach t,$(TOP_TESTS),$(TOP_BUILD)/coverage/$(t).dat)
coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@$(PYTHON) dv/coverage/report.py dv/coverage/exclusions.tsv $(COVERAGE_BUILD)/missed.txt $(COVERAGE_FILES) \
	  | tee $(COVERAGE_BUILD)/report.txt; exit $${PIPESTATUS[0]}

# Mutants of the units whose own tests pass
MUTANT_UNITS ?= cmdq loop issue trap vrf mac lsu tcm count fma cordic perm
mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

# Synthesis of the shipped build by the OpenROAD flow, then timing by
# OpenROAD's OpenSTA at the slow corner (outside CI). The flow writes under
# build/orfs.
FLOW_HOME ?= /opt/orfs/flow
OPENROAD ?= openroad
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_RESULTS := $(BUILD)/orfs/results/ihp-sg13g2/nvp/base
SYN_REPORTS := $(BUILD)/synth
# Slack in ns that a path between units keeps for each route between placed
# units, from the architecture document, section "Timing between units"
WIRE_ALLOWANCE := 2.0
STDCELL_SLOW_LIB := $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
STDCELL_LEFS := $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_tech.lef \
  $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef
MACRO_LEFS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_2P_64x32_c2.lef \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_1024x32_c2_bm_bist.lef \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_64x64_c2_bm_bist.lef
MACRO_SLOW_LIBS := $(SRAM_LIB)/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib \
  $(SRAM_LIB)/RM_IHPSG13_1P_1024x32_c2_bm_bist_slow_1p08V_125C.lib \
  $(SRAM_LIB)/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib

# make synth UNIT=nvp_lsu synthesizes one unit alone through the same flow
# and config, in its own folder, and prints its cells as flops and the rest.
# NVP_PARAMS="Lanes 2" builds it at reduced size.
UNIT ?=
NVP_PARAMS ?=
# One work folder per unit and parameter set, because the flow keeps its results
# when only the parameters change
UNIT_SIZE := $(UNIT)$(if $(strip $(NVP_PARAMS)),-$(subst $(eval) ,_,$(strip $(NVP_PARAMS))))
ifneq ($(UNIT),)
UNIT_WORK := $(CURDIR)/$(BUILD)/orfs-$(UNIT_SIZE)
synth:
	@grep -q "^module $(UNIT)\b" rtl/$(UNIT).sv 2>/dev/null || { echo "no unit $(UNIT) in rtl/"; exit 1; }
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=2 \
	  DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) WORK_HOME=$(UNIT_WORK) synth
	$(PYTHON) syn/unit_cells.py $(UNIT) $(UNIT_WORK)/reports/ihp-sg13g2/$(UNIT)/base/synth_stat.txt
else
synth:
	@for file in $(STDCELL_SLOW_LIB) $(MACRO_SLOW_LIBS) $(STDCELL_LEFS) $(MACRO_LEFS); do \
	  [ -f $$file ] || { echo "missing $$file"; exit 1; }; done
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=2 synth
	@rm -rf $(SYN_REPORTS) && mkdir -p $(SYN_REPORTS)
	NVP_NETLIST=$(SYN_RESULTS)/1_2_yosys.v NVP_SDC=syn/nvp.sdc NVP_REPORT_DIR=$(SYN_REPORTS) \
	  NVP_WIRE_ALLOWANCE=$(WIRE_ALLOWANCE) \
	  NVP_SLOW_LIBS="$(STDCELL_SLOW_LIB) $(MACRO_SLOW_LIBS)" NVP_LEFS="$(STDCELL_LEFS) $(MACRO_LEFS)" \
	  $(OPENROAD) -no_init -no_splash -exit syn/timing.tcl > $(SYN_REPORTS)/timing.log 2>&1 \
	  || { tail -20 $(SYN_REPORTS)/timing.log; exit 1; }
	$(PYTHON) syn/synth_report.py $(SYN_REPORTS)
endif

# Layout by the OpenROAD flow (outside CI). make pnr lays out every unit at the
# size below, then runs the synthesized netlist of make synth from X through
# reset and through one FIR sample in Icarus, and fails if any of these fails.
# Units past about 40,000 cells at full size are laid out at reduced size, the
# lane-parallel units at two lanes and nvp_issue at two lanes and eight
# registers. make pnr UNIT=nvp_count lays out one unit at its size here, and
# NVP_PARAMS= on the command line gives another (NVP_PARAMS= alone is full
# size). The flow writes under build/pnr-<unit>[-<parameters>].
PNR_UNITS := nvp_count nvp_trap nvp_cmdq nvp_loop nvp_tcm nvp_issue nvp_vrf nvp_mac nvp_fma \
  nvp_cordic nvp_perm nvp_lsu
PNR_SIZE_nvp_issue := Lanes 2 Regs 8
PNR_SIZE_nvp_vrf := Lanes 2
PNR_SIZE_nvp_mac := Lanes 2
PNR_SIZE_nvp_fma := Lanes 2
PNR_SIZE_nvp_cordic := Lanes 2
PNR_SIZE_nvp_perm := Lanes 2
PNR_SIZE_nvp_lsu := Lanes 2
PNR_PARAMS = $(if $(filter command line environment,$(origin NVP_PARAMS)),$(NVP_PARAMS),$(PNR_SIZE_$(UNIT)))
PNR_SUMMARY := $(BUILD)/pnr-summary.txt

PNR_WORK = $(CURDIR)/$(BUILD)/pnr-$(UNIT_SIZE)
# Lines that use FLOW_MAKE start with +, because make only runs a line under -n
# and hands it the jobserver when $(MAKE) is written in it directly.
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT) WORK_HOME=$(PNR_WORK) NVP_PARAMS="$(NVP_PARAMS)"
ifneq ($(UNIT),)
pnr:
	+$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT) NVP_PARAMS="$(PNR_PARAMS)"
else
# Every step runs even after a failure, and the summary lists each verdict
pnr:
	@mkdir -p $(BUILD) && rm -f $(PNR_SUMMARY)
	+@$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) \
	  NVP_PARAMS="$(PNR_SIZE_$(unit))" PNR_VERDICTS=$(PNR_SUMMARY) || echo "FAIL pnr $(unit) ($(or $(PNR_SIZE_$(unit)),full size))" \
	  >> $(PNR_SUMMARY);)
	+@$(MAKE) --no-print-directory gate-reset || echo "FAIL gate-reset" >> $(PNR_SUMMARY)
	+@$(MAKE) --no-print-directory gate-fir GATE_FIR_SAMPLES=1 || echo "FAIL gate-fir" >> $(PNR_SUMMARY)
	@echo "make pnr:"; cat $(PNR_SUMMARY)
	@if grep -q "^FAIL" $(PNR_SUMMARY); then echo "FAIL pnr"; exit 1; fi
	@echo "PASS pnr"
endif

pnr-unit:
	@[ -n "$(UNIT)" ] || { echo "make pnr-unit needs UNIT=<module>"; exit 1; }
	@grep -q "^module $(UNIT)\b" rtl/$(UNIT).sv 2>/dev/null || { echo "no unit $(UNIT) in rtl/"; exit 1; }
	+$(FLOW_MAKE) NUM_CORES=$(JOBS) finish
	+$(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report run > /dev/null
	+$(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=pnr_timing run > /dev/null
	@set -o pipefail; $(PYTHON) syn/pnr_report.py $(UNIT) $(PNR_WORK) | tee -a $(or $(PNR_VERDICTS),/dev/null)

# Where the detailed routing violations of a layout lie (outside CI): make pnr-drc
# UNIT=nvp_tcm, with REPORT= for another DRC report and DB= for another database.
# By default it reads the final DRC report of detailed routing, else the latest
# one written between iterations, and the global route's database. A layout of
# another worktree is read with PNR_WORK=<its build/pnr-<unit> folder>.
DRC_REPORTS = $(PNR_WORK)/reports/ihp-sg13g2/$(UNIT)/base
DB ?= $(PNR_WORK)/results/ihp-sg13g2/$(UNIT)/base/5_1_grt.odb
DRC_BUILD = $(BUILD)/drc-$(UNIT_SIZE)
pnr-drc:
	@[ -n "$(UNIT)" ] || { echo "make pnr-drc needs UNIT=<module>"; exit 1; }
	@mkdir -p $(DRC_BUILD)
	@report="$(REPORT)"; if [ -z "$$report" ]; then report=$(DRC_REPORTS)/5_route_drc.rpt; \
	  [ -f $$report ] || report=$$(ls -v $(DRC_REPORTS)/5_route_drc.rpt-*.rpt 2>/dev/null | tail -1); fi; \
	  [ -f "$$report" ] || { echo "FAIL drc summary: no DRC report $${report:-in $(DRC_REPORTS)}"; exit 1; }; \
	  NVP_DB=$(DB) NVP_LAYOUT=$(DRC_BUILD)/layout.txt $(OPENROAD) -no_init -no_splash -exit -threads 1 \
	    syn/drc_summary.tcl > $(DRC_BUILD)/layout.log 2>&1 \
	    || { tail -5 $(DRC_BUILD)/layout.log; echo "FAIL drc summary: cannot read $(DB)"; exit 1; }; \
	  $(PYTHON) syn/drc_summary.py $$report $(DRC_BUILD)/layout.txt | tee $(DRC_BUILD)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# The reader on a four-bank layout built in seconds from syn/bank_macros.tcl and
# syn/pdn.tcl, with a hand-written report whose comments give each violation's class
DRC_TEST_BUILD := $(BUILD)/drc-test
pnr-drc-test:
	@mkdir -p $(DRC_TEST_BUILD)
	@NVP_ROOT=$(CURDIR) NVP_TEST_DIR=syn/drc_test NVP_DB=$(DRC_TEST_BUILD)/banks.odb FLOW_HOME=$(FLOW_HOME) \
	  PDK_ROOT=$(PDK_ROOT) $(OPENROAD) -no_init -no_splash -exit -threads 1 syn/drc_test/layout.tcl \
	  > $(DRC_TEST_BUILD)/layout.log 2>&1 || { tail -5 $(DRC_TEST_BUILD)/layout.log; echo "FAIL pnr-drc-test"; exit 1; }
	@NVP_DB=$(DRC_TEST_BUILD)/banks.odb NVP_LAYOUT=$(DRC_TEST_BUILD)/layout.txt $(OPENROAD) -no_init -no_splash \
	  -exit -threads 1 syn/drc_summary.tcl > $(DRC_TEST_BUILD)/dump.log 2>&1 \
	  || { tail -5 $(DRC_TEST_BUILD)/dump.log; echo "FAIL pnr-drc-test"; exit 1; }
	@$(PYTHON) syn/drc_summary.py syn/drc_test/drc.rpt $(DRC_TEST_BUILD)/layout.txt > $(DRC_TEST_BUILD)/summary.txt \
	  || { cat $(DRC_TEST_BUILD)/summary.txt; echo "FAIL pnr-drc-test"; exit 1; }
	@$(PYTHON) syn/drc_test/check.py syn/drc_test/drc.rpt $(DRC_TEST_BUILD)/layout.txt

# Static IR drop of a finished layout (outside CI): make pnr-irdrop UNIT=nvp_cordic
# NVP_PARAMS="Lanes 2" after make pnr. Power is taken at the typical corner with
# every data net switching NVP_ACTIVITY times a cycle, and NVP_IR_SOURCES=ring feeds
# the unit from its core ring only (see syn/ir_drop.tcl).
NVP_ACTIVITY ?= 0.2
NVP_IR_SOURCES ?= pins
pnr-irdrop:
	@[ -n "$(UNIT)" ] || { echo "make pnr-irdrop needs UNIT=<module>"; exit 1; }
	@[ -f $(PNR_WORK)/results/ihp-sg13g2/$(UNIT)/base/6_final.odb ] || { echo "no finished layout in $(PNR_WORK)"; exit 1; }
	+$(FLOW_MAKE) NUM_CORES=1 CORNERS=typ NVP_ACTIVITY=$(NVP_ACTIVITY) NVP_IR_SOURCES=$(NVP_IR_SOURCES) \
	  RUN_SCRIPT=$(CURDIR)/syn/ir_drop.tcl RUN_LOG_NAME_STEM=ir_drop_$(NVP_IR_SOURCES) run > /dev/null
	@grep -E '^(nvp |Total  |Sequential|Combinational|Clock  |Net  |Total power|Worstcase|Average IR|Percentage)' \
	  $(PNR_WORK)/logs/ihp-sg13g2/$(UNIT)/base/ir_drop_$(NVP_IR_SOURCES).log

clean:
	rm -rf $(BUILD)

# Gate-level simulation of the synthesized netlist (outside CI)
-include dv/gate/gate.mk
