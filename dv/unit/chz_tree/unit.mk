CHZ_TREE_BUILD := $(ROOT)/build/unit-chz_tree
CHZ_TREE_RTL := $(ROOT)/rtl/gdf_chz_rot.v $(sort $(wildcard $(ROOT)/rtl/gdf_chz_hb*.v)) \
	$(sort $(wildcard $(ROOT)/rtl/gdf_chz_tree*.v)) \
	$(filter-out $(ROOT)/rtl/gdf_chz_meas_fir.v,$(wildcard $(ROOT)/rtl/gdf_chz_meas*.v))
CHZ_TREE_MODEL := $(ROOT)/dv/model/gdf_model_tree.cpp
CHZ_TREE_TB := $(ROOT)/dv/unit/chz_tree
# The checker samples rst_n in disable iff while the RTL uses it as an
# asynchronous reset, which Verilator reports as SYNCASYNCNET on the reset port.
# The RTL alone is linted without this waiver.

.PHONY: unit-chz_tree
unit-chz_tree: $(CHZ_TREE_BUILD)/Vtb_chz_tree_top $(CHZ_TREE_BUILD)/coef.txt

$(CHZ_TREE_BUILD)/coef.txt: $(ROOT)/dv/tests/cases/chz_coef.json $(ROOT)/dv/tests/cases/meas_coef.json \
		$(CHZ_TREE_TB)/coef_table.py
	mkdir -p $(CHZ_TREE_BUILD)
	python3 $(CHZ_TREE_TB)/coef_table.py $(ROOT)/dv/tests/cases/chz_coef.json $(ROOT)/dv/tests/cases/meas_coef.json $@

$(CHZ_TREE_BUILD)/Vtb_chz_tree_top: $(CHZ_TREE_RTL) $(CHZ_TREE_TB)/tb_chz_tree_top.v \
		$(CHZ_TREE_TB)/tb_chz_tree.cpp $(ROOT)/dv/sva/gdf_chz_tree_sva.sv $(ROOT)/dv/sva/gdf_chz_meas_sva.sv $(CHZ_TREE_MODEL) \
		$(ROOT)/dv/model/gdf_model.h $(ROOT)/rtl/include/gdf_chz_coef.vh $(ROOT)/rtl/include/gdf_chz_lat.vh \
		$(ROOT)/rtl/include/gdf_chz_meas_coef.vh
	mkdir -p $(CHZ_TREE_BUILD)
	verilator --cc --exe --build -j 2 --assert -Wall -Wno-SYNCASYNCNET -I$(ROOT)/rtl/include \
		-CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/model" -MAKEFLAGS OPT_FAST=-O2 --top-module tb_chz_tree_top \
		--Mdir $(CHZ_TREE_BUILD)/obj -o $(CHZ_TREE_BUILD)/Vtb_chz_tree_top \
		$(CHZ_TREE_RTL) $(CHZ_TREE_TB)/tb_chz_tree_top.v $(ROOT)/dv/sva/gdf_chz_tree_sva.sv $(ROOT)/dv/sva/gdf_chz_meas_sva.sv \
		$(CHZ_TREE_TB)/tb_chz_tree.cpp $(CHZ_TREE_MODEL)
