# SYNTHESIS AND LAYOUT
# Paths are relative to the repository root, where the top Makefile runs.
SYN_WORK ?= $(abspath $(or $(BUILD),build)/syn)
SYN_CORES ?= 3
SYN_FILES = $(abspath $(shell cat rtl/sgn.f))

SYN_FLOW_HOME = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)
SYN_FLOW = $(SYN_FLOW_HOME) VERILOG_FILES="$(SYN_FILES)"

SYN_TIMING = SGN_STAGE=$(1) RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=sgn_timing run

.PHONY: synth synth-unit pnr partitions pnr-report power gate gate-cases syn-setup

syn-setup:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYN_WORK)

# SYNTHESIS
# The full design is synthesized unit by unit, SYN_JOBS units at a time, and the top with its joins
# is synthesized with the units left as black boxes. Each unit is the same module, from the same
# config and SDC, as in a synthesis of the whole, which keeps the unit boundaries as well. The
# netlists are then joined into one and timed whole, so every path between units is timed as
# before. One synthesis of the whole maps the units one after the other and takes hours.
SYN_UNITS = sgn_rpt sgn_sur sgn_cal sgn_grant sgn_ctx sgn_gtd sgn_regs sgn_seq sgn_stat sgn_pred sgn_act
SYN_JOBS ?= 2
SYN_UNIT_WORK = $(SYN_WORK)/units
SYN_GLUE_WORK = $(SYN_WORK)/glue
SYN_UNIT_NETLIST = $(SYN_UNIT_WORK)/results/asap7/$(1)/base/1_2_yosys.v
SYN_UNIT_REPAIRED = $(SYN_UNIT_WORK)/results/asap7/$(1)/base/sgn_repaired.v
SYN_GLUE_NETLIST = $(SYN_GLUE_WORK)/results/asap7/sgn_top/base/1_2_yosys.v
SYN_JOINED = $(SYN_WORK)/joined
SYN_TIME = env time -f "%e s wall, %U s user, %M KB peak"

.PHONY: synth-join
synth: syn-setup
	@rm -f $(SYN_WORK)/sgn_top_joined.txt
	@mkdir -p $(SYN_UNIT_WORK) $(SYN_GLUE_WORK)
	@date +%s > $(SYN_WORK)/sgn_top_synth.start
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-parts
	$(MAKE) --no-print-directory synth-join
	@echo "wall time $$(( ($$(date +%s) - $$(cat $(SYN_WORK)/sgn_top_synth.start)) / 60 )) min" >> $(SYN_WORK)/sgn_top_joined.txt
	@cat $(SYN_WORK)/sgn_top_joined.txt

# The joined netlist is read by OpenSTA with the SDC of the top, whose port delays then apply to the
# top's ports alone, so no cut between units is budgeted. OpenROAD would first build a database of
# the joined netlist, which took over 10 GB before timing, so each unit is buffered on its own instead
# (syn/repair.tcl), by the repair_design step of make synth-unit after a buffer at every input, and
# the repaired netlists are joined and timed. The glue is joined as synthesized, because with the
# unit inputs buffered none of its nets but the clock and reset drives more than about twenty pins.
# The figure after buffering has no placement and no wire load, and the clock and reset stay ideal.
# It leaves the cell sizes of synthesis, and no hold is repaired, which layout does. The report gives
# the joined netlist before buffering too. make synth-join alone joins and times the netlists already
# on disk.
STA ?= sta

