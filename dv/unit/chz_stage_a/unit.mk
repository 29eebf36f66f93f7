CHZ_STAGE_A_BUILD := $(ROOT)/build/unit-chz_stage_a
CHZ_STAGE_A_RTL := $(sort $(wildcard $(ROOT)/rtl/gdf_chz_hb*.v))
CHZ_STAGE_A_TB := $(ROOT)/dv/unit/chz_stage_a/tb_chz_stage_a.v

.PHONY: unit-chz_stage_a
unit-chz_stage_a: $(CHZ_STAGE_A_BUILD)/Vtb_chz_stage_a

$(CHZ_STAGE_A_BUILD)/Vtb_chz_stage_a: $(CHZ_STAGE_A_RTL) $(CHZ_STAGE_A_TB) $(ROOT)/rtl/include/gdf_chz_coef.vh \
		$(ROOT)/rtl/include/gdf_chz_a_width.vh $(ROOT)/rtl/include/gdf_chz_lat.vh
	mkdir -p $(CHZ_STAGE_A_BUILD)
	verilator --binary -j 2 -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl/include \
		-CFLAGS -O2 -MAKEFLAGS OPT_FAST=-O2 --top-module tb_chz_stage_a \
		--Mdir $(CHZ_STAGE_A_BUILD)/obj -o $(CHZ_STAGE_A_BUILD)/Vtb_chz_stage_a \
		$(CHZ_STAGE_A_RTL) $(CHZ_STAGE_A_TB)
