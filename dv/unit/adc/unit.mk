.PHONY: unit-adc

ADC_BUILD := $(ROOT)/build/unit-adc
ADC_RTL   := $(ROOT)/rtl/gdf_adc.v
ADC_SVA   := $(ROOT)/dv/sva/gdf_adc_sva.sv
ADC_TB    := $(ROOT)/dv/unit/adc/tb_adc.cpp

unit-adc: $(ADC_BUILD)/Vgdf_adc

$(ADC_BUILD)/Vgdf_adc: $(ADC_RTL) $(ADC_SVA) $(ADC_TB)
	mkdir -p $(ADC_BUILD)
	# The checkers' disable iff samples the asynchronous reset.
	verilator --cc --exe --build --assert -Wall -Wno-SYNCASYNCNET -j 2 --top-module gdf_adc \
	  -I$(ROOT)/rtl/include -CFLAGS "-std=c++17 -O2" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  --Mdir $(ADC_BUILD)/obj -o $@ $(ADC_RTL) $(ADC_SVA) $(ADC_TB)
