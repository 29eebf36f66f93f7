[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. gdf_fsm.v gdf_chz_evq.v gdf_chz_fifo.v gdf_chz_out.v gdf_swap_idle_formal.sv --top gdf_swap_idle_formal
prep -top gdf_swap_idle_formal

[files]
../../rtl/gdf_fsm.v
../../rtl/gdf_chz_evq.v
../../rtl/gdf_chz_fifo.v
../../rtl/gdf_chz_out.v
../../rtl/include/gdf_defs.vh
gdf_fsm_formal_inst.svh
gdf_swap_idle_formal.sv