define join_netlist
	@mkdir -p $(SYN_JOINED)/$(1)
	@for unit in $(SYN_UNITS); do \
	  sed "s/^module $$unit \?(/module \\\\$$unit\$$sgn_top.u_$${unit#sgn_} (/" $(call $(2),$$unit) \
	    > $(SYN_JOINED)/$(1)/$$unit.v; \
	  grep -qF "module \\$$unit\$$sgn_top.u_$${unit#sgn_} (" $(SYN_JOINED)/$(1)/$$unit.v || \
	    { echo "synth: no module $$unit in its netlist"; exit 1; }; \
	done
	cat $(SYN_GLUE_NETLIST) $(foreach unit,$(SYN_UNITS),$(SYN_JOINED)/$(1)/$(unit).v) > $(SYN_JOINED)/$(1)/sgn_top.v
	$(SYN_TIME) $(SYN_FLOW) DESIGN_NAME=sgn_top OPENROAD_EXE=$$(command -v $(STA)) \
	  SGN_JOINED_NETLIST=$(SYN_JOINED)/$(1)/sgn_top.v SGN_JOINED_STAGE="$(3)" \
	  SGN_JOINED_REPORT=$(SYN_WORK)/sgn_top_joined.txt RUN_SCRIPT=$(abspath syn/joined.tcl) RUN_LOG_NAME_STEM=sgn_joined_$(1) \
	  run > $(SYN_WORK)/sgn_top_timing_$(1).log 2>&1 || { tail -30 $(SYN_WORK)/sgn_top_timing_$(1).log; exit 1; }

endef

synth-join: syn-setup
	@rm -f $(SYN_WORK)/sgn_top_joined.txt
	$(call join_netlist,synthesized,SYN_UNIT_NETLIST,before buffering and resizing)
	$(call join_netlist,repaired,SYN_UNIT_REPAIRED,after buffering and resizing)

.PHONY: synth-parts $(addprefix synth-part-,$(SYN_UNITS)) synth-part-glue
synth-parts: $(addprefix synth-part-,$(SYN_UNITS)) synth-part-glue

# Each part reads only the files that its unit elaborates, as slang lists them, so the flow's own
# rule, which compares the netlist with every file it is given, runs a part again only when one of
# those files changes. The glue reads the whole design and runs again on any change.
define unit_sources
	@mkdir -p $(dir $(2))
	$(SLANG) -q -D SYNTHESIS --compat=vcs --allow-toplevel-iface-ports --top $(1) -f $(RTL_F) syn/asap7_bb.v \
	  --parse-only --depfile-trim --Mmodule $(2).deps
	grep -Fx -f $(2).deps $(RTL_F) | sed 's|^|$(CURDIR)/|' | paste -sd ' ' > $(2)
endef

SYN_UNIT_SOURCES = $(SYN_UNIT_WORK)/$(1).f

$(addprefix synth-part-,$(SYN_UNITS)): synth-part-%:
	$(call unit_sources,$*,$(call SYN_UNIT_SOURCES,$*))
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(SYN_UNIT_WORK) NUM_CORES=1 VERILOG_FILES="$$(cat $(call SYN_UNIT_SOURCES,$*))" \
	  DESIGN_NAME=$* SGN_SIZE=full \
	  $(call SYN_UNIT_NETLIST,$*) > $(SYN_UNIT_WORK)/$*.log 2>&1 || { tail -30 $(SYN_UNIT_WORK)/$*.log; exit 1; }
	@if [ ! $(call SYN_UNIT_REPAIRED,$*) -nt $(call SYN_UNIT_NETLIST,$*) ] || [ syn/repair.tcl -nt $(call SYN_UNIT_REPAIRED,$*) ]; then \
	  rm -f $(call SYN_UNIT_REPAIRED,$*); \
	  $(SYN_TIME) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	    WORK_HOME=$(SYN_UNIT_WORK) NUM_CORES=1 VERILOG_FILES="$$(cat $(call SYN_UNIT_SOURCES,$*))" DESIGN_NAME=$* \
	    SGN_SIZE=full SGN_REPAIRED_NETLIST=$(call SYN_UNIT_REPAIRED,$*) RUN_SCRIPT=$(abspath syn/repair.tcl) RUN_LOG_NAME_STEM=sgn_repair \
	    run > $(SYN_UNIT_WORK)/$*_repair.log 2>&1 || { tail -30 $(SYN_UNIT_WORK)/$*_repair.log; exit 1; }; \
	fi

