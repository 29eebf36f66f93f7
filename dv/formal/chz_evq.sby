[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. gdf_chz_evq.v gdf_chz_evq_formal.sv --top gdf_chz_evq_formal
prep -top gdf_chz_evq_formal

[files]
../../rtl/gdf_chz_evq.v
../../rtl/include/gdf_defs.vh
gdf_chz_evq_formal.sv
