# Unit tests of gdf_evt.

ROOT ?= $(CURDIR)
EVT_BUILD := $(ROOT)/build/unit-evt
EVT_RTL := $(ROOT)/rtl/gdf_evt.v
EVT_SVA := $(ROOT)/dv/sva/gdf_evt_sva.sv
EVT_TB := $(ROOT)/dv/unit/evt/tb_evt.cpp

# The bound checkers sample rst_n in disable iff, which Verilator reports as
# SYNCASYNCNET on the RTL reset port. The RTL alone is linted without it.
EVT_VFLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-SYNCASYNCNET \
  -I$(ROOT)/rtl/include --top-module gdf_evt -MAKEFLAGS "OPT_FAST=-O2"

.PHONY: unit-evt unit-evt-build unit-evt-lint

$(EVT_BUILD)/Vgdf_evt: $(EVT_RTL) $(EVT_SVA) $(EVT_TB) $(wildcard $(ROOT)/rtl/include/*.vh)
	mkdir -p $(EVT_BUILD)
	verilator $(EVT_VFLAGS) -Mdir $(EVT_BUILD) $(EVT_RTL) $(EVT_SVA) $(EVT_TB) \
	  -o Vgdf_evt >$(EVT_BUILD)/build.log

unit-evt-lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl/include --top-module gdf_evt $(EVT_RTL)
	slang -q -I$(ROOT)/rtl/include --top gdf_evt $(EVT_RTL)

unit-evt-build: $(EVT_BUILD)/Vgdf_evt

unit-evt: unit-evt-lint unit-evt-build
	$(EVT_BUILD)/Vgdf_evt sat
	$(EVT_BUILD)/Vgdf_evt detect
	$(EVT_BUILD)/Vgdf_evt rise_wait
	$(EVT_BUILD)/Vgdf_evt nbr_quiet
	$(EVT_BUILD)/Vgdf_evt nbr_level
	$(EVT_BUILD)/Vgdf_evt nbr_rise
	$(EVT_BUILD)/Vgdf_evt loss
	$(EVT_BUILD)/Vgdf_evt ign_loss
	$(EVT_BUILD)/Vgdf_evt loss_power
	$(EVT_BUILD)/Vgdf_evt rise_one
	$(EVT_BUILD)/Vgdf_evt random
