[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. gdf_fsm.v gdf_chz_evq.v gdf_evq_bound_formal.sv --top gdf_evq_bound_formal
prep -top gdf_evq_bound_formal

[files]
../../rtl/gdf_fsm.v
../../rtl/gdf_chz_evq.v
../../rtl/include/gdf_defs.vh
gdf_evq_bound_formal.sv
