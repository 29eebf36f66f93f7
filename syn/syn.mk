FLOW_HOME ?= /opt/orfs/flow
SYN_WORK := $(ROOT)/build/syn
SYN_CORES ?= 2
SYN_CHAINS ?= 4
UNIT_CHAINS ?= 1

SYN_ORFS = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)

# The timing report reads the slow corner only. With CORNERS empty the flow
# reads the LIB_FILES of CORNER, so no fast-corner arrivals are computed.
SYN_STA = $(shell command -v sta)
SYN_TIMING = RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=gdf_timing CORNERS= OPENROAD_EXE=$(SYN_STA)

.PHONY: synth synth-timing synth-area pnr

# The yosys frontend keeps signed ports in the netlist, which the OpenSTA
# netlist reader refuses, so the keyword is dropped between the yosys step and
# the database step. Every net of the mapped netlist is a plain connection.
SYN_NETLIST = $(SYN_WORK)/results/asap7/gdf/$(1)_c$(2)/1_2_yosys.v
SYN_UNSIGN = sed -i -E 's/^( *(input|output|inout|wire|reg)) signed /\1 /'

# FULL DESIGN
# One chain is timed flat. Four chains do not fit in memory flat, so the
# report replaces the channelizer trees by timing models (synth-timing-hier).
synth:
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) $(call SYN_NETLIST,gdf_top,$(SYN_CHAINS))
	$(SYN_UNSIGN) $(call SYN_NETLIST,gdf_top,$(SYN_CHAINS))
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) synth
	$(MAKE) --no-print-directory $(if $(filter 1,$(SYN_CHAINS)),synth-timing,synth-timing-hier)

# TIMING REPORT ALONE
# Reruns the flat report on the netlist of the last make synth.
synth-timing:
	$(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) $(SYN_TIMING) run