synth-part-glue:
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(SYN_GLUE_WORK) NUM_CORES=1 VERILOG_FILES="$(SYN_FILES)" DESIGN_NAME=sgn_top SGN_SIZE=full \
	  SYNTH_CANONICALIZE_TCL=$(abspath syn/unit_blackboxes.tcl) SGN_UNITS="$(SYN_UNITS)" \
	  $(SYN_GLUE_NETLIST) > $(SYN_GLUE_WORK)/sgn_top.log 2>&1 || { tail -30 $(SYN_GLUE_WORK)/sgn_top.log; exit 1; }

# One unit from the same config and SDC, to check its timing in minutes rather than an hour
# (make synth-unit UNIT=sgn_grant). Paths between the unit's own flops and macros are timed as in
# the full design. Its interface ports take the cut budget of the SDC, half the period on each side,
# so a path through the unit from port to port fails. The hold figures at those ports are not the full
# design's.
# A unit with a layout size in syn/config.mk is built at that size unless SGN_SIZE=full is given.
synth-unit: syn-setup
	@test -n "$(UNIT)" || { echo "UNIT must name a unit, for example UNIT=sgn_grant"; exit 1; }
	@rm -f $(SYN_WORK)/$(UNIT)_synth.txt
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) synth > $(SYN_WORK)/$(UNIT)_synth.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/$(UNIT)_synth.log; exit 1; }
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) $(call SYN_TIMING,synth) > $(SYN_WORK)/$(UNIT)_timing.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/$(UNIT)_timing.log; exit 1; }
	@cat $(SYN_WORK)/$(UNIT)_synth.txt

# LAYOUT
# The full design is past the size that routes in reasonable time, so every unit, or every partition
# of the largest units, is laid out on its own from the same config and SDC, one after the other.
# syn/config.mk gives the size set and floorplan of each. The report fails on an unrouted net, a DRC
# violation or a negative slack.
PNR_UNITS ?= sgn_act sgn_pred sgn_seq sgn_regs

# PARTITIONS
# A unit with a partition list in syn/config.mk (SGN_PARTITIONS.sgn_rpt) stays far above the cells
# that route in an hour at every size set. It is synthesized at its layout size, and then each listed
# instance is laid out alone (sgn_rpt_ingest_take for u_ingest/u_take), as is the rest of the unit
# (sgn_rpt_rest). Each partition has the partitions below it cut out and their pins made ports, so
# every cell of the unit is in one partition, and every partition takes the cut budget of the SDC on
# its ports, like a unit. A path through a cut instance from pin to pin therefore fails in one of the
# partitions. PNR_UNITS may name a unit or a partition.
SGN_PARTITIONED := $(shell sed -n 's/^SGN_PARTITIONS\.\(sgn_[a-z]*\) *=.*/\1/p' syn/config.mk)
sgn_instances = $(shell sed -n 's/^SGN_PARTITIONS\.$(1) *= *//p' syn/config.mk)
part_name = $(1)_$(subst .u_,_,$(subst /u_,_,$(2:u_%=%)))
sgn_partitions = $(foreach instance,$(call sgn_instances,$(1)) rest,$(call part_name,$(1),$(instance)))
$(foreach unit,$(SGN_PARTITIONED),$(foreach instance,$(call sgn_instances,$(unit)) rest,\
  $(eval PART_UNIT.$(call part_name,$(unit),$(instance)) := $(unit))\
  $(eval PART_INSTANCE.$(call part_name,$(unit),$(instance)) := $(instance))))

PNR_DESIGNS = $(foreach unit,$(PNR_UNITS),$(if $(filter $(unit),$(SGN_PARTITIONED)),$(call sgn_partitions,$(unit)),$(unit)))
PART_WORK = $(SYN_WORK)/partitions
PART_NETLIST = $(PART_WORK)/$(1).v
UNIT_NETLIST = $(SYN_WORK)/results/asap7/$(1)/base/1_2_yosys.v

