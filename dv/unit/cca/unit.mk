# Unit tests of gdf_cca.

ROOT ?= $(CURDIR)
CCA_BUILD := $(ROOT)/build/unit-cca
CCA_RTL := $(ROOT)/rtl/gdf_cca.v
CCA_SVA := $(ROOT)/dv/sva/gdf_cca_sva.sv
CCA_TB := $(ROOT)/dv/unit/cca/tb_cca.cpp

# The bound checkers sample rst_n in disable iff, which Verilator reports as
# SYNCASYNCNET on the RTL reset port. The RTL alone is linted without it.
CCA_VFLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-SYNCASYNCNET \
  -I$(ROOT)/rtl/include --top-module gdf_cca -MAKEFLAGS "OPT_FAST=-O2"

.PHONY: unit-cca unit-cca-build unit-cca-lint

$(CCA_BUILD)/Vgdf_cca: $(CCA_RTL) $(CCA_SVA) $(CCA_TB) $(ROOT)/rtl/include/gdf_defs.vh
	mkdir -p $(CCA_BUILD)
	verilator $(CCA_VFLAGS) -Mdir $(CCA_BUILD) $(CCA_RTL) $(CCA_SVA) $(CCA_TB) \
	  -o Vgdf_cca >$(CCA_BUILD)/build.log

unit-cca-lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl/include --top-module gdf_cca $(CCA_RTL)
	slang -q -I$(ROOT)/rtl/include --top gdf_cca $(CCA_RTL)

unit-cca-build: $(CCA_BUILD)/Vgdf_cca

unit-cca: unit-cca-lint unit-cca-build
	$(CCA_BUILD)/Vgdf_cca wander
	$(CCA_BUILD)/Vgdf_cca refill
	$(CCA_BUILD)/Vgdf_cca random