# HIERARCHICAL TIMING REPORT
# Each module of ETM_MODULES is timed alone (its paths from register to
# register) and written as a timing model, which replaces the module in a copy
# of the netlist for the top-level report. A first top-level run records the
# slew at every model input, and the models are extracted again with those
# slews before the second run, whose report is gdf_timing_hier.rpt.
ETM_MODULES ?= gdf_chz_meas gdf_chz_tree
ETM_DIR = $(SYN_WORK)/etm/gdf_top_c$(SYN_CHAINS)
ETM_NETLIST = $(call SYN_NETLIST,gdf_top,$(SYN_CHAINS))
ETM_REPORT = $(SYN_WORK)/reports/asap7/gdf/gdf_top_c$(SYN_CHAINS)/gdf_timing_hier.rpt
SYN_LIB_FILES = $(shell $(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) CORNERS= print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
ETM_EXTRACT = for module in $(ETM_MODULES); do \
	  LIB_FILES="$(SYN_LIB_FILES)" GDF_NETLIST=$(ETM_NETLIST) GDF_ETM_MODULE=$$module GDF_ETM_DIR=$(ETM_DIR) \
	    NUM_CORES=$(SYN_CORES) $(SYN_STA) -no_init -no_splash -exit $(ROOT)/syn/etm.tcl \
	    > $(ETM_DIR)/$$module.log 2>&1 || { tail -5 $(ETM_DIR)/$$module.log; exit 1; }; \
	  grep "^gdf_etm" $(ETM_DIR)/$$module.log; \
	  grep -q "^gdf_etm $$module: model written" $(ETM_DIR)/$$module.log || exit 1; \
	done
ETM_TOP = $(SYN_ORFS) SYN_UNIT=gdf_top NUM_CHAINS=$(SYN_CHAINS) $(SYN_TIMING) GDF_NETLIST=$(ETM_DIR)/top.v \
  GDF_EXTRA_LIBS="$(addprefix $(ETM_DIR)/,$(addsuffix .lib,$(ETM_MODULES)))" GDF_ETM_MODULES="$(ETM_MODULES)"

.PHONY: synth-timing-hier

synth-timing-hier:
	rm -rf $(ETM_DIR)
	mkdir -p $(ETM_DIR)
	python3 $(ROOT)/syn/strip_modules.py $(ETM_NETLIST) $(ETM_DIR)/top.v $(ETM_MODULES)
	$(ETM_EXTRACT)
	$(ETM_TOP) GDF_SLEW_DIR=$(ETM_DIR) GDF_REPORT_NAME=gdf_timing_hier_first.rpt \
	  RUN_LOG_NAME_STEM=gdf_timing_hier_first run
	$(ETM_EXTRACT)
	$(ETM_TOP) GDF_REPORT_NAME=gdf_timing_hier.rpt RUN_LOG_NAME_STEM=gdf_timing_hier run
	grep -h "^gdf_etm" $(addprefix $(ETM_DIR)/,$(addsuffix .log,$(ETM_MODULES))) >> $(ETM_REPORT)

# CELLS BY MODULE OF THE LAST FULL RUN
synth-area:
	python3 $(ROOT)/syn/stat_summary.py $(SYN_WORK)/reports/asap7/gdf/gdf_top_c$(SYN_CHAINS)/synth_stat.txt

# ONE UNIT, ONE CHAIN UNLESS UNIT_CHAINS IS GIVEN
synth-unit-%:
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=$(UNIT_CHAINS) $(call SYN_NETLIST,gdf_$*,$(UNIT_CHAINS))
	$(SYN_UNSIGN) $(call SYN_NETLIST,gdf_$*,$(UNIT_CHAINS))
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=$(UNIT_CHAINS) synth
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=$(UNIT_CHAINS) $(SYN_TIMING) run

# LAYOUT, ONE CHAIN WITH THE SHARED CONTROL
# The one-chain top is far beyond what this machine routes, so each unit of
# the one-chain build is laid out alone with the same config and SDC, one
# after the other. A unit that fails does not stop the others, and make pnr
# fails at the end if any flow failed or the table shows a unit that does not
# meet every check.
# The power unit and the two detectors go whole, each below that size at one
# chain. The channelizer is laid out by its leaf modules, because one chain of
# it is far above that size. gdf_chz, gdf_chz_tree, gdf_chz_meas and the two stage
# modules hold only instances and wiring. Stages C and D go whole, and a
# wrapper of syn/units gives each instance whose parameters are not the
# module defaults.
# The units go smallest first by the cells of their synthesis runs, so a make
# pnr that is stopped early leaves the most units finished.
PNR_UNITS ?= reset_sync chz_meas_seq chz_b_seq chz_meas_seg chz_tree_rot chz_a_out cca evt fsm \
  gcl adc chz_meas_rot csr chz_a_sum1 dss chz_a_line chz_d chz_meas_out chz_a_sum0 \
  chz_meas_branch chz_c ofd pwr chz_b_rail chz_streams
PNR_NETLIST = $(SYN_WORK)/results/asap7/gdf/pnr_$(1)_c1/1_2_yosys.v
PNR_TABLE = $(ROOT)/build/syn/pnr_table.rst

.PHONY: pnr-report

pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-report || failed="$$failed table"; \
	if [ -n "$$failed" ]; then echo "FAIL pnr:$$failed"; exit 1; fi

# The netlist is edited only when it still has signed ports, because a newer
# netlist would send a finished run back through every step.
pnr-unit-%:
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=1 FLOW_VARIANT=pnr_$*_c1 $(call PNR_NETLIST,$*)
	if grep -qE '^ *(input|output|inout|wire|reg) signed ' $(call PNR_NETLIST,$*); then \
	  $(SYN_UNSIGN) $(call PNR_NETLIST,$*); \
	fi
	$(SYN_ORFS) SYN_UNIT=gdf_$* NUM_CHAINS=1 FLOW_VARIANT=pnr_$*_c1 finish

pnr-report:
	@python3 $(ROOT)/syn/pnr_table.py $(SYN_WORK) $(PNR_UNITS) > $(PNR_TABLE); \
	status=$$?; cat $(PNR_TABLE); exit $$status

# NETLIST CHECK
# Runs outside CI, on a netlist that make synth has already written. The
# one-chain netlist (make synth SYN_CHAINS=1) is the default because the
# four-chain one is too slow in Icarus. make gate-short runs the same bench
# with a stream phase of GATE_SHORT_CYCLES and without the beat counts. make
# gate-rtl runs the bench on the RTL with the behavioural RAM models.
GATE_CHAINS ?= 1
GATE_SHORT_CYCLES ?= 300
GATE_DIR := $(ROOT)/build/gate
GATE_NETLIST ?= $(SYN_WORK)/results/asap7/gdf/gdf_top_c$(GATE_CHAINS)/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RTL_FILES = $(addprefix $(ROOT)/,$(filter-out +%,$(shell cat $(ROOT)/rtl/gdf.f)))
GATE_VVP := $(GATE_DIR)/gate_c$(GATE_CHAINS).vvp

.PHONY: gate gate-short gate-rtl

$(GATE_VVP): $(ROOT)/dv/gate/tb_gate.v $(wildcard $(GATE_NETLIST))
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist at $(GATE_NETLIST), run make synth SYN_CHAINS=$(GATE_CHAINS) first"; exit 1; }
	mkdir -p $(GATE_DIR)
	iverilog -g2005 -s tb_gate -Ptb_gate.NUM_CHAINS=$(GATE_CHAINS) -o $@ \
	  $(ROOT)/dv/gate/tb_gate.v $(GATE_NETLIST) $(GATE_CELLS) $(wildcard $(ROOT)/syn/models/*.v)

gate: $(GATE_VVP)
	vvp -n $(GATE_VVP) +progress | tee $(GATE_DIR)/gate_c$(GATE_CHAINS).log
	@tail -n 1 $(GATE_DIR)/gate_c$(GATE_CHAINS).log | grep -qx "PASS gate"

gate-short: $(GATE_VVP)
	vvp -n $(GATE_VVP) +progress +run_cycles=$(GATE_SHORT_CYCLES) | tee $(GATE_DIR)/gate_short_c$(GATE_CHAINS).log
	@tail -n 1 $(GATE_DIR)/gate_short_c$(GATE_CHAINS).log | grep -qx "PASS gate-short"

gate-rtl:
	mkdir -p $(GATE_DIR)
	iverilog -g2005 -DGATE_RTL -I$(ROOT)/rtl/include -s tb_gate -Ptb_gate.NUM_CHAINS=$(GATE_CHAINS) \
	  -o $(GATE_DIR)/rtl_c$(GATE_CHAINS).vvp $(ROOT)/dv/gate/tb_gate.v $(GATE_RTL_FILES)
	vvp -n $(GATE_DIR)/rtl_c$(GATE_CHAINS).vvp | tee $(GATE_DIR)/rtl_c$(GATE_CHAINS).log
	@tail -n 1 $(GATE_DIR)/rtl_c$(GATE_CHAINS).log | grep -qx "PASS gate"

# FRONTEND CHECK
# The channelizer as read by the yosys Verilog frontend (the synthesis
# frontend) is written back after proc and run through the bit-exact tests of
# make unit-chz, so a reading that differs from slang and Verilator shows up as
# a mismatch. It runs outside CI, because the generated C++ takes about 20
# minutes to compile.
FEQ_DIR := $(ROOT)/build/feq
FEQ_RTL = $(sort $(wildcard $(ROOT)/rtl/gdf_chz*.v)) $(ROOT)/rtl/gdf_ram_1r1w.v
FEQ_TESTS = chz-bitexact-bw20 chz-bitexact-bw40 chz-bitexact-bw80 chz-bitexact-bw160 chz-ovf-cycle

.PHONY: synth-frontend-check

$(FEQ_DIR)/gdf_chz_native.v: $(FEQ_RTL)
	mkdir -p $(FEQ_DIR)
	TMPDIR=/tmp yosys -q -l $(FEQ_DIR)/read.log -p "read_verilog -sv -I$(ROOT)/rtl/include $(FEQ_RTL); \
	  hierarchy -check -top gdf_chz; proc; opt_clean; write_verilog -noattr $@"

$(FEQ_DIR)/Vgdf_chz: $(FEQ_DIR)/gdf_chz_native.v $(CHZ_SRC) $(ROOT)/dv/model/gdf_model.h
	verilator --cc --exe --build -O2 -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module gdf_chz \
	  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  --Mdir $(FEQ_DIR)/obj -o $@ $(FEQ_DIR)/gdf_chz_native.v $(CHZ_SRC)

synth-frontend-check: $(FEQ_DIR)/Vgdf_chz
	@for test in $(FEQ_TESTS); do \
	  grep "^$$test " $(ROOT)/dv/unit/chz/tests.list | cut -d' ' -f3- | \
	    sed "s|^|$(FEQ_DIR)/Vgdf_chz |" > $(FEQ_DIR)/$$test.cmd; \
	  sh $(FEQ_DIR)/$$test.cmd > $(FEQ_DIR)/$$test.log 2>&1; \
	  tail -n 1 $(FEQ_DIR)/$$test.log; \
	  tail -n 1 $(FEQ_DIR)/$$test.log | grep -q "^PASS $$test" || exit 1; \
	done
