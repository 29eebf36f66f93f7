.PHONY: unit-pwr

PWR_BUILD := $(ROOT)/build/unit-pwr
PWR_RTL   := $(addprefix $(ROOT)/rtl/,gdf_ram_1r1w.v gdf_pwr_log.v gdf_pwr_ladd.v gdf_pwr_comb.v \
               gdf_pwr_engine.v gdf_pwr_hist.v gdf_pwr.v)
PWR_SVA   := $(ROOT)/dv/sva/gdf_pwr_sva.sv
PWR_TB    := $(ROOT)/dv/unit/pwr/tb_pwr.cpp

unit-pwr: $(PWR_BUILD)/Vgdf_pwr

$(PWR_BUILD)/Vgdf_pwr: $(PWR_RTL) $(PWR_SVA) $(PWR_TB) $(ROOT)/rtl/include/gdf_pwr_tab.vh \
  $(ROOT)/rtl/include/gdf_pwr_defs.vh
	mkdir -p $(PWR_BUILD)
	# The checkers' disable iff samples the asynchronous reset.
	verilator --cc --exe --build --assert -Wall -Wno-SYNCASYNCNET -j 2 --top-module gdf_pwr \
	  -I$(ROOT)/rtl/include -CFLAGS "-std=c++17 -O2" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  --Mdir $(PWR_BUILD)/obj -o $@ $(PWR_RTL) $(PWR_SVA) $(PWR_TB)
