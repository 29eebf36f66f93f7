+incdir+rtl/include
rtl/gdf_reset_sync.v
rtl/gdf_ram_1r1w.v
rtl/gdf_ram_sp.v
rtl/gdf_adc.v
rtl/gdf_chz.v
rtl/gdf_pwr.v
rtl/gdf_evt.v
rtl/gdf_ofd.v
rtl/gdf_dss.v
rtl/gdf_gcl.v
rtl/gdf_fsm.v
rtl/gdf_cca.v
rtl/gdf_csr.v
rtl/gdf_top.v
