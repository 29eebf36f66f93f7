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

# NETLIST CHECK
# Runs outside CI, on a netlist that make synth has already written. The
# one-chain netlist (make synth SYN_CHAINS=1) is the default because the
# four-chain one is too slow in Icarus. make gate-rtl runs the same bench on
# the RTL with the behavioural RAM models.
GATE_CHAINS ?= 1
GATE_DIR := $(ROOT)/build/gate
GATE_NETLIST ?= $(SYN_WORK)/results/asap7/gdf/gdf_top_c$(GATE_CHAINS)/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RTL_FILES = $(addprefix $(ROOT)/,$(filter-out +%,$(shell cat $(ROOT)/rtl/gdf.f)))

.PHONY: gate gate-rtl

gate:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist at $(GATE_NETLIST), run make synth SYN_CHAINS=$(GATE_CHAINS) first"; exit 1; }
	mkdir -p $(GATE_DIR)
	iverilog -g2005 -s tb_gate -Ptb_gate.NUM_CHAINS=$(GATE_CHAINS) -o $(GATE_DIR)/gate_c$(GATE_CHAINS).vvp \
	  $(ROOT)/dv/gate/tb_gate.v $(GATE_NETLIST) $(GATE_CELLS) $(wildcard $(ROOT)/syn/models/*.v)
	vvp -n $(GATE_DIR)/gate_c$(GATE_CHAINS).vvp | tee $(GATE_DIR)/gate_c$(GATE_CHAINS).log
	@tail -n 1 $(GATE_DIR)/gate_c$(GATE_CHAINS).log | grep -q "^PASS gate"

gate-rtl:
	mkdir -p $(GATE_DIR)
	iverilog -g2005 -DGATE_RTL -I$(ROOT)/rtl/include -s tb_gate -Ptb_gate.NUM_CHAINS=$(GATE_CHAINS) \
	  -o $(GATE_DIR)/rtl_c$(GATE_CHAINS).vvp $(ROOT)/dv/gate/tb_gate.v $(GATE_RTL_FILES)
	vvp -n $(GATE_DIR)/rtl_c$(GATE_CHAINS).vvp | tee $(GATE_DIR)/rtl_c$(GATE_CHAINS).log
	@tail -n 1 $(GATE_DIR)/rtl_c$(GATE_CHAINS).log | grep -q "^PASS gate"
