[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G WIDTH=8 -G DEPTH=16 -G ADDR_W=4 gdf_chz_fifo.v gdf_chz_fifo_formal.sv --top gdf_chz_fifo_formal
prep -top gdf_chz_fifo_formal

[files]
../../rtl/gdf_chz_fifo.v
gdf_chz_fifo_formal.sv
