.PHONY: unit-adc_model

ADCM_BUILD := $(ROOT)/build/unit-adc_model
ADCM_SRC   := $(ROOT)/dv/unit/adc_model/tb_adc.cpp $(ROOT)/dv/model/gdf_model_adc.cpp
ADCM_DEPS  := $(ADCM_SRC) $(ROOT)/dv/model/gdf_model.h $(ROOT)/rtl/gdf_adc.v

unit-adc_model: $(ADCM_BUILD)/Vgdf_adc

$(ADCM_BUILD)/Vgdf_adc: $(ADCM_DEPS)
	mkdir -p $(ADCM_BUILD)
	cd $(ROOT) && verilator --cc --exe --build --assert -O2 -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module gdf_adc -Irtl/include -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/model" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" --Mdir $(ADCM_BUILD)/obj -o $@ \
	  rtl/gdf_ram_1r1w.v rtl/gdf_adc.v $(ADCM_SRC)
