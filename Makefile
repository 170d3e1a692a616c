# Seginus-DBA build and verification targets.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/sgn.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TB_F := dv/tb/tb.f

# Simulation builds run from random initial state with assertions on.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 --output-split 20000 -CFLAGS -O1 -MAKEFLAGS -j4

UNIT_TBS := ctx cal stat

.PHONY: all lint test elab mutants mutants-draw clean

all: lint test elab

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module sgn_top
	$(VERILATOR) --lint-only -Wall +define+SGN_SMALL -f $(RTL_F) --top-module sgn_top
	$(SLANG) -q -f $(RTL_F) --top sgn_top
	$(SLANG) -q -D SGN_SMALL -f $(RTL_F) --top sgn_top

# SIMULATION
$(BUILD)/tb/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/tb/*.sv dv/tb/*.svh) $(TB_F)
	$(VERILATOR) $(VFLAGS) -f $(RTL_F) $(CHECKERS) -f $(TB_F) --top-module tb_top \
	  --Mdir $(BUILD)/tb -o Vtb_top > $(BUILD)/tb.build.log 2>&1 || { tail -40 $(BUILD)/tb.build.log; exit 1; }

$(BUILD)/unit_%/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) dv/unit/%/tb_%.sv dv/unit/%/tb_%.f
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -f dv/unit/$*/tb_$*.f $(CHECKERS) --top-module tb_$* \
	  --Mdir $(BUILD)/unit_$* -o Vtb > $(BUILD)/unit_$*.build.log 2>&1 || { tail -40 $(BUILD)/unit_$*.build.log; exit 1; }

test: $(BUILD)/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/unit_$(u)/Vtb)
	scripts/run_tests.sh $(BUILD) $(JOBS)

# ELABORATION
elab:
	@mkdir -p $(BUILD)
	BUILD=$(BUILD) $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

# MUTANTS
mutants: $(BUILD)/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/unit_$(u)/Vtb)
	scripts/mutants.sh run $(BUILD)

clean:
	rm -rf $(BUILD)
