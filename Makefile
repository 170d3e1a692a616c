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

# Simulation builds run from random initial state with assertions on. Verilator writes the C++ and
# a make of our own compiles it, so that every build shares the job slots of the calling make. The
# model is compiled at SIM_OPT and its one-time set-up code without optimisation. The generated files
# are compiled in eight groups, because every file parses the model's headers, which took half the
# compile time of the top level when each of its 431 files was compiled alone.
VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 --output-split 20000 --output-groups 8
SIM_OPT ?= -O1
TOP_OPT ?= -O2
SIM_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# Stage timer. Prints the wall, user and system seconds of the command that follows, with its start
# time, as one "time:" line that .ci/run sums per stage.
stage_time = TIMEFORMAT="time: $(1): %0R s wall, %0U s user, %0S s system, from $$(date +%s)"; time

# Model build: output folder, top module, binary name, sources and flags
define verilate
	@mkdir -p $(dir $(1))
	+@$(call stage_time,build $(1)) { \
	  $(VERILATOR) $(VFLAGS) $(4) --top-module $(2) --Mdir $(1) -o $(3) > $(1).build.log 2>&1 && \
	  $(MAKE) -s -C $(1) -f V$(2).mk -f $(CURDIR)/scripts/verilated_large.mk OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 \
	    $(SIM_JOBS) >> $(1).build.log 2>&1 || \
	  { tail -40 $(1).build.log; false; }; }
endef

# The compiler cache serves the Verilator runtime to every build with the same flags, and a rebuild
# whatever objects an edit leaves alone.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
  export OBJCACHE := $(CCACHE)
  export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

