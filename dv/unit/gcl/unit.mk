GCL_BUILD := $(ROOT)/build/unit-gcl
GCL_SRCS := $(ROOT)/rtl/gdf_gcl_chain.v $(ROOT)/rtl/gdf_gcl.v $(ROOT)/dv/sva/gdf_gcl_sva.sv

.PHONY: unit-gcl
unit-gcl: $(GCL_BUILD)/Vgdf_gcl

$(GCL_BUILD)/Vgdf_gcl: $(GCL_SRCS) $(ROOT)/dv/unit/gcl/tb_gcl.cpp $(ROOT)/rtl/include/gdf_defs.vh
	@mkdir -p $(GCL_BUILD)
	verilator --cc --exe --build -j 2 --assert -Wno-SYNCASYNCNET -MAKEFLAGS OPT_FAST=-O2 \
	  -I$(ROOT)/rtl/include --top-module gdf_gcl -Mdir $(GCL_BUILD) \
	  $(GCL_SRCS) $(ROOT)/dv/unit/gcl/tb_gcl.cpp -o Vgdf_gcl >$(GCL_BUILD)/build.log 2>&1 || \
	  { tail -30 $(GCL_BUILD)/build.log; exit 1; }
