# Unit tests of the channelizer output stage.

ROOT ?= $(CURDIR)
CHZS_BUILD := $(ROOT)/build/unit-chz_streams
CHZS_RTL := $(sort $(wildcard $(ROOT)/rtl/gdf_chz*.v)) $(ROOT)/rtl/gdf_ram_1r1w.v
CHZS_INC := $(wildcard $(ROOT)/rtl/include/gdf_*.vh)
CHZS_SVA := $(ROOT)/dv/sva/gdf_chz_sva.sv
CHZS_TB := $(ROOT)/dv/unit/chz_streams/tb_chz_streams.cpp
CHZS_TESTS := timing tags backpressure merge enable enable_lock theta gain wrap

# The bound checkers sample rst_n in disable iff, which Verilator reports as
# SYNCASYNCNET on the RTL reset port.
CHZS_VFLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-SYNCASYNCNET \
  -I$(ROOT)/rtl/include --top-module gdf_chz -CFLAGS "-std=c++17 -O2" \
  -MAKEFLAGS "OPT_FAST=-O2"

.PHONY: unit-chz_streams unit-chz_streams-build

$(CHZS_BUILD)/Vgdf_chz: $(CHZS_RTL) $(CHZS_INC) $(CHZS_SVA) $(CHZS_TB)
	mkdir -p $(CHZS_BUILD)
	verilator $(CHZS_VFLAGS) -Mdir $(CHZS_BUILD)/obj $(CHZS_RTL) $(CHZS_SVA) $(CHZS_TB) \
	  -o $(CHZS_BUILD)/Vgdf_chz >$(CHZS_BUILD)/build.log

unit-chz_streams-build: $(CHZS_BUILD)/Vgdf_chz

unit-chz_streams: unit-chz_streams-build
	@for t in $(CHZS_TESTS); do $(CHZS_BUILD)/Vgdf_chz $$t || exit 1; done