UNIT_TBS := ctx cal stat grant rpt sur act pred gtd
UNIT_COMMON := $(wildcard dv/unit/common/*.sv dv/unit/common/*.svh)

.PHONY: all lint test long elab mutants mutants-draw formal coverage clean

all: lint test elab

# LINT
lint:
	$(call stage_time,lint) { \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module sgn_top && \
	  $(VERILATOR) --lint-only -Wall +define+SGN_SMALL -f $(RTL_F) --top-module sgn_top && \
	  $(SLANG) -q -f $(RTL_F) --top sgn_top && \
	  $(SLANG) -q -D SGN_SMALL -f $(RTL_F) --top sgn_top; }

# SIMULATION
# Plain builds serve single runs and make long.
$(BUILD)/tb/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/tb/*.sv dv/tb/*.svh) $(TB_F) \
                     $(UNIT_COMMON)
	$(call verilate,$(BUILD)/tb,tb_top,Vtb_top,-f $(RTL_F) $(CHECKERS) -f $(TB_F))

define unit_rule
$(BUILD)/unit_$(1)/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/unit/$(1)/*.sv dv/unit/$(1)/*.svh) \
                        $(UNIT_COMMON) dv/unit/$(1)/tb_$(1).f
	$$(call verilate,$(BUILD)/unit_$(1),tb_$(1),Vtb,-f dv/unit/$(1)/tb_$(1).f)
endef
$(foreach u,$(UNIT_TBS),$(eval $(call unit_rule,$(u))))

# COVERAGE BUILDS
# The regression runs on these, with line and branch coverage and assertions on, but no toggles.
COV_FLAGS := --coverage-line --coverage-user dv/coverage/exclusions.vlt

# The top-level models, plain and coverage, are compiled at TOP_OPT, because their runs take most of
# the processor time of continuous integration.
$(BUILD)/tb/Vtb_top $(BUILD)/cov/tb/Vtb_top: SIM_OPT = $(TOP_OPT)

$(BUILD)/cov/tb/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/tb/*.sv dv/tb/*.svh) $(TB_F) \
                         $(UNIT_COMMON) dv/coverage/exclusions.vlt
	$(call verilate,$(BUILD)/cov/tb,tb_top,Vtb_top,$(COV_FLAGS) -f $(RTL_F) $(CHECKERS) -f $(TB_F))

define cov_unit_rule
$(BUILD)/cov/unit_$(1)/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/unit/$(1)/*.sv dv/unit/$(1)/*.svh) \
                            $(UNIT_COMMON) dv/unit/$(1)/tb_$(1).f dv/coverage/exclusions.vlt
	$$(call verilate,$(BUILD)/cov/unit_$(1),tb_$(1),Vtb,$(COV_FLAGS) -f dv/unit/$(1)/tb_$(1).f)
endef
$(foreach u,$(UNIT_TBS),$(eval $(call cov_unit_rule,$(u))))

# The grant bench also runs at the small build, whose ONU tables the proofs and gate-level benches use.
$(BUILD)/cov/unit_grant_small/Vtb: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/unit/grant/*.sv) \
                                   $(UNIT_COMMON) dv/unit/grant/tb_grant.f dv/coverage/exclusions.vlt
	$(call verilate,$(BUILD)/cov/unit_grant_small,tb_grant,Vtb,$(COV_FLAGS) +define+SGN_SMALL -f dv/unit/grant/tb_grant.f)

COV_BINARIES := $(BUILD)/cov/tb/Vtb_top $(foreach u,$(UNIT_TBS),$(BUILD)/cov/unit_$(u)/Vtb) \
                $(BUILD)/cov/unit_grant_small/Vtb

# REGRESSION AND COVERAGE
# The regression runs once, on the coverage builds. Its logs go to $(BUILD)/logs, where the mutant
# stage looks for the runs without a fault, and its data to $(BUILD)/cov/data for the report. A run
# on a coverage build takes about twice the processor time of one on the plain build, so the rows
# marked plain, long runs whose lines the other tests reach, run on the plain build and give no data.
test: $(COV_BINARIES) $(BUILD)/tb/Vtb_top
	rm -rf $(BUILD)/cov/data
	$(call stage_time,test runs) \
	  COVERAGE_DIR=$(BUILD)/cov/data LOGS=$(BUILD)/logs PLAIN_BUILD=$(BUILD) TEST_LIMIT=2400 \
	  scripts/run_tests.sh $(BUILD)/cov $(JOBS)

coverage: test
	$(call stage_time,coverage) scripts/coverage.sh $(BUILD)/cov

# LONG RUNS
# Runs whose length is itself a target's measurement, on the plain build and outside continuous
# integration: 2,000 frames of surplus_random on two seeds and of fixed_guarantee and
# ingest_guarantee, and 1,000 frames of surplus_fairness. The regression runs each of them shorter
# on the same seeds.
long: $(BUILD)/tb/Vtb_top
	REGRESS=dv/tests/regress_long.txt TEST_LIMIT=7200 scripts/run_tests.sh $(BUILD) $(JOBS)

# ELABORATION
# Yosys runs on one thread, because its parallel opt_clean crashed once on this design with a freed
# pointer while every other run passed.
elab:
	@mkdir -p $(BUILD)
	$(call stage_time,elab) BUILD=$(BUILD) YOSYS_MAX_THREADS=1 SGN_UNITS="$(SYN_UNITS)" \
	  $(foreach unit,$(SGN_PARTITIONED),SGN_PARTITIONS_$(unit)="$(call sgn_instances,$(unit))") \
	  $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

# MUTANTS
# The stage waits for the coverage builds, whose binaries run a test without its fault when the
# regression has left no log of that run. When the regression runs beside this stage under one make,
# the mutant runs wait for its logs, and the builds and runs take a lower priority so that the long
# tests keep their processors. The equivalence proofs keep the normal priority, because a proof past its
# wall-clock limit fails.
mutants: $(COV_BINARIES)
	$(call stage_time,mutants) { \
	  scripts/mutants.sh check && \
	  scripts/mutants.sh equiv $(BUILD) $(JOBS) && \
	  nice -n 10 scripts/mutants.sh run $(BUILD) $(JOBS) $(if $(filter test coverage,$(MAKECMDGOALS)),beside); }

# FORMAL
# Proofs at the small build, each task's depth in its .sby file. Half as many tasks run at once as
# there are jobs, so that under one make with the regression the proofs fill the processors that the
# tests leave free rather than hold back the coverage builds. The proofs whose tasks take longest
# come first, so that the stage ends soon after its longest task.
FORMAL_PROOFS := service_gtd cal grant seal cal_commit cal_queue cal_walk cal_place cal_mode cal_bank cal_due \
                 cal_wheel
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

# The proofs wait for the builds of the regression, so that under one make the regression, listed
# first, takes a job slot as soon as its builds are done.
formal: | $(COV_BINARIES) $(BUILD)/tb/Vtb_top
	@mkdir -p $(BUILD)/formal
	$(call stage_time,formal) scripts/formal.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_PROOFS)

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT (outside the per-landing checks)
include syn/flow.mk