pnr_flow = $(if $(PART_UNIT.$(1)),$(SYN_FLOW_HOME) VERILOG_FILES=$(call PART_NETLIST,$(1)) \
  SYNTH_NETLIST_FILES=$(call PART_NETLIST,$(1)) SGN_UNIT=$(PART_UNIT.$(1)),$(SYN_FLOW)) DESIGN_NAME=$(1)

# The unit is synthesized from its own sources as in make synth, and the flow leaves its netlist
# alone while those are older. The partition netlist is written again only when the unit netlist or
# the script is newer or the unit's partition list has changed. The flow writes no canonical RTLIL
# for a given netlist, so it would copy the netlist and lay the partition out again on every call. An
# empty file dated as the netlist stands in for it.
define partition_netlist
	$(call unit_sources,$(PART_UNIT.$(1)),$(PART_WORK)/$(PART_UNIT.$(1)).f)
	$(SYN_FLOW_HOME) VERILOG_FILES="$$(cat $(PART_WORK)/$(PART_UNIT.$(1)).f)" DESIGN_NAME=$(PART_UNIT.$(1)) \
	  $(call UNIT_NETLIST,$(PART_UNIT.$(1))) > $(PART_WORK)/$(PART_UNIT.$(1))_synth.log 2>&1 || \
	  { tail -30 $(PART_WORK)/$(PART_UNIT.$(1))_synth.log; exit 1; }
	@if [ ! $(call PART_NETLIST,$(1)) -nt $(call UNIT_NETLIST,$(PART_UNIT.$(1))) ] || \
	    [ syn/partition.tcl -nt $(call PART_NETLIST,$(1)) ] || \
	    [ "$$(cat $(PART_WORK)/$(1).list 2>/dev/null)" != "$(call sgn_instances,$(PART_UNIT.$(1)))" ]; then \
	  echo "partition: $(1)"; \
	  SGN_UNIT=$(PART_UNIT.$(1)) SGN_PARTITION=$(PART_INSTANCE.$(1)) SGN_PARTITION_NAME=$(1) \
	    SGN_INSTANCES="$(call sgn_instances,$(PART_UNIT.$(1)))" \
	    SGN_UNIT_NETLIST=$(call UNIT_NETLIST,$(PART_UNIT.$(1))) SGN_PARTITION_NETLIST=$(call PART_NETLIST,$(1)) \
	    $(YOSYS) -q -l $(PART_WORK)/$(1).log -c syn/partition.tcl || exit 1; \
	  echo "$(call sgn_instances,$(PART_UNIT.$(1)))" > $(PART_WORK)/$(1).list; \
	fi
	@mkdir -p $(SYN_WORK)/results/asap7/$(1)/base
	@touch -r $(call PART_NETLIST,$(1)) $(SYN_WORK)/results/asap7/$(1)/base/1_1_yosys_canonicalize.rtlil

endef

define pnr_design
	@echo "pnr: $(1)"
	$(if $(PART_UNIT.$(1)),$(call partition_netlist,$(1)))
	$(call pnr_flow,$(1)) finish > $(SYN_WORK)/$(1)_pnr.log 2>&1 || { tail -30 $(SYN_WORK)/$(1)_pnr.log; exit 1; }
	$(call pnr_flow,$(1)) $(call SYN_TIMING,final) > $(SYN_WORK)/$(1)_timing.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/$(1)_timing.log; exit 1; }

endef

pnr: syn-setup
	@rm -f $(foreach design,$(PNR_DESIGNS),$(SYN_WORK)/$(design)_final.txt)
	$(foreach design,$(PNR_DESIGNS),$(call pnr_design,$(design)))
	syn/layout_report.py $(SYN_WORK) $(PNR_DESIGNS)

# Partition netlists alone, to size the partitions before a layout.
partitions: syn-setup
	$(foreach design,$(filter-out $(PNR_UNITS),$(PNR_DESIGNS)),$(call partition_netlist,$(design)))

