# Nyssa-VPU build and test
SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD := build
JOBS ?= $(shell nproc)

RTL_F := rtl/nvp.f
SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl -O2 --build-jobs 4
RUN_FLAGS := +verilator+rand+reset+2

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

.PHONY: all lint elab test unit-% clean
all: lint elab test

# Unit testbenches: dv/unit/NAME/tb.f names the sources, top module tb_NAME
$(BUILD)/unit/%/Vtb_%: dv/unit/%/tb.f $(wildcard rtl/*.sv rtl/*.svh dv/unit/*/*.sv dv/unit/*/*.svh)
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_$* -f dv/unit/$*/tb.f -o Vtb_$* > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/Vtb_%
	@$(BUILD)/unit/$*/Vtb_$* $(RUN_FLAGS) > $(BUILD)/unit/$*/run.log 2>&1; rc=$$?; \
	  tail -5 $(BUILD)/unit/$*/run.log; \
	  if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/unit/$*/run.log; then echo "PASS unit-$*"; \
	  else echo "FAIL unit-$*"; exit 1; fi

clean:
	rm -rf $(BUILD)
