# Gate-level simulation of the synthesized netlist in Icarus, included by the main Makefile

IVERILOG ?= iverilog
VVP ?= vvp
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
STDCELL_MODEL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_CELL_MODELS := $(STDCELL_MODEL)/sg13g2_udp.v $(STDCELL_MODEL)/sg13g2_stdcell.v
GATE_FIR_SEED ?= 1
GATE_FIR_SAMPLES ?= 64
# The kernel takes about 2,250 cycles a sample and the image about 10,000
GATE_MAX_CYCLES ?= $(shell echo $$((15000 + 3000 * $(GATE_FIR_SAMPLES))))

# Same order as the control vector of tb_gate
GATE_CONTROL := cmd_ready_o res_valid_o pready_o pslverr_o s_axi_awready_o s_axi_wready_o \
  s_axi_bvalid_o s_axi_arready_o s_axi_rvalid_o irq_o

GATE_VVP := $(GATE_BUILD)/tb_gate.vvp
GATE_VECTORS := $(GATE_BUILD)/fir_$(GATE_FIR_SEED)_$(GATE_FIR_SAMPLES)
GATE_TIME := /usr/bin/time -f "%e s elapsed, %M KB peak"

.PHONY: gate-inputs gate-fir gate-reset gate-fir-rtl gate-force
gate-force:

# A netlist given by another path rebuilds the simulation
$(GATE_BUILD)/netlist.path: gate-force
	@mkdir -p $(@D)
	@echo "$(abspath $(GATE_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GATE_NETLIST))" > $@

gate-inputs:
	@[ -f $(GATE_NETLIST) ] || { echo "missing netlist $(GATE_NETLIST) (make synth writes it)"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) /usr/bin/time; do command -v $$tool > /dev/null \
	  || { echo "missing tool $$tool"; exit 1; }; done
	@for model in $(GATE_CELL_MODELS) $(MACRO_MODELS); do [ -f $$model ] \
	  || { echo "missing model $$model"; exit 1; }; done
	@grep -q '^module nvp_top(' $(GATE_NETLIST) || { echo "no module nvp_top in $(GATE_NETLIST)"; exit 1; }

# Flops and macro outputs behind every control output, for the report of gate-reset
$(GATE_BUILD)/gate_cones.vh: $(wildcard $(GATE_NETLIST)) $(GATE_BUILD)/netlist.path dv/gate/x_cone.py
	@mkdir -p $(@D)
	$(PYTHON) dv/gate/x_cone.py $(GATE_NETLIST) nvp_top $@.tmp \
	  $(foreach file,$(STDCELL_MODEL)/sg13g2_stdcell.v $(MACRO_MODELS),--library $(file)) \
	  $(GATE_CONTROL) > $(GATE_BUILD)/cones.log
	@mv $@.tmp $@

# The cell models' specify blocks are left out (-gno-specify), so the netlist runs
# with zero delay. FUNCTIONAL selects the macros' functional view.
$(GATE_VVP): $(wildcard $(GATE_NETLIST)) $(GATE_BUILD)/netlist.path dv/gate/tb_gate.sv $(GATE_BUILD)/gate_cones.vh
	@mkdir -p $(@D)
	$(GATE_TIME) -o $(GATE_BUILD)/compile.time $(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL \
	  -DGATE_CONES -I$(GATE_BUILD) -s tb_gate -o $@ dv/gate/tb_gate.sv $(GATE_NETLIST) \
	  $(GATE_CELL_MODELS) $(MACRO_MODELS) > $(GATE_BUILD)/compile.log 2>&1 \
	  || { grep -v 'ifnone with an edge' $(GATE_BUILD)/compile.log | tail -20; rm -f $@; exit 1; }
	@echo "iverilog: $$(cat $(GATE_BUILD)/compile.time)"

$(GATE_BUILD)/gate_vectors: dv/gate/gate_vectors.cpp $(MODEL_SRC) $(wildcard dv/model/*.h dv/programs/*.h)
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Idv/model -Idv/programs $(MODEL_SRC) dv/gate/gate_vectors.cpp -o $@

$(GATE_VECTORS)/commands.txt: $(GATE_BUILD)/gate_vectors
	@mkdir -p $(@D)
	$< $(@D) $(GATE_FIR_SEED) $(GATE_FIR_SAMPLES)

# A verdict needs TEST PASSED from the testbench, because vvp exits with 0 after $finish
define gate_verdict
	if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(1); then echo "PASS $@"; \
	  else grep -E "^ERROR|unknown|TEST FAILED" $(1) | head -40; echo "FAIL $@"; exit 1; fi
endef

GATE_FIR_LOG := $(GATE_BUILD)/fir_$(GATE_FIR_SEED)_$(GATE_FIR_SAMPLES)
gate-fir: gate-inputs $(GATE_VVP) $(GATE_VECTORS)/commands.txt
	@$(GATE_TIME) -o $(GATE_FIR_LOG).time $(VVP) -n $(GATE_VVP) +mode=fir +vectors=$(GATE_VECTORS) \
	  +max_cycles=$(GATE_MAX_CYCLES) +progress=500 > $(GATE_FIR_LOG).log 2>&1; rc=$$?; \
	  grep -E "^fir_q31|image written|kernel idle|utilization|^tb_gate" $(GATE_FIR_LOG).log; \
	  echo "vvp: $$(cat $(GATE_FIR_LOG).time)"; \
	$(call gate_verdict,$(GATE_FIR_LOG).log)

gate-reset: gate-inputs $(GATE_VVP)
	@$(GATE_TIME) -o $(GATE_BUILD)/reset.time $(VVP) -n $(GATE_VVP) +mode=reset \
	  > $(GATE_BUILD)/reset.log 2>&1; rc=$$?; \
	  grep -vE "^ERROR|TEST (PASSED|FAILED)|finish called" $(GATE_BUILD)/reset.log; \
	  echo "vvp: $$(cat $(GATE_BUILD)/reset.time)"; \
	$(call gate_verdict,$(GATE_BUILD)/reset.log)

# The same testbench and vectors on the RTL in Verilator, which shows that the port-only
# case passes before the netlist is blamed for a failure
GATE_RTL_BIN := $(GATE_BUILD)/rtl/Vtb_gate
$(GATE_RTL_BIN): $(RTL_SRC) $(RTL_F) dv/gate/tb_gate.sv
	@mkdir -p $(@D)
	@$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -Wno-lint -Wno-style -Irtl -O2 --build-jobs 2 -Mdir $(@D)/obj --top-module tb_gate \
	  -f $(RTL_F) dv/gate/tb_gate.sv -o ../Vtb_gate > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

gate-fir-rtl: $(GATE_RTL_BIN) $(GATE_VECTORS)/commands.txt
	@$(GATE_RTL_BIN) +mode=fir +vectors=$(GATE_VECTORS) +max_cycles=$(GATE_MAX_CYCLES) $(RUN_FLAGS) \
	  > $(GATE_BUILD)/rtl/fir.log 2>&1; rc=$$?; \
	  grep -E "^fir_q31|image written|kernel idle|utilization|^tb_gate" $(GATE_BUILD)/rtl/fir.log; \
	$(call gate_verdict,$(GATE_BUILD)/rtl/fir.log)
