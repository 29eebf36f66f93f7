[options]
mode prove
depth 52

[engines]
abc pdr
smtbmc yices

[script]
read_slang -DFORMAL -I. gdf_fsm.v gdf_chz_evq.v gdf_evq_bound_formal.sv --top gdf_evq_bound_formal
prep -top gdf_evq_bound_formal

[files]
../../rtl/gdf_fsm.v
../../rtl/gdf_chz_evq.v
../../rtl/include/gdf_defs.vh
gdf_fsm_formal_inst.svh
gdf_evq_bound_formal.sv
