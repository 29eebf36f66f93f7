// Formal top of the configuration swap: the active copy changes only in a swap cycle.
module gdf_csr_swap_formal (
    input wire clk,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    input wire swap,
    input wire [32:0] cnt_inc,
    input wire [3:0] st_state,
    input wire [3:0] st_rx_num,
    input wire st_rx_open,
    input wire st_settled,
    input wire st_ofdm_en,
    input wire st_dsss_en,
    input wire st_pd_busy,
    input wire [27:0] st_gain_index,
    input wire [7:0] st_lna_state,
    input wire [39:0] st_theta,
    input wire [47:0] st_adc_dbfs,
    input wire [47:0] st_p20_dbfs,
    input wire [11:0] st_p20_dbm,
    input wire [95:0] st_ed_dbm,
    input wire st_cca_primary,
    input wire [7:0] st_cca_bitmap,
    input wire [2:0] st_cca_sec,
    input wire [4:0] st_ovf
);

  // reset over the first two cycles, then through the synchronizer
  reg [1:0] reset_count = 2'd0;
  wire rst_n_in = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n_in) reset_count <= reset_count + 2'd1;

  wire rst_n;
  wire rst_done;

  gdf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n),
      .rst_done (rst_done)
  );

  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [23:0] ts_now;
  wire commit_pending;
  wire cfg_enable;
  wire [3:0] cfg_chain_mask;
  wire [1:0] cfg_bw;
  wire cfg_band;
  wire [2:0] cfg_primary;
  wire cfg_rifs_en;
  wire cfg_track_en;
  wire cfg_color_en;
  wire cfg_obss_en;
  wire cfg_dsss_en;
  wire [5:0] cfg_bss_color;
  wire cfg_dc_en;
  wire [3:0] cfg_dc_shift;
  wire [7:0] cfg_clip_win;
  wire [7:0] cfg_sat_thresh;
  wire [9:0] cfg_settle;
  wire [31:0] cfg_lna_gain;
  wire [27:0] cfg_step_index;
  wire [7:0] cfg_step_lna;
  wire [47:0] cfg_cal;
  wire [5:0] cfg_short_win;
  wire [5:0] cfg_long_win;
  wire [11:0] cfg_det_thresh;
  wire [11:0] cfg_rise_thresh;
  wire [11:0] cfg_loss_thresh;
  wire [15:0] cfg_loss_hold;
  wire [11:0] cfg_nbr_margin;
  wire [11:0] cfg_ta;
  wire [11:0] cfg_td;
  wire [5:0] cfg_loop_n;
  wire [7:0] cfg_loop_dev;
  wire [3:0] cfg_loop_large;
  wire [3:0] cfg_loop_small;
  wire [5:0] cfg_ofd_win;
  wire [5:0] cfg_ofd_plateau;
  wire [3:0] cfg_ofd_peaks;
  wire [7:0] cfg_ofd_thresh;
  wire [7:0] cfg_ofd_xthresh;
  wire [127:0] cfg_ofd_tmpl;
  wire [7:0] cfg_dss_thresh;
  wire [3:0] cfg_dss_syms;
  wire [19:0] cfg_wdog;
  wire [19:0] cfg_sig_to;
  wire [19:0] cfg_sfd_to;
  wire [19:0] cfg_hdr_to;
  wire [23:0] cfg_ign_max;
  wire [11:0] cfg_rifs_range;
  wire [11:0] cfg_rifs_wait;
  wire [15:0] cfg_flush;
  wire [15:0] cfg_decode_max;
  wire [11:0] cfg_ed_thresh;
  wire [7:0] cfg_cca_hyst;
  wire [11:0] cfg_s20_thresh;
  wire [11:0] cfg_s40_thresh;
  wire [11:0] cfg_s80_thresh;
  wire [11:0] cfg_obss_thresh;
  wire [4:0] cfg_nbr_hold;
  wire [4:0] cfg_nbr_quiet;
  wire [2:0] cfg_onset_wait;
  wire [6:0] cfg_rise_wait;
  wire [7:0] cfg_onset_drop;
  wire [7:0] cfg_ign_drop;
  wire [7:0] cfg_cap_margin;
  wire [11:0] cfg_lock_deadline;
  wire [7:0] cfg_hist_wait;
  wire [3:0] cfg_dc_acq_len;
  wire [4:0] cfg_fine_wait;
  wire [4:0] cfg_rifs_win;
  wire [4:0] cfg_tmpl_miss;

  gdf_csr #(
      .NUM_CHAINS(1)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_done       (rst_done),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .ts_now         (ts_now),
      .commit_pending (commit_pending),
      .swap           (swap),
      .cnt_inc        (cnt_inc),
      .st_state       (st_state),
      .st_rx_num      (st_rx_num),
      .st_rx_open     (st_rx_open),
      .st_settled     (st_settled),
      .st_ofdm_en     (st_ofdm_en),
      .st_dsss_en     (st_dsss_en),
      .st_pd_busy     (st_pd_busy),
      .st_gain_index  (st_gain_index),
      .st_lna_state   (st_lna_state),
      .st_theta       (st_theta),
      .st_adc_dbfs    (st_adc_dbfs),
      .st_p20_dbfs    (st_p20_dbfs),
      .st_p20_dbm     (st_p20_dbm),
      .st_ed_dbm      (st_ed_dbm),
      .st_cca_primary (st_cca_primary),
      .st_cca_bitmap  (st_cca_bitmap),
      .st_cca_sec     (st_cca_sec),
      .st_ovf         (st_ovf),
      .cfg_enable     (cfg_enable),
      .cfg_chain_mask (cfg_chain_mask),
      .cfg_bw         (cfg_bw),
      .cfg_band       (cfg_band),
      .cfg_primary    (cfg_primary),
      .cfg_rifs_en    (cfg_rifs_en),
      .cfg_track_en   (cfg_track_en),
      .cfg_color_en   (cfg_color_en),
      .cfg_obss_en    (cfg_obss_en),
      .cfg_dsss_en    (cfg_dsss_en),
      .cfg_bss_color  (cfg_bss_color),
      .cfg_dc_en      (cfg_dc_en),
      .cfg_dc_shift   (cfg_dc_shift),
      .cfg_clip_win   (cfg_clip_win),
      .cfg_sat_thresh (cfg_sat_thresh),
      .cfg_settle     (cfg_settle),
      .cfg_lna_gain   (cfg_lna_gain),
      .cfg_step_index (cfg_step_index),
      .cfg_step_lna   (cfg_step_lna),
      .cfg_cal        (cfg_cal),
      .cfg_short_win  (cfg_short_win),
      .cfg_long_win   (cfg_long_win),
      .cfg_det_thresh (cfg_det_thresh),
      .cfg_rise_thresh(cfg_rise_thresh),
      .cfg_loss_thresh(cfg_loss_thresh),
      .cfg_loss_hold  (cfg_loss_hold),
      .cfg_nbr_margin (cfg_nbr_margin),
      .cfg_ta         (cfg_ta),
      .cfg_td         (cfg_td),
      .cfg_loop_n     (cfg_loop_n),
      .cfg_loop_dev   (cfg_loop_dev),
      .cfg_loop_large (cfg_loop_large),
      .cfg_loop_small (cfg_loop_small),
      .cfg_ofd_win    (cfg_ofd_win),
      .cfg_ofd_plateau(cfg_ofd_plateau),
      .cfg_ofd_peaks  (cfg_ofd_peaks),
      .cfg_ofd_thresh (cfg_ofd_thresh),
      .cfg_ofd_xthresh(cfg_ofd_xthresh),
      .cfg_ofd_tmpl   (cfg_ofd_tmpl),
      .cfg_dss_thresh (cfg_dss_thresh),
      .cfg_dss_syms   (cfg_dss_syms),
      .cfg_wdog       (cfg_wdog),
      .cfg_sig_to     (cfg_sig_to),
      .cfg_sfd_to     (cfg_sfd_to),
      .cfg_hdr_to     (cfg_hdr_to),
      .cfg_ign_max    (cfg_ign_max),
      .cfg_rifs_range (cfg_rifs_range),
      .cfg_rifs_wait  (cfg_rifs_wait),
      .cfg_flush      (cfg_flush),
      .cfg_decode_max (cfg_decode_max),
      .cfg_ed_thresh  (cfg_ed_thresh),
      .cfg_cca_hyst   (cfg_cca_hyst),
      .cfg_s20_thresh (cfg_s20_thresh),
      .cfg_s40_thresh (cfg_s40_thresh),
      .cfg_s80_thresh (cfg_s80_thresh),
      .cfg_obss_thresh(cfg_obss_thresh),
      .cfg_nbr_hold   (cfg_nbr_hold),
      .cfg_nbr_quiet  (cfg_nbr_quiet),
      .cfg_onset_wait (cfg_onset_wait),
      .cfg_rise_wait  (cfg_rise_wait),
      .cfg_onset_drop (cfg_onset_drop),
      .cfg_ign_drop   (cfg_ign_drop),
      .cfg_cap_margin (cfg_cap_margin),
      .cfg_lock_deadline(cfg_lock_deadline),
      .cfg_hist_wait  (cfg_hist_wait),
      .cfg_dc_acq_len (cfg_dc_acq_len),
      .cfg_fine_wait  (cfg_fine_wait),
      .cfg_rifs_win   (cfg_rifs_win),
      .cfg_tmpl_miss  (cfg_tmpl_miss)
  );

  // ACTIVE COPY
  localparam integer ACTIVE_W = 773;

  wire [ACTIVE_W-1:0] active = {
    cfg_chain_mask,
    cfg_bw,
    cfg_band,
    cfg_primary,
    cfg_rifs_en,
    cfg_track_en,
    cfg_color_en,
    cfg_obss_en,
    cfg_dsss_en,
    cfg_bss_color,
    cfg_dc_en,
    cfg_dc_shift,
    cfg_clip_win,
    cfg_sat_thresh,
    cfg_settle,
    cfg_lna_gain,
    cfg_step_index,
    cfg_step_lna,
    cfg_cal,
    cfg_short_win,
    cfg_long_win,
    cfg_det_thresh,
    cfg_rise_thresh,
    cfg_loss_thresh,
    cfg_loss_hold,
    cfg_nbr_margin,
    cfg_ta,
    cfg_td,
    cfg_loop_n,
    cfg_loop_dev,
    cfg_loop_large,
    cfg_loop_small,
    cfg_ofd_win,
    cfg_ofd_plateau,
    cfg_ofd_peaks,
    cfg_ofd_thresh,
    cfg_ofd_xthresh,
    cfg_ofd_tmpl,
    cfg_dss_thresh,
    cfg_dss_syms,
    cfg_wdog,
    cfg_sig_to,
    cfg_sfd_to,
    cfg_hdr_to,
    cfg_ign_max,
    cfg_rifs_range,
    cfg_rifs_wait,
    cfg_flush,
    cfg_decode_max,
    cfg_ed_thresh,
    cfg_cca_hyst,
    cfg_s20_thresh,
    cfg_s40_thresh,
    cfg_s80_thresh,
    cfg_obss_thresh,
    cfg_nbr_hold,
    cfg_nbr_quiet,
    cfg_onset_wait,
    cfg_rise_wait,
    cfg_onset_drop,
    cfg_ign_drop,
    cfg_cap_margin,
    cfg_lock_deadline,
    cfg_hist_wait,
    cfg_dc_acq_len,
    cfg_fine_wait,
    cfg_rifs_win,
    cfg_tmpl_miss
  };

  reg [ACTIVE_W-1:0] active_q;
  reg swap_q;
  reg [42*32-1:0] program_q;  // every program word, before a same-cycle write
  reg primed;
  always @(posedge clk) begin
    active_q <= active;
    swap_q <= swap;
    program_q <= u_csr.csr_prog;
    primed <= rst_n;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_active_on_swap : assert (!primed || swap_q || (active == active_q));
      p_swap_copies : assert (!primed || !swap_q || (u_csr.csr_act == program_q));
    end
  end

  // RESET RELEASE
  // The registers and the APB port leave reset together on the third edge
  // after rst_n_in rises, and an access phase of that cycle completes.
  reg [2:0] release_edges = 3'b000;
  always @(posedge clk) release_edges <= {release_edges[1:0], rst_n_in};

  always @(posedge clk) begin
    p_no_transfer_in_reset : assert (rst_n || !pready);
    p_release_third_edge : assert (rst_n == release_edges[2]);
    p_release_with_reset : assert (rst_done == rst_n);
    p_zero_wait_from_release : assert (!rst_n || !(psel && penable) || pready);
  end

endmodule
