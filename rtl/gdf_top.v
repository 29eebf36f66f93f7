// Gigue-DFE receive digital front end, four ADC chains to five demodulator streams.
module gdf_top #(
    parameter integer NUM_CHAINS = 4
) (
    input wire clk,
    input wire rst_n,

    // ADC
    input wire [NUM_CHAINS-1:0] adc_valid,
    input wire [NUM_CHAINS*12-1:0] adc_i,
    input wire [NUM_CHAINS*12-1:0] adc_q,

    // RFIC GAIN
    output wire [NUM_CHAINS*7-1:0] rfic_gain_index,
    output wire [NUM_CHAINS*2-1:0] rfic_lna_state,
    output wire [  NUM_CHAINS-1:0] rfic_gain_strobe,

    // STREAMS
    output wire p20_tvalid,
    input wire p20_tready,
    output wire [127:0] p20_tdata,
    output wire [33:0] p20_tuser,
    output wire p20_tlast,
    output wire s20_tvalid,
    input wire s20_tready,
    output wire [127:0] s20_tdata,
    output wire [33:0] s20_tuser,
    output wire s20_tlast,
    output wire p40_tvalid,
    input wire p40_tready,
    output wire [127:0] p40_tdata,
    output wire [33:0] p40_tuser,
    output wire p40_tlast,
    output wire p80_tvalid,
    input wire p80_tready,
    output wire [127:0] p80_tdata,
    output wire [33:0] p80_tuser,
    output wire p80_tlast,
    output wire w160_tvalid,
    input wire w160_tready,
    output wire [127:0] w160_tdata,
    output wire [33:0] w160_tuser,
    output wire w160_tlast,
    output wire ofdm_en,
    output wire dsss_en,

    // DEMODULATOR FEEDBACK
    input wire fb_valid,
    input wire [3:0] fb_rx_num,
    input wire [2:0] fb_kind,
    input wire fb_ok,
    input wire [2:0] fb_format,
    input wire [1:0] fb_bw,
    input wire [5:0] fb_bss_color,
    input wire [23:0] fb_ppdu_end,
    input wire [23:0] fb_field_end,

    // MAC
    output wire cca_primary_busy,
    output wire [7:0] cca_ed_bitmap,
    output wire cca_sec20_busy,
    output wire cca_sec40_busy,
    output wire cca_sec80_busy,
    output wire rx_start,
    output wire rx_end,
    output wire [2:0] rx_end_reason,

    // APB4
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr
);

  `include "gdf_defs.vh"

  localparam integer N = NUM_CHAINS;

  // RESET
  wire rst_n_sync;
  wire rst_done;

  gdf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync),
      .rst_done (rst_done)
  );

  // ACTIVE CONFIGURATION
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
  wire cfg_dc_acq;
  wire [3:0] cfg_dc_shift;
  wire [7:0] cfg_clip_win;
  wire [7:0] cfg_sat_thresh;
  wire [9:0] cfg_settle;
  wire [31:0] cfg_lna_gain;
  wire [27:0] cfg_step_index;
  wire [7:0] cfg_step_lna;
  // The layout build with fewer chains leaves the calibration of the missing chains unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] cfg_cal;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] cfg_short_win;
  wire [5:0] cfg_long_win;
  wire [11:0] cfg_det_thresh;
  wire [11:0] cfg_rise_thresh;
  wire [3:0] cfg_rise_one;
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
  wire [7:0] cfg_ofd_thresh_one;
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

  wire [23:0] ts_now;
  wire csr_commit_pending;

  // UNIT NETS
  wire [N*12-1:0] adc_cond_i;
  wire [N*12-1:0] adc_cond_q;
  wire [N*8-1:0] adc_clip_count;
  wire [N-1:0] adc_clip_inc;
  wire [N-1:0] adc_invalid_inc;
  wire [N-1:0] adc_dc_load;

  wire chz_meas_valid;
  wire [N*8*16-1:0] chz_meas_i;
  wire [N*8*16-1:0] chz_meas_q;
  wire [N*16-1:0] chz_meas_p20_i;
  wire [N*16-1:0] chz_meas_p20_q;
  wire [4:0] chz_ovf_inc;
  wire chz_streams_idle;

  wire pwr_short_valid;
  wire [5:0] pwr_short_win;
  wire [N*12-1:0] pwr_adc_dbfs;
  wire [N*12-1:0] pwr_p20_dbfs;
  wire [11:0] pwr_p20_dbm;
  wire [11:0] pwr_loss_dbm;
  wire [11:0] pwr_p20_old_dbm;
  wire [8*12-1:0] pwr_sub_dbm;
  wire pwr_short_full;
  wire [N-1:0] pwr_short_fill;
  wire pwr_long_valid;
  wire [8*12-1:0] pwr_ed_dbm;
  wire [11:0] pwr_s40_dbm;
  wire [11:0] pwr_s80_dbm;
  wire pwr_long_full;
  wire pwr_hist_done;
  wire [N*12-1:0] pwr_hist_dbfs;

  wire evt_sat;
  wire evt_detect;
  wire evt_rise;
  wire evt_loss;
  wire evt_nbr_block;
  wire evt_nbr_quiet;
  wire [11:0] evt_nbr_level;
  wire evt_nbr_take;
  wire fsm_flushing;
  // Events stay off while the state machine flushes after a swap or enable.
  wire evt_enable = cfg_enable & ~fsm_flushing;
  wire [3:0] evt_cnt_inc;

  wire ofd_detect;
  wire dss_detect;

  wire [N-1:0] gcl_dc_freeze;
  wire [N-1:0] gcl_settling;
  wire [N-1:0] gcl_settle_end;
  wire [N*8-1:0] gcl_rho;
  wire [N*10-1:0] gcl_theta;
  wire gcl_relock_valid;
  wire [23:0] gcl_relock_ts;
  wire [1:0] gcl_step;
  wire gcl_settle_busy;
  wire gcl_settle_done;
  wire gcl_settled;
  wire gcl_relock_done;
  wire gcl_relock_late;
  wire gcl_hist_req;
  wire [1:0] gcl_hist_bw;
  wire [23:0] gcl_hist_ts;

  wire fsm_cmd_init;
  wire fsm_cmd_coarse;
  wire fsm_cmd_fine;
  wire fsm_cmd_hold;
  wire fsm_cmd_relock;
  wire [1:0] fsm_cmd_relock_bw;
  wire [23:0] fsm_cmd_stf_ts;
  wire [23:0] fsm_cmd_ltf_ts;
  wire fsm_corr_restart;
  wire fsm_dc_hold;
  wire fsm_dc_restore;
  wire fsm_rx_lock;
  wire fsm_rx_lock_kind;
  wire [23:0] fsm_rx_lock_ts;
  wire [3:0] fsm_rx_lock_num;
  wire fsm_rx_close;
  wire fsm_rx_close_abort;
  wire [23:0] fsm_rx_close_ts;
  wire fsm_pd_busy;
  wire fsm_swap;
  wire [3:0] fsm_state;
  wire [3:0] fsm_rx_num;
  wire fsm_rx_open;
  wire [15:0] fsm_cnt_inc;
  wire fsm_lock_defer_inc;
  wire fsm_lock_late_inc;
  wire fsm_ign_loss_en;
  wire [11:0] fsm_ign_loss_dbm;
  wire chz_evq_room;

  wire [N-1:0] gcl_rfic_strobe;
  wire [N*7-1:0] gcl_rfic_index;
  wire [N*2-1:0] gcl_rfic_lna;

  assign rfic_gain_strobe = gcl_rfic_strobe;
  assign rfic_gain_index  = gcl_rfic_index;
  assign rfic_lna_state   = gcl_rfic_lna;

  // ADC CONDITIONING
  genvar chain;
  generate
    for (chain = 0; chain < N; chain = chain + 1) begin : g_adc
      // The per-sample clip flag is left open because saturation works on the windowed count.
      /* verilator lint_off PINCONNECTEMPTY */
      gdf_adc u_adc (
          .clk           (clk),
          .rst_n         (rst_n_sync),
          .enable        (cfg_enable),
          .clear         (fsm_swap),
          .cfg_dc_en     (cfg_dc_en),
          .cfg_dc_acq    (cfg_dc_acq),
          .cfg_dc_acq_len(cfg_dc_acq_len),
          .cfg_dc_shift  (cfg_dc_shift),
          .cfg_clip_win  (cfg_clip_win),
          .adc_valid     (adc_valid[chain]),
          .adc_i         (adc_i[chain*12+:12]),
          .adc_q         (adc_q[chain*12+:12]),
          .dc_freeze     (gcl_dc_freeze[chain] | fsm_dc_hold),
          .dc_restore    (fsm_dc_restore),
          .gain_hold     (fsm_cmd_hold),
          .settling      (gcl_dc_freeze[chain]),
          .settle_end    (gcl_settle_end[chain]),
          .cond_i        (adc_cond_i[chain*12+:12]),
          .cond_q        (adc_cond_q[chain*12+:12]),
          .clip          (),
          .clip_count    (adc_clip_count[chain*8+:8]),
          .clip_inc      (adc_clip_inc[chain]),
          .invalid_inc   (adc_invalid_inc[chain]),
          .dc_load       (adc_dc_load[chain])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // CHANNELIZER AND STREAMS
  gdf_chz #(
      .NUM_CHAINS(N)
  ) u_chz (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .enable        (cfg_enable),
      .clear         (fsm_swap),
      .cfg_chain_mask(cfg_chain_mask),
      .cfg_bw        (cfg_bw),
      .cfg_primary   (cfg_primary),
      .ts_now        (ts_now),
      .adc_i         (adc_cond_i),
      .adc_q         (adc_cond_q),
      .meas_valid    (chz_meas_valid),
      .meas_i        (chz_meas_i),
      .meas_q        (chz_meas_q),
      .meas_p20_i    (chz_meas_p20_i),
      .meas_p20_q    (chz_meas_p20_q),
      .theta         (gcl_theta),
      .relock_valid  (gcl_relock_valid),
      .relock_ts     (gcl_relock_ts),
      .rx_lock       (fsm_rx_lock),
      .rx_lock_kind  (fsm_rx_lock_kind),
      .rx_lock_ts    (fsm_rx_lock_ts),
      .rx_lock_num   (fsm_rx_lock_num),
      .rx_close      (fsm_rx_close),
      .rx_close_abort(fsm_rx_close_abort),
      .rx_close_ts   (fsm_rx_close_ts),
      .streams_idle  (chz_streams_idle),
      .evq_room      (chz_evq_room),
      .p20_tvalid    (p20_tvalid),
      .p20_tready    (p20_tready),
      .p20_tdata     (p20_tdata),
      .p20_tuser     (p20_tuser),
      .p20_tlast     (p20_tlast),
      .s20_tvalid    (s20_tvalid),
      .s20_tready    (s20_tready),
      .s20_tdata     (s20_tdata),
      .s20_tuser     (s20_tuser),
      .s20_tlast     (s20_tlast),
      .p40_tvalid    (p40_tvalid),
      .p40_tready    (p40_tready),
      .p40_tdata     (p40_tdata),
      .p40_tuser     (p40_tuser),
      .p40_tlast     (p40_tlast),
      .p80_tvalid    (p80_tvalid),
      .p80_tready    (p80_tready),
      .p80_tdata     (p80_tdata),
      .p80_tuser     (p80_tuser),
      .p80_tlast     (p80_tlast),
      .w160_tvalid   (w160_tvalid),
      .w160_tready   (w160_tready),
      .w160_tdata    (w160_tdata),
      .w160_tuser    (w160_tuser),
      .w160_tlast    (w160_tlast),
      .ofdm_en       (ofdm_en),
      .dsss_en       (dsss_en),
      .ovf_inc       (chz_ovf_inc)
  );

  // POWER
  gdf_pwr #(
      .NUM_CHAINS(N)
  ) u_pwr (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .enable        (cfg_enable),
      .clear         (fsm_swap),
      .cfg_chain_mask(cfg_chain_mask),
      .cfg_bw        (cfg_bw),
      .cfg_primary   (cfg_primary),
      .cfg_short_win (cfg_short_win),
      .cfg_long_win  (cfg_long_win),
      .cfg_cal       (cfg_cal[N*12-1:0]),
      .ts_now        (ts_now),
      .adc_i         (adc_cond_i),
      .adc_q         (adc_cond_q),
      .meas_valid    (chz_meas_valid),
      .meas_i        (chz_meas_i),
      .meas_q        (chz_meas_q),
      .rho           (gcl_rho),
      .settling      (gcl_settling),
      .settle_end    (gcl_settle_end),
      .gain_write    (|gcl_rfic_strobe),
      .gain_init     (fsm_cmd_init),
      .hist_req      (gcl_hist_req),
      .hist_bw       (gcl_hist_bw),
      .hist_ts       (gcl_hist_ts),
      .hist_done     (pwr_hist_done),
      .hist_dbfs     (pwr_hist_dbfs),
      .short_win     (pwr_short_win),
      .short_valid   (pwr_short_valid),
      .adc_dbfs      (pwr_adc_dbfs),
      .p20_dbfs      (pwr_p20_dbfs),
      .p20_dbm       (pwr_p20_dbm),
      .loss_dbm      (pwr_loss_dbm),
      .p20_old_dbm   (pwr_p20_old_dbm),
      .sub_dbm       (pwr_sub_dbm),
      .short_full    (pwr_short_full),
      .short_fill    (pwr_short_fill),
      .long_valid    (pwr_long_valid),
      .ed_dbm        (pwr_ed_dbm),
      .s40_dbm       (pwr_s40_dbm),
      .s80_dbm       (pwr_s80_dbm),
      .long_full     (pwr_long_full)
  );

  // EVENTS
  gdf_evt #(
      .NUM_CHAINS(N)
  ) u_evt (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .enable         (evt_enable),
      .clear          (fsm_swap),
      .cfg_chain_mask (cfg_chain_mask),
      .cfg_bw         (cfg_bw),
      .cfg_primary    (cfg_primary),
      .cfg_sat_thresh (cfg_sat_thresh),
      .cfg_clip_win   (cfg_clip_win),
      .cfg_det_thresh (cfg_det_thresh),
      .cfg_rise_thresh(cfg_rise_thresh),
      .cfg_rise_one   (cfg_rise_one),
      .cfg_loss_thresh(cfg_loss_thresh),
      .cfg_loss_hold  (cfg_loss_hold),
      .cfg_nbr_margin (cfg_nbr_margin),
      .cfg_nbr_hold   (cfg_nbr_hold),
      .cfg_nbr_quiet  (cfg_nbr_quiet),
      .cfg_rise_wait  (cfg_rise_wait),
      .cfg_onset_drop (cfg_onset_drop),
      .cfg_onset_wait (cfg_onset_wait),
      .ign_loss_en    (fsm_ign_loss_en),
      .ign_loss_dbm   (fsm_ign_loss_dbm),
      .clip_count     (adc_clip_count),
      .gain_write     (|gcl_rfic_strobe),
      .settling       (gcl_settle_busy),
      .dc_load        (|adc_dc_load),
      .short_valid    (pwr_short_valid),
      .short_win      (pwr_short_win),
      .p20_dbm        (pwr_p20_dbm),
      .loss_dbm       (pwr_loss_dbm),
      .p20_old_dbm    (pwr_p20_old_dbm),
      .sub_dbm        (pwr_sub_dbm),
      .short_full     (pwr_short_full),
      .sat            (evt_sat),
      .detect         (evt_detect),
      .rise           (evt_rise),
      .loss           (evt_loss),
      .nbr_block      (evt_nbr_block),
      .nbr_quiet      (evt_nbr_quiet),
      .nbr_level      (evt_nbr_level),
      .nbr_take       (evt_nbr_take),
      .cnt_inc        (evt_cnt_inc)
  );

  // OFDM DETECTOR
  gdf_ofd #(
      .NUM_CHAINS(N)
  ) u_ofd (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .enable            (cfg_enable),
      .clear             (fsm_swap),
      .restart           (fsm_corr_restart),
      .cfg_chain_mask    (cfg_chain_mask),
      .cfg_ofd_win       (cfg_ofd_win),
      .cfg_ofd_plateau   (cfg_ofd_plateau),
      .cfg_ofd_peaks     (cfg_ofd_peaks),
      .cfg_ofd_thresh    (cfg_ofd_thresh),
      .cfg_ofd_thresh_one(cfg_ofd_thresh_one),
      .cfg_ofd_xthresh   (cfg_ofd_xthresh),
      .cfg_ofd_tmpl      (cfg_ofd_tmpl),
      .cfg_tmpl_miss     (cfg_tmpl_miss),
      .meas_valid        (chz_meas_valid),
      .meas_p20_i        (chz_meas_p20_i),
      .meas_p20_q        (chz_meas_p20_q),
      .rho               (gcl_rho),
      .settling          (gcl_settling),
      .detect            (ofd_detect)
  );

  // DSSS DETECTOR
  gdf_dss #(
      .NUM_CHAINS(N)
  ) u_dss (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .enable        (cfg_enable),
      .clear         (fsm_swap),
      .restart       (fsm_corr_restart),
      .cfg_chain_mask(cfg_chain_mask),
      .cfg_dss_thresh(cfg_dss_thresh),
      .cfg_dss_syms  (cfg_dss_syms),
      .meas_valid    (chz_meas_valid),
      .meas_p20_i    (chz_meas_p20_i),
      .meas_p20_q    (chz_meas_p20_q),
      .rho           (gcl_rho),
      .settling      (gcl_settling),
      .detect        (dss_detect)
  );

  // GAIN CONTROL
  gdf_gcl #(
      .NUM_CHAINS(N)
  ) u_gcl (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .enable        (cfg_enable),
      .clear         (fsm_swap),
      .cfg_chain_mask(cfg_chain_mask),
      .cfg_bw        (cfg_bw),
      .cfg_settle    (cfg_settle),
      .cfg_lna_gain  (cfg_lna_gain),
      .cfg_step_index(cfg_step_index),
      .cfg_step_lna  (cfg_step_lna),
      .cfg_ta        (cfg_ta),
      .cfg_td        (cfg_td),
      .cfg_loop_n    (cfg_loop_n),
      .cfg_loop_dev  (cfg_loop_dev),
      .cfg_loop_large(cfg_loop_large),
      .cfg_loop_small(cfg_loop_small),
      .cfg_track_en  (cfg_track_en),
      .cfg_hist_wait (cfg_hist_wait),
      .ts_now        (ts_now),
      .cmd_init      (fsm_cmd_init),
      .cmd_coarse    (fsm_cmd_coarse),
      .cmd_fine      (fsm_cmd_fine),
      .cmd_hold      (fsm_cmd_hold),
      .cmd_relock    (fsm_cmd_relock),
      .cmd_relock_bw (fsm_cmd_relock_bw),
      .cmd_stf_ts    (fsm_cmd_stf_ts),
      .cmd_ltf_ts    (fsm_cmd_ltf_ts),
      .short_valid   (pwr_short_valid),
      .adc_dbfs      (pwr_adc_dbfs),
      .p20_dbfs      (pwr_p20_dbfs),
      .short_fill    (pwr_short_fill),
      .hist_req      (gcl_hist_req),
      .hist_bw       (gcl_hist_bw),
      .hist_ts       (gcl_hist_ts),
      .hist_done     (pwr_hist_done),
      .hist_dbfs     (pwr_hist_dbfs),
      .rfic_index    (gcl_rfic_index),
      .rfic_lna      (gcl_rfic_lna),
      .rfic_strobe   (gcl_rfic_strobe),
      .dc_freeze     (gcl_dc_freeze),
      .settling      (gcl_settling),
      .settle_end    (gcl_settle_end),
      .rho           (gcl_rho),
      .theta         (gcl_theta),
      .relock_valid  (gcl_relock_valid),
      .relock_ts     (gcl_relock_ts),
      .step          (gcl_step),
      .settle_busy   (gcl_settle_busy),
      .settle_done   (gcl_settle_done),
      .settled       (gcl_settled),
      .relock_done   (gcl_relock_done),
      .relock_late   (gcl_relock_late)
  );

  // RECEIVE STATE MACHINE
  gdf_fsm u_fsm (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .enable           (cfg_enable),
      .ts_now           (ts_now),
      .cfg_band         (cfg_band),
      .cfg_bw           (cfg_bw),
      .cfg_dsss_en      (cfg_dsss_en),
      .cfg_rifs_en      (cfg_rifs_en),
      .cfg_color_en     (cfg_color_en),
      .cfg_obss_en      (cfg_obss_en),
      .cfg_bss_color    (cfg_bss_color),
      .cfg_wdog         (cfg_wdog),
      .cfg_sig_to       (cfg_sig_to),
      .cfg_sfd_to       (cfg_sfd_to),
      .cfg_hdr_to       (cfg_hdr_to),
      .cfg_ign_max      (cfg_ign_max),
      .cfg_rifs_range   (cfg_rifs_range),
      .cfg_rifs_wait    (cfg_rifs_wait),
      .cfg_flush        (cfg_flush),
      .cfg_decode_max   (cfg_decode_max),
      .cfg_loss_hold    (cfg_loss_hold),
      .cfg_obss_thresh  (cfg_obss_thresh),
      .cfg_lock_deadline(cfg_lock_deadline),
      .cfg_ign_drop     (cfg_ign_drop),
      .cfg_cap_margin   (cfg_cap_margin),
      .cfg_fine_wait    (cfg_fine_wait),
      .cfg_rifs_win     (cfg_rifs_win),
      .cfg_nbr_margin   (cfg_nbr_margin),
      .evt_sat          (evt_sat),
      .evt_detect       (evt_detect),
      .evt_rise         (evt_rise),
      .evt_loss         (evt_loss),
      .evt_nbr_block    (evt_nbr_block),
      .evt_nbr_quiet    (evt_nbr_quiet),
      .evt_nbr_level    (evt_nbr_level),
      .evt_nbr_take     (evt_nbr_take),
      .ofd_detect       (ofd_detect),
      .dss_detect       (dss_detect),
      .short_valid      (pwr_short_valid),
      .short_full       (pwr_short_full),
      .short_win        (pwr_short_win),
      .p20_dbm          (pwr_p20_dbm),
      .gcl_step         (gcl_step),
      .gcl_settle_busy  (gcl_settle_busy),
      .gcl_settle_done  (gcl_settle_done),
      .gcl_settled      (gcl_settled),
      .gcl_relock_done  (gcl_relock_done),
      .gcl_relock_late  (gcl_relock_late),
      .cmd_init         (fsm_cmd_init),
      .cmd_coarse       (fsm_cmd_coarse),
      .cmd_fine         (fsm_cmd_fine),
      .cmd_hold         (fsm_cmd_hold),
      .cmd_relock       (fsm_cmd_relock),
      .cmd_relock_bw    (fsm_cmd_relock_bw),
      .cmd_stf_ts       (fsm_cmd_stf_ts),
      .cmd_ltf_ts       (fsm_cmd_ltf_ts),
      .corr_restart     (fsm_corr_restart),
      .dc_hold          (fsm_dc_hold),
      .dc_restore       (fsm_dc_restore),
      .fb_valid         (fb_valid),
      .fb_rx_num        (fb_rx_num),
      .fb_kind          (fb_kind),
      .fb_ok            (fb_ok),
      .fb_format        (fb_format),
      .fb_bw            (fb_bw),
      .fb_bss_color     (fb_bss_color),
      .fb_ppdu_end      (fb_ppdu_end),
      .fb_field_end     (fb_field_end),
      .rx_lock          (fsm_rx_lock),
      .rx_lock_kind     (fsm_rx_lock_kind),
      .rx_lock_ts       (fsm_rx_lock_ts),
      .rx_lock_num      (fsm_rx_lock_num),
      .rx_close         (fsm_rx_close),
      .rx_close_abort   (fsm_rx_close_abort),
      .rx_close_ts      (fsm_rx_close_ts),
      .streams_idle     (chz_streams_idle),
      .evq_room         (chz_evq_room),
      .rx_start         (rx_start),
      .rx_end           (rx_end),
      .rx_end_reason    (rx_end_reason),
      .pd_busy          (fsm_pd_busy),
      .commit_pending   (csr_commit_pending),
      .swap             (fsm_swap),
      .flushing         (fsm_flushing),
      .state            (fsm_state),
      .rx_num           (fsm_rx_num),
      .rx_open          (fsm_rx_open),
      .cnt_inc          (fsm_cnt_inc),
      .lock_defer_inc   (fsm_lock_defer_inc),
      .lock_late_inc    (fsm_lock_late_inc),
      .ign_loss_en      (fsm_ign_loss_en),
      .ign_loss_dbm     (fsm_ign_loss_dbm)
  );

  // CCA
  gdf_cca u_cca (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .enable        (cfg_enable),
      .clear         (fsm_swap),
      .cfg_bw        (cfg_bw),
      .cfg_primary   (cfg_primary),
      .cfg_ed_thresh (cfg_ed_thresh),
      .cfg_cca_hyst  (cfg_cca_hyst),
      .cfg_s20_thresh(cfg_s20_thresh),
      .cfg_s40_thresh(cfg_s40_thresh),
      .cfg_s80_thresh(cfg_s80_thresh),
      .long_valid    (pwr_long_valid),
      .ed_dbm        (pwr_ed_dbm),
      .s40_dbm       (pwr_s40_dbm),
      .s80_dbm       (pwr_s80_dbm),
      .long_full     (pwr_long_full),
      .pd_busy       (fsm_pd_busy),
      .primary_busy  (cca_primary_busy),
      .ed_bitmap     (cca_ed_bitmap),
      .sec20_busy    (cca_sec20_busy),
      .sec40_busy    (cca_sec40_busy),
      .sec80_busy    (cca_sec80_busy)
  );

  // REGISTERS
  wire [GDF_CNT_EXT-1:0] cnt_inc;
  wire [GDF_MAX_CHAINS-1:0] clip_inc_all;
  wire [GDF_MAX_CHAINS-1:0] invalid_inc_all;
  wire [GDF_MAX_CHAINS*12-1:0] adc_dbfs_all;
  wire [GDF_MAX_CHAINS*12-1:0] p20_dbfs_all;
  wire [GDF_MAX_CHAINS*7-1:0] index_all;
  wire [GDF_MAX_CHAINS*2-1:0] lna_all;
  wire [GDF_MAX_CHAINS*10-1:0] theta_all;

  // Status of chains that the layout build leaves out reads as zero.
  assign clip_inc_all = {{(GDF_MAX_CHAINS - N) {1'b0}}, adc_clip_inc};
  assign invalid_inc_all = {{(GDF_MAX_CHAINS - N) {1'b0}}, adc_invalid_inc};
  assign adc_dbfs_all = {{((GDF_MAX_CHAINS - N) * 12) {1'b0}}, pwr_adc_dbfs};
  assign p20_dbfs_all = {{((GDF_MAX_CHAINS - N) * 12) {1'b0}}, pwr_p20_dbfs};
  assign index_all = {{((GDF_MAX_CHAINS - N) * 7) {1'b0}}, gcl_rfic_index};
  assign lna_all = {{((GDF_MAX_CHAINS - N) * 2) {1'b0}}, gcl_rfic_lna};
  assign theta_all = {{((GDF_MAX_CHAINS - N) * 10) {1'b0}}, gcl_theta};

  assign cnt_inc = {invalid_inc_all, clip_inc_all, chz_ovf_inc, fsm_cnt_inc, evt_cnt_inc};

  gdf_csr #(
      .NUM_CHAINS(N)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .rst_done          (rst_done),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .ts_now            (ts_now),
      .commit_pending    (csr_commit_pending),
      .swap              (fsm_swap),
      .cnt_inc           (cnt_inc),
      .lock_defer_inc    (fsm_lock_defer_inc),
      .lock_late_inc     (fsm_lock_late_inc),
      .st_state          (fsm_state),
      .st_rx_num         (fsm_rx_num),
      .st_rx_open        (fsm_rx_open),
      .st_settled        (gcl_settled),
      .st_ofdm_en        (ofdm_en),
      .st_dsss_en        (dsss_en),
      .st_pd_busy        (fsm_pd_busy),
      .st_gain_index     (index_all),
      .st_lna_state      (lna_all),
      .st_theta          (theta_all),
      .st_adc_dbfs       (adc_dbfs_all),
      .st_p20_dbfs       (p20_dbfs_all),
      .st_p20_dbm        (pwr_p20_dbm),
      .st_ed_dbm         (pwr_ed_dbm),
      .st_cca_primary    (cca_primary_busy),
      .st_cca_bitmap     (cca_ed_bitmap),
      .st_cca_sec        ({cca_sec80_busy, cca_sec40_busy, cca_sec20_busy}),
      .st_ovf            (chz_ovf_inc),
      .cfg_enable        (cfg_enable),
      .cfg_chain_mask    (cfg_chain_mask),
      .cfg_bw            (cfg_bw),
      .cfg_band          (cfg_band),
      .cfg_primary       (cfg_primary),
      .cfg_rifs_en       (cfg_rifs_en),
      .cfg_track_en      (cfg_track_en),
      .cfg_color_en      (cfg_color_en),
      .cfg_obss_en       (cfg_obss_en),
      .cfg_dsss_en       (cfg_dsss_en),
      .cfg_bss_color     (cfg_bss_color),
      .cfg_dc_en         (cfg_dc_en),
      .cfg_dc_acq        (cfg_dc_acq),
      .cfg_dc_shift      (cfg_dc_shift),
      .cfg_clip_win      (cfg_clip_win),
      .cfg_sat_thresh    (cfg_sat_thresh),
      .cfg_settle        (cfg_settle),
      .cfg_lna_gain      (cfg_lna_gain),
      .cfg_step_index    (cfg_step_index),
      .cfg_step_lna      (cfg_step_lna),
      .cfg_cal           (cfg_cal),
      .cfg_short_win     (cfg_short_win),
      .cfg_long_win      (cfg_long_win),
      .cfg_det_thresh    (cfg_det_thresh),
      .cfg_rise_thresh   (cfg_rise_thresh),
      .cfg_rise_one      (cfg_rise_one),
      .cfg_loss_thresh   (cfg_loss_thresh),
      .cfg_loss_hold     (cfg_loss_hold),
      .cfg_nbr_margin    (cfg_nbr_margin),
      .cfg_ta            (cfg_ta),
      .cfg_td            (cfg_td),
      .cfg_loop_n        (cfg_loop_n),
      .cfg_loop_dev      (cfg_loop_dev),
      .cfg_loop_large    (cfg_loop_large),
      .cfg_loop_small    (cfg_loop_small),
      .cfg_ofd_win       (cfg_ofd_win),
      .cfg_ofd_plateau   (cfg_ofd_plateau),
      .cfg_ofd_peaks     (cfg_ofd_peaks),
      .cfg_ofd_thresh    (cfg_ofd_thresh),
      .cfg_ofd_thresh_one(cfg_ofd_thresh_one),
      .cfg_ofd_xthresh   (cfg_ofd_xthresh),
      .cfg_ofd_tmpl      (cfg_ofd_tmpl),
      .cfg_dss_thresh    (cfg_dss_thresh),
      .cfg_dss_syms      (cfg_dss_syms),
      .cfg_wdog          (cfg_wdog),
      .cfg_sig_to        (cfg_sig_to),
      .cfg_sfd_to        (cfg_sfd_to),
      .cfg_hdr_to        (cfg_hdr_to),
      .cfg_ign_max       (cfg_ign_max),
      .cfg_rifs_range    (cfg_rifs_range),
      .cfg_rifs_wait     (cfg_rifs_wait),
      .cfg_flush         (cfg_flush),
      .cfg_decode_max    (cfg_decode_max),
      .cfg_ed_thresh     (cfg_ed_thresh),
      .cfg_cca_hyst      (cfg_cca_hyst),
      .cfg_s20_thresh    (cfg_s20_thresh),
      .cfg_s40_thresh    (cfg_s40_thresh),
      .cfg_s80_thresh    (cfg_s80_thresh),
      .cfg_obss_thresh   (cfg_obss_thresh),
      .cfg_nbr_hold      (cfg_nbr_hold),
      .cfg_nbr_quiet     (cfg_nbr_quiet),
      .cfg_onset_wait    (cfg_onset_wait),
      .cfg_rise_wait     (cfg_rise_wait),
      .cfg_onset_drop    (cfg_onset_drop),
      .cfg_ign_drop      (cfg_ign_drop),
      .cfg_cap_margin    (cfg_cap_margin),
      .cfg_lock_deadline (cfg_lock_deadline),
      .cfg_hist_wait     (cfg_hist_wait),
      .cfg_dc_acq_len    (cfg_dc_acq_len),
      .cfg_fine_wait     (cfg_fine_wait),
      .cfg_rifs_win      (cfg_rifs_win),
      .cfg_tmpl_miss     (cfg_tmpl_miss)
  );

endmodule
