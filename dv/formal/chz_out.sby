[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. gdf_chz_fifo.v gdf_chz_out.v gdf_chz_out_formal.sv --top gdf_chz_out_formal
prep -top gdf_chz_out_formal

[files]
../../rtl/gdf_chz_fifo.v
../../rtl/gdf_chz_out.v
../../rtl/include/gdf_defs.vh
gdf_chz_out_formal.sv