pnr-report:
	syn/layout_report.py $(SYN_WORK) $(PNR_DESIGNS)

# POWER
# Switching activity of the top-level test surplus_saturation, dumped as SAIF from a build of its
# own, is cut down to each unit and read into the final timing of every unit laid out at full
# size. A unit laid out at a reduced size keeps the flow's default activity, because the test runs
# only at full size, so its layout report is left as make pnr wrote it. Verilator writes every
# package as a top-level instance, which read_saif refuses, so only the testbench's tree is kept.
POWER_TEST ?= surplus_saturation
POWER_ACTIVITY = $(abspath $(BUILD))/power/$(POWER_TEST).saif
POWER_UNITS ?= $(PNR_UNITS)

$(BUILD)/power/tb/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(wildcard dv/tb/*.sv dv/tb/*.svh) \
                           $(TB_F) syn/sgn_activity_dump.sv
	$(call verilate,$(BUILD)/power/tb,tb_top,Vtb_top,--trace-saif --trace-underscore -f $(RTL_F) $(CHECKERS) \
	  -f $(TB_F) syn/sgn_activity_dump.sv)

$(POWER_ACTIVITY): $(BUILD)/power/tb/Vtb_top
	$(BUILD)/power/tb/Vtb_top +TEST=$(POWER_TEST) +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  +activity=$@.part > $(BUILD)/power/$(POWER_TEST).log 2>&1 && \
	  grep -q "^TEST PASSED: $(POWER_TEST)" $(BUILD)/power/$(POWER_TEST).log || \
	  { tail -20 $(BUILD)/power/$(POWER_TEST).log; exit 1; }
	awk '/^ \(INSTANCE /{keep = ($$2 == "tb_top"); started = 1} !started || keep; END{if (!keep) print ")"}' \
	  $@.part > $@
	rm $@.part

power: syn-setup $(POWER_ACTIVITY)
	@for unit in $(POWER_UNITS); do \
	  test -f $(SYN_WORK)/$${unit}_final.txt || { echo "power: $$unit has no layout, run make pnr"; exit 1; }; \
	  grep -qx "size full" $(SYN_WORK)/$${unit}_final.txt || \
	    { echo "power: $$unit is not laid out at full size, default activity kept"; continue; }; \
	  instance=u_$${unit#sgn_}; \
	  syn/unit_activity.py $(POWER_ACTIVITY) rtl/sgn_top.sv tb_top/u_dut $$instance \
	    $(dir $(POWER_ACTIVITY))$$unit.saif || exit 1; \
	  $(SYN_FLOW) DESIGN_NAME=$$unit SGN_ACTIVITY=$(dir $(POWER_ACTIVITY))$$unit.saif SGN_ACTIVITY_SCOPE=$$instance \
	    $(call SYN_TIMING,final) > $(SYN_WORK)/$${unit}_power.log 2>&1 || \
	    { tail -30 $(SYN_WORK)/$${unit}_power.log; exit 1; }; \
	done
	syn/layout_report.py $(SYN_WORK) $(PNR_UNITS)

# GATE LEVEL
# The small build is synthesized and simulated in Icarus from unknown state with the ASAP7 cell
# models. The list replay also runs on the RTL in Verilator, so a mismatch on the netlist alone points
# at synthesis, and the committed cases must match what the generator writes from the reference model.
# The random traffic bench runs the environment, reference model and scoreboard of the top-level
# testbench on the netlist and on the RTL with the checkers. Its netlist runs in Verilator, because its
# frames are ten times as long as those of the replay.
GATE_WORK = $(SYN_WORK)/gate
GATE_NETLIST = $(GATE_WORK)/results/asap7/sgn_top/base/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# The RAM macros take models of our own, because those of the platform write the OR of old and new data.
GATE_MACROS = $(wildcard dv/gate/fake*.sv)
GATE_INCLUDES = dv/gate/sgn_gate_bench.svh dv/gate/sgn_gate_format.svh
GATE_MODEL = $(wildcard dv/tb/sgn_tb_model*.svh) dv/tb/sgn_tb_types.svh dv/tb/sgn_tb_ledger.svh \
             dv/unit/common/sgn_grant_model.sv
GATE_GENERATOR = $(BUILD)/gate/gen/Vsgn_gate_gen
GATE_RTL_LISTS = $(BUILD)/gate/rtl/Vtb_gate_lists
GATE_TRAFFIC_FLAGS = --timescale 1ps/1ps +define+SGN_SMALL +define+SGN_TB_ALLOC_MODEL +incdir+dv/tb +incdir+dv/unit/common \
                     +incdir+dv/gate
GATE_TRAFFIC_TB = dv/tb/sgn_tb_if.sv dv/gate/sgn_gate_tb_pkg.sv dv/gate/tb_gate_traffic.sv
GATE_TRAFFIC_SOURCES = $(GATE_TRAFFIC_TB) dv/gate/sgn_gate_traffic_test.svh $(wildcard dv/tb/*.svh) $(UNIT_COMMON)
GATE_RTL_TRAFFIC = $(BUILD)/gate/rtl_traffic/Vtb_gate_traffic
GATE_NETLIST_TRAFFIC = $(GATE_WORK)/traffic/Vtb_gate_traffic
# Verilator takes the netlist with every standard cell written out as the function of its Liberty
# cell, because it wrote no C++ for about 549,000 cell instances in 56 minutes with the platform's
# models, nor in 15 minutes with cell modules that Yosys wrote from Liberty.
GATE_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_FUNCTIONS = $(GATE_WORK)/sgn_top_functions.v

$(GATE_GENERATOR): rtl/sgn_pkg.sv dv/gate/sgn_gate_model_pkg.sv dv/gate/sgn_gate_gen.sv dv/gate/sgn_gate_format.svh \
                   $(GATE_MODEL)
	$(call verilate,$(BUILD)/gate/gen,sgn_gate_gen,Vsgn_gate_gen,+define+SGN_SMALL +define+SGN_TB_ALLOC_MODEL \
	  +incdir+dv/tb +incdir+dv/unit/common +incdir+dv/gate rtl/sgn_pkg.sv dv/gate/sgn_gate_model_pkg.sv \
	  dv/gate/sgn_gate_gen.sv)

$(GATE_RTL_LISTS): $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) dv/gate/tb_gate_lists.sv $(GATE_INCLUDES)
	$(call verilate,$(BUILD)/gate/rtl,tb_gate_lists,Vtb_gate_lists,+define+SGN_SMALL +incdir+dv/gate -f $(RTL_F) \
	  $(CHECKERS) dv/gate/tb_gate_lists.sv)

$(GATE_RTL_TRAFFIC): $(shell cat $(RTL_F) 2>/dev/null) $(CHECKERS) $(GATE_TRAFFIC_SOURCES)
	$(call verilate,$(BUILD)/gate/rtl_traffic,tb_gate_traffic,Vtb_gate_traffic,$(GATE_TRAFFIC_FLAGS) -f $(RTL_F) \
	  $(CHECKERS) $(GATE_TRAFFIC_TB))

$(GATE_FUNCTIONS): $(GATE_NETLIST) dv/gate/sgn_gate_functions.py
	python3 dv/gate/sgn_gate_functions.py $@ $(GATE_NETLIST) $(GATE_LIBERTY) > $(GATE_WORK)/functions.log 2>&1 || \
	  { rm -f $@; tail -20 $(GATE_WORK)/functions.log; exit 1; }

# The netlist build of the traffic bench comes last in make gate, because Verilator takes long over the
# netlist, and the Icarus results should not wait for it.
$(GATE_NETLIST_TRAFFIC): $(GATE_FUNCTIONS) dv/gate/icg_asap7.sv $(GATE_MACROS) $(GATE_TRAFFIC_SOURCES)
	$(call verilate,$(GATE_WORK)/traffic,tb_gate_traffic,Vtb_gate_traffic,-Wno-lint -Wno-style \
	  $(GATE_TRAFFIC_FLAGS) rtl/sgn_pkg.sv $(GATE_FUNCTIONS) dv/gate/icg_asap7.sv $(GATE_MACROS) $(GATE_TRAFFIC_TB))

gate-cases: $(GATE_GENERATOR)
	$(GATE_GENERATOR) +stimulus=dv/tests/cases/gate_stimulus.hex +lists=dv/tests/cases/gate_lists.hex

gate: syn-setup $(GATE_GENERATOR) $(GATE_RTL_LISTS) $(GATE_RTL_TRAFFIC)
	@mkdir -p $(GATE_WORK)
	$(GATE_GENERATOR) +stimulus=$(GATE_WORK)/gate_stimulus.hex +lists=$(GATE_WORK)/gate_lists.hex \
	  > $(GATE_WORK)/cases.log 2>&1 || { tail -20 $(GATE_WORK)/cases.log; exit 1; }
	@cmp -s $(GATE_WORK)/gate_stimulus.hex dv/tests/cases/gate_stimulus.hex && \
	  cmp -s $(GATE_WORK)/gate_lists.hex dv/tests/cases/gate_lists.hex || \
	  { echo "gate: the case files differ from the reference model, run make gate-cases"; exit 1; }
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(GATE_WORK) NUM_CORES=$(SYN_CORES) VERILOG_FILES="$(SYN_FILES)" DESIGN_NAME=sgn_top \
	  VERILOG_DEFINES="-D SGN_SMALL" SGN_SIZE=small synth > $(GATE_WORK)/synth.log 2>&1 || \
	  { tail -30 $(GATE_WORK)/synth.log; exit 1; }
	@for bench in tb_gate tb_gate_lists; do \
	  iverilog -g2012 -DSGN_SMALL -Idv/gate -o $(GATE_WORK)/$$bench rtl/sgn_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) \
	    $(GATE_MACROS) dv/gate/$$bench.sv > $(GATE_WORK)/$$bench.iverilog.log 2>&1 || \
	    { tail -30 $(GATE_WORK)/$$bench.iverilog.log; exit 1; }; \
	done
	@failed=0; \
	for run in "tb_gate netlist vvp -n $(GATE_WORK)/tb_gate" \
	           "tb_gate_lists netlist vvp -n $(GATE_WORK)/tb_gate_lists" \
	           "tb_gate_lists rtl $(GATE_RTL_LISTS) +verilator+rand+reset+2 +verilator+seed+1" \
	           "tb_gate_traffic rtl $(GATE_RTL_TRAFFIC) +SEED=1 +verilator+rand+reset+2 +verilator+seed+1" \
	           "tb_gate_traffic netlist $(GATE_NETLIST_TRAFFIC) +SEED=1 +verilator+rand+reset+2 +verilator+seed+1"; do \
	  set -- $$run; bench=$$1; design=$$2; shift 2; \
	  if [ "$$bench.$$design" = tb_gate_traffic.netlist ]; then \
	    $(MAKE) --no-print-directory $(GATE_NETLIST_TRAFFIC) || { echo "gate: tb_gate_traffic did not build on the netlist"; failed=1; continue; }; \
	  fi; \
	  "$$@" > $(GATE_WORK)/$$bench.$$design.log 2>&1; \
	  if grep -q "^TEST PASSED: $$bench$$" $(GATE_WORK)/$$bench.$$design.log; then \
	    echo "gate: $$bench on the $$design passed"; \
	  else \
	    echo "gate: $$bench on the $$design FAILED"; tail -20 $(GATE_WORK)/$$bench.$$design.log; failed=1; \
	  fi; \
	done; \
	exit $$failed
