[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL gdf_gcl_chain.v gdf_gcl.v gdf_fsm.v gdf_agc_lock_formal.sv --top gdf_agc_lock_formal
prep -top gdf_agc_lock_formal

[files]
../../rtl/gdf_gcl_chain.v
../../rtl/gdf_gcl.v
../../rtl/gdf_fsm.v
../../rtl/include/gdf_defs.vh
gdf_fsm_formal_inst.svh
gdf_agc_lock_formal.sv
