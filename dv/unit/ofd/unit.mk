.PHONY: unit-ofd

OFD_BUILD  := $(ROOT)/build/unit-ofd
OFD_TB     := $(ROOT)/dv/unit/ofd/tb_ofd.cpp $(ROOT)/dv/unit/ofd/det_stim.h $(ROOT)/dv/unit/ofd/det_bench.h
OFD_RTL    := $(ROOT)/rtl/gdf_ram_1r1w.v $(ROOT)/rtl/gdf_ofd_chain.v $(ROOT)/rtl/gdf_ofd.v
OFD_SVA    := $(ROOT)/dv/sva/gdf_ofd_sva.sv $(ROOT)/dv/sva/gdf_ofd_chain_sva.sv
OFD_VFLAGS := --cc --exe --build --assert -Wall -Wno-DECLFILENAME -j 2 --top-module gdf_ofd \
              -I$(ROOT)/rtl/include -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/unit/ofd" \
              -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

unit-ofd: $(OFD_BUILD)/Vgdf_ofd

$(OFD_BUILD)/Vgdf_ofd: $(OFD_RTL) $(OFD_SVA) $(OFD_TB)
	mkdir -p $(OFD_BUILD)
	verilator $(OFD_VFLAGS) --Mdir $(OFD_BUILD)/obj -o $@ $(OFD_RTL) $(OFD_SVA) \
	  $(ROOT)/dv/unit/ofd/tb_ofd.cpp
