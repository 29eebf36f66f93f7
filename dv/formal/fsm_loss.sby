[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL gdf_fsm.v gdf_fsm_loss_check.sv gdf_fsm_loss_formal.sv --top gdf_fsm_loss_formal
prep -top gdf_fsm_loss_formal

[files]
../../rtl/gdf_fsm.v
../../rtl/include/gdf_defs.vh
gdf_fsm_loss_check.sv
gdf_fsm_formal_inst.svh
gdf_fsm_loss_formal.sv
