# Seginus-DBA build and verification targets.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/sgn.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TB_F := dv/tb/tb.f

# Simulation builds run from random initial state with assertions on.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 --output-split 20000 -CFLAGS -O1 -MAKEFLAGS -j4

UNIT_TBS := ctx cal stat grant rpt sur act pred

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
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -f $(RTL_F) $(CHECKERS) -f $(TB_F) --top-module tb_top \
	  --Mdir $(BUILD)/tb -o Vtb_top > $(BUILD)/tb.build.log 2>&1 || { tail -40 $(BUILD)/tb.build.log; exit 1; }

define unit_rule
$(BUILD)/unit_$(1)/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/unit/$(1)/*.sv) dv/unit/$(1)/tb_$(1).f
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -f dv/unit/$(1)/tb_$(1).f --top-module tb_$(1) \
	  --Mdir $(BUILD)/unit_$(1) -o Vtb > $(BUILD)/unit_$(1).build.log 2>&1 || { tail -40 $(BUILD)/unit_$(1).build.log; exit 1; }
endef
$(foreach u,$(UNIT_TBS),$(eval $(call unit_rule,$(u))))

test: $(BUILD)/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/unit_$(u)/Vtb)
	scripts/run_tests.sh $(BUILD) $(JOBS)

# ELABORATION
elab:
	@mkdir -p $(BUILD)
	BUILD=$(BUILD) $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

# MUTANTS
# The equivalence proofs of waived rows run beside the simulated rows.
mutants:
	@mkdir -p $(BUILD)
	scripts/mutants.sh equiv $(BUILD) > $(BUILD)/mutants_equiv.log 2>&1 & \
	  equiv=$$!; \
	  scripts/mutants.sh run $(BUILD) $(MUTANT_JOBS); run=$$?; \
	  wait $$equiv; proof=$$?; \
	  cat $(BUILD)/mutants_equiv.log; \
	  test $$run -eq 0 -a $$proof -eq 0

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT (outside the per-landing checks)
include syn/flow.mk
