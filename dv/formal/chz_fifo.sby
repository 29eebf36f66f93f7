[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL gdf_chz_fifo.v gdf_chz_fifo_formal.sv --top gdf_chz_fifo_formal
prep -top gdf_chz_fifo_formal

[files]
../../rtl/gdf_chz_fifo.v
gdf_chz_fifo_formal.sv
