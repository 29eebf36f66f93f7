.PHONY: unit-dss_exact unit-dss_exact-build

DSSX_BUILD  := $(ROOT)/build/unit-dss_exact
DSSX_TB     := $(ROOT)/dv/unit/dss_exact/tb_dss_exact.cpp $(ROOT)/dv/unit/dss_exact/dss_model.h \
               $(ROOT)/dv/unit/ofd/det_stim.h
DSSX_RTL    := $(ROOT)/rtl/gdf_dss_chain.v $(ROOT)/rtl/gdf_dss.v
DSSX_SVA    := $(ROOT)/dv/sva/gdf_dss_sva.sv $(ROOT)/dv/sva/gdf_dss_chain_sva.sv
DSSX_VFLAGS := --cc --exe --build --assert -Wall -Wno-DECLFILENAME -j 2 --top-module gdf_dss \
               -I$(ROOT)/rtl/include \
               -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/unit/dss_exact -I$(ROOT)/dv/unit/ofd" \
               -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

unit-dss_exact: unit-dss_exact-build

unit-dss_exact-build: $(DSSX_BUILD)/Vgdf_dss

$(DSSX_BUILD)/Vgdf_dss: $(DSSX_RTL) $(DSSX_SVA) $(DSSX_TB)
	mkdir -p $(DSSX_BUILD)
	verilator $(DSSX_VFLAGS) --Mdir $(DSSX_BUILD)/obj -o $@ $(DSSX_RTL) $(DSSX_SVA) \
	  $(ROOT)/dv/unit/dss_exact/tb_dss_exact.cpp
