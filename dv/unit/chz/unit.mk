.PHONY: unit-chz

CHZ_BUILD := $(ROOT)/build/unit-chz
CHZ_SRC   := $(ROOT)/dv/unit/chz/tb_chz.cpp $(ROOT)/dv/model/gdf_model_chz.cpp $(ROOT)/dv/model/gdf_model_tree.cpp
CHZ_RTL   := $(sort $(wildcard $(ROOT)/rtl/gdf_chz*.v)) $(ROOT)/rtl/gdf_ram_1r1w.v
CHZ_SVA   := $(wildcard $(ROOT)/dv/sva/gdf_chz*.sv)

unit-chz: $(CHZ_BUILD)/Vgdf_chz

$(CHZ_BUILD)/Vgdf_chz: $(CHZ_SRC) $(ROOT)/dv/model/gdf_model.h $(CHZ_RTL) $(CHZ_SVA)
	mkdir -p $(CHZ_BUILD)
	cd $(ROOT) && verilator --cc --exe --build --assert -O2 -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module gdf_chz -Irtl/include -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" --Mdir $(CHZ_BUILD)/obj -o $@ \
	  $(CHZ_RTL) $(CHZ_SVA) $(CHZ_SRC)
