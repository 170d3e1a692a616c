# SYNTHESIS AND LAYOUT
# Paths are relative to the repository root, where the top Makefile runs.
SYN_WORK ?= $(abspath $(or $(BUILD),build)/syn)
SYN_CORES ?= 3
SYN_UNITS ?= sgn_seq sgn_rpt sgn_regs sgn_ctx sgn_cal sgn_gtd sgn_act sgn_pred sgn_sur sgn_grant sgn_stat
SYN_FILES = $(abspath $(shell cat rtl/sgn.f))

SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
  VERILOG_FILES="$(SYN_FILES)"

SYN_TIMING = SGN_STAGE=$(1) RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=sgn_timing run

.PHONY: synth synth-unit pnr syn-setup

syn-setup:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYN_WORK)

# SYNTHESIS
synth: syn-setup
	@rm -f $(SYN_WORK)/sgn_top_synth.txt
	$(SYN_FLOW) DESIGN_NAME=sgn_top synth > $(SYN_WORK)/sgn_top_synth.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/sgn_top_synth.log; exit 1; }
	$(SYN_FLOW) DESIGN_NAME=sgn_top $(call SYN_TIMING,synth) > $(SYN_WORK)/sgn_top_timing.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/sgn_top_timing.log; exit 1; }
	@cat $(SYN_WORK)/sgn_top_synth.txt

# One unit from the same config and SDC, to check its timing in minutes rather than an hour
# (make synth-unit UNIT=sgn_grant). Paths between the unit's own flops and macros are timed as in
# the full design. Its interface ports take the 30% unit budget of the SDC, so a path that crosses
# into another unit is only estimated, and the hold figures at those ports are not the full design's.
synth-unit: syn-setup
	@test -n "$(UNIT)" || { echo "UNIT must name a unit, for example UNIT=sgn_grant"; exit 1; }
	@rm -f $(SYN_WORK)/$(UNIT)_synth.txt
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) synth > $(SYN_WORK)/$(UNIT)_synth.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/$(UNIT)_synth.log; exit 1; }
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) $(call SYN_TIMING,synth) > $(SYN_WORK)/$(UNIT)_timing.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/$(UNIT)_timing.log; exit 1; }
	@cat $(SYN_WORK)/$(UNIT)_synth.txt

# LAYOUT
# The full design is past the size that routes in reasonable time, so every unit is laid out on its own
# from the same config and SDC.
pnr: syn-setup
	@rm -f $(foreach unit,$(SYN_UNITS),$(SYN_WORK)/$(unit)_final.txt)
	@for unit in $(SYN_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(SYN_FLOW) DESIGN_NAME=$$unit finish > $(SYN_WORK)/$${unit}_pnr.log 2>&1 || \
	    { tail -30 $(SYN_WORK)/$${unit}_pnr.log; exit 1; }; \
	  $(SYN_FLOW) DESIGN_NAME=$$unit $(call SYN_TIMING,final) > $(SYN_WORK)/$${unit}_timing.log 2>&1 || \
	    { tail -30 $(SYN_WORK)/$${unit}_timing.log; exit 1; }; \
	done
	@cat $(foreach unit,$(SYN_UNITS),$(SYN_WORK)/$(unit)_final.txt)
