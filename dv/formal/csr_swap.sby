[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. gdf_reset_sync.v gdf_csr_cnt.v gdf_csr.v gdf_csr_swap_formal.sv --top gdf_csr_swap_formal
prep -top gdf_csr_swap_formal

[files]
../../rtl/gdf_reset_sync.v
../../rtl/gdf_csr_cnt.v
../../rtl/gdf_csr.v
../../rtl/include/gdf_defs.vh
../../rtl/include/gdf_regs.vh
gdf_csr_swap_formal.sv
