+incdir+rtl/include
rtl/gdf_reset_sync.v
rtl/gdf_ram_1r1w.v
rtl/gdf_adc.v
rtl/gdf_cca.v
rtl/gdf_chz.v
rtl/gdf_chz_delay.v
rtl/gdf_chz_evq.v
rtl/gdf_chz_fifo.v
rtl/gdf_chz_hb.v
rtl/gdf_chz_hb_const.v
rtl/gdf_chz_hb_const_line.v
rtl/gdf_chz_hb_const_out.v
rtl/gdf_chz_hb_const_sum.v
rtl/gdf_chz_hb_rail.v
rtl/gdf_chz_hb_round.v
rtl/gdf_chz_hb_seq.v
rtl/gdf_chz_meas.v
rtl/gdf_chz_meas_branch.v
rtl/gdf_chz_meas_dft.v
rtl/gdf_chz_meas_legs.v
rtl/gdf_chz_meas_p20.v
rtl/gdf_chz_meas_rot.v
rtl/gdf_chz_meas_seg.v
rtl/gdf_chz_meas_seq.v
rtl/gdf_chz_meas_twiddle.v
rtl/gdf_chz_out.v
rtl/gdf_chz_pipe.v
rtl/gdf_chz_rot.v
rtl/gdf_chz_streams.v
rtl/gdf_chz_theta.v
rtl/gdf_chz_theta_line.v
rtl/gdf_chz_tree.v
rtl/gdf_chz_tree_rot.v
rtl/gdf_csr.v
rtl/gdf_csr_cnt.v
rtl/gdf_dss.v
rtl/gdf_dss_chain.v
rtl/gdf_evt.v
rtl/gdf_fsm.v
rtl/gdf_gcl.v
rtl/gdf_gcl_chain.v
rtl/gdf_ofd.v
rtl/gdf_ofd_chain.v
rtl/gdf_pwr.v
rtl/gdf_pwr_comb.v
rtl/gdf_pwr_engine.v
rtl/gdf_pwr_hist.v
rtl/gdf_pwr_ladd.v
rtl/gdf_pwr_log.v
rtl/gdf_top.v
