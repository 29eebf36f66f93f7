FSM_BUILD := $(ROOT)/build/unit-fsm
FSM_SRCS := $(ROOT)/rtl/gdf_fsm.v $(ROOT)/dv/sva/gdf_fsm_sva.sv $(ROOT)/dv/sva/gdf_fsm_pair_sva.sv
FSM_MODEL := $(ROOT)/dv/model/ctl/gdf_ctl_fsm.cpp

.PHONY: unit-fsm
unit-fsm: $(FSM_BUILD)/Vgdf_fsm

$(FSM_BUILD)/Vgdf_fsm: $(FSM_SRCS) $(ROOT)/dv/unit/fsm/tb_fsm.cpp $(FSM_MODEL) $(ROOT)/dv/model/ctl/gdf_ctl_model.h \
    $(ROOT)/rtl/include/gdf_defs.vh
	@mkdir -p $(FSM_BUILD)
	verilator --cc --exe --build -j 2 --assert -Wno-SYNCASYNCNET -MAKEFLAGS OPT_FAST=-O2 \
	  -I$(ROOT)/rtl/include --top-module gdf_fsm -Mdir $(FSM_BUILD) -CFLAGS -I$(ROOT)/dv/model/ctl \
	  $(FSM_SRCS) $(ROOT)/dv/unit/fsm/tb_fsm.cpp $(FSM_MODEL) -o Vgdf_fsm >$(FSM_BUILD)/build.log 2>&1 || \
	  { tail -30 $(FSM_BUILD)/build.log; exit 1; }
