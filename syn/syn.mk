FLOW_HOME ?= /opt/orfs/flow
SYN_WORK := $(ROOT)/build/syn
SYN_CORES ?= 2
SYN_CHAINS ?= 4

SYN_ORFS = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)

SYN_TIMING = RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=gdf_timing

.PHONY: synth pnr

# FULL DESIGN
synth:
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) synth
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) $(SYN_TIMING) run

# ONE UNIT, ONE CHAIN
synth-unit-%:
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=1 synth
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=1 $(SYN_TIMING) run

# LAYOUT, ONE CHAIN WITH THE SHARED CONTROL
pnr:
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=1 FLOW_VARIANT=pnr_c1 finish
