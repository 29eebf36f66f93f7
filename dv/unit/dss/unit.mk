.PHONY: unit-dss

DSS_BUILD  := $(ROOT)/build/unit-dss
DSS_TB     := $(ROOT)/dv/unit/dss/tb_dss.cpp $(ROOT)/dv/unit/ofd/det_stim.h $(ROOT)/dv/unit/ofd/det_bench.h
DSS_RTL    := $(ROOT)/rtl/gdf_dss_chain.v $(ROOT)/rtl/gdf_dss.v
DSS_SVA    := $(ROOT)/dv/sva/gdf_dss_sva.sv $(ROOT)/dv/sva/gdf_dss_chain_sva.sv
DSS_VFLAGS := --cc --exe --build --assert -Wall -Wno-DECLFILENAME -j 2 --top-module gdf_dss \
              -I$(ROOT)/rtl/include -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/unit/dss -I$(ROOT)/dv/unit/ofd" \
              -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

unit-dss: $(DSS_BUILD)/Vgdf_dss

$(DSS_BUILD)/Vgdf_dss: $(DSS_RTL) $(DSS_SVA) $(DSS_TB)
	mkdir -p $(DSS_BUILD)
	verilator $(DSS_VFLAGS) --Mdir $(DSS_BUILD)/obj -o $@ $(DSS_RTL) $(DSS_SVA) \
	  $(ROOT)/dv/unit/dss/tb_dss.cpp
