.PHONY: unit-pwr_model

PWRM_BUILD := $(ROOT)/build/unit-pwr_model
PWRM_SRC   := $(ROOT)/dv/unit/pwr_model/tb_pwr.cpp $(ROOT)/dv/model/gdf_model_pwr.cpp
PWRM_RTL   := rtl/gdf_ram_1r1w.v $(sort $(wildcard $(ROOT)/rtl/gdf_pwr*.v))

unit-pwr_model: $(PWRM_BUILD)/Vgdf_pwr

$(PWRM_BUILD)/Vgdf_pwr: $(PWRM_SRC) $(ROOT)/dv/model/gdf_model.h $(wildcard $(ROOT)/rtl/gdf_pwr*.v)
	mkdir -p $(PWRM_BUILD)
	cd $(ROOT) && verilator --cc --exe --build --assert -O2 -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module gdf_pwr -Irtl/include -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" --Mdir $(PWRM_BUILD)/obj -o $@ \
	  $(PWRM_RTL) $(PWRM_SRC)
