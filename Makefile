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

# Mutant copies and coverage builds differ from the plain build in a few modules, so the compiler
# cache hands them every other object file of the testbench.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
  export OBJCACHE := $(CCACHE)
  export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

UNIT_TBS := ctx cal stat grant rpt sur act pred

.PHONY: all lint test elab mutants mutants-draw formal coverage clean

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
# The rows rebuild from the compiler cache that the plain builds fill, so those come first. The
# equivalence proofs of waived rows take under a minute and run before the simulated rows.
mutants: $(BUILD)/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/unit_$(u)/Vtb)
	scripts/mutants.sh check
	scripts/mutants.sh equiv $(BUILD) $(JOBS)
	scripts/mutants.sh run $(BUILD) $(JOBS)

# FORMAL
# Bounded proofs at the small build, run beside each other. Each proof's depth is in its .sby file.
FORMAL_PROOFS := cal seal

formal:
	@mkdir -p $(BUILD)/formal
	scripts/formal.sh $(BUILD)/formal $(FORMAL_PROOFS)

# COVERAGE
# Line and branch coverage of the regression, without toggles, in a build of its own.
COV_FLAGS := --coverage-line --coverage-user dv/coverage/exclusions.vlt

$(BUILD)/cov/tb/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/tb/*.sv dv/tb/*.svh) $(TB_F) \
                         dv/coverage/exclusions.vlt
	@mkdir -p $(BUILD)/cov
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) -f $(RTL_F) $(CHECKERS) -f $(TB_F) --top-module tb_top \
	  --Mdir $(BUILD)/cov/tb -o Vtb_top > $(BUILD)/cov/tb.build.log 2>&1 || { tail -40 $(BUILD)/cov/tb.build.log; exit 1; }

define cov_unit_rule
$(BUILD)/cov/unit_$(1)/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/unit/$(1)/*.sv) \
                            dv/unit/$(1)/tb_$(1).f dv/coverage/exclusions.vlt
	@mkdir -p $(BUILD)/cov
	$(VERILATOR) $(VFLAGS) $(COV_FLAGS) -f dv/unit/$(1)/tb_$(1).f --top-module tb_$(1) \
	  --Mdir $(BUILD)/cov/unit_$(1) -o Vtb > $(BUILD)/cov/unit_$(1).build.log 2>&1 || { tail -40 $(BUILD)/cov/unit_$(1).build.log; exit 1; }
endef
$(foreach u,$(UNIT_TBS),$(eval $(call cov_unit_rule,$(u))))

coverage: $(BUILD)/cov/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/cov/unit_$(u)/Vtb)
	scripts/coverage.sh $(BUILD)/cov $(JOBS)

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT (outside the per-landing checks)
include syn/flow.mk
