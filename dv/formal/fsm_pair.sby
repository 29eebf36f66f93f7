[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. gdf_fsm.v gdf_fsm_pair_formal.sv --top gdf_fsm_pair_formal
prep -top gdf_fsm_pair_formal

[files]
../../rtl/gdf_fsm.v
../../rtl/include/gdf_defs.vh
gdf_fsm_formal_inst.svh
gdf_fsm_pair_formal.sv
