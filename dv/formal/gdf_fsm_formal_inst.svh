// The state machine with every input taken by name from the formal top, which
// declares them. evt_nbr_level, evt_nbr_take, cfg_nbr_margin and short_win stay
// open, so the solver drives them freely.
  wire        cmd_init;
  wire        cmd_coarse;
  wire        cmd_fine;
  wire        cmd_hold;
  wire        cmd_relock;
  wire [ 1:0] cmd_relock_bw;
  wire [23:0] cmd_stf_ts;
  wire [23:0] cmd_ltf_ts;
  wire        rx_lock;
  wire        rx_lock_kind;
  wire [23:0] rx_lock_ts;
  wire [ 3:0] rx_lock_num;
  wire        rx_close;
  wire        rx_close_abort;
  wire [23:0] rx_close_ts;
  wire        rx_start;
  wire        rx_end;
  wire [ 2:0] rx_end_reason;
  wire        swap;
  wire [ 3:0] state;

  gdf_fsm u_fsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .ts_now         (ts_now),
      .cfg_band       (cfg_band),
      .cfg_bw         (cfg_bw),
      .cfg_dsss_en    (cfg_dsss_en),
      .cfg_rifs_en    (cfg_rifs_en),
      .cfg_color_en   (cfg_color_en),
      .cfg_obss_en    (cfg_obss_en),
      .cfg_bss_color  (cfg_bss_color),
      .cfg_wdog       (cfg_wdog),
      .cfg_sig_to     (cfg_sig_to),
      .cfg_sfd_to     (cfg_sfd_to),
      .cfg_hdr_to     (cfg_hdr_to),
      .cfg_ign_max    (cfg_ign_max),
      .cfg_rifs_range (cfg_rifs_range),
      .cfg_rifs_wait  (cfg_rifs_wait),
      .cfg_flush      (cfg_flush),
      .cfg_decode_max (cfg_decode_max),
      .cfg_loss_hold  (16'd1280),
      .cfg_obss_thresh(cfg_obss_thresh),
      .cfg_lock_deadline(12'd2047),  // reset values of the fields
      .cfg_ign_drop   (8'd80),
      .cfg_cap_margin (8'd24),
      .cfg_fine_wait  (5'd16),
      .cfg_rifs_win   (5'd28),
      .evt_sat        (evt_sat),
      .evt_detect     (evt_detect),
      .evt_rise       (evt_rise),
      .evt_loss       (evt_loss),
      .evt_nbr_block  (evt_nbr_block),
      .evt_nbr_quiet  (evt_nbr_quiet),
      .ofd_detect     (ofd_detect),
      .dss_detect     (dss_detect),
      .short_valid    (short_valid),
      .short_full     (short_full),
      .p20_dbm        (p20_dbm),
      .gcl_step       (gcl_step),
      .gcl_settle_busy(gcl_settle_busy),
      .gcl_settle_done(gcl_settle_done),
      .gcl_settled    (gcl_settled),
      .gcl_relock_done(gcl_relock_done),
      .gcl_relock_late(gcl_relock_late),
      .cmd_init       (cmd_init),
      .cmd_coarse     (cmd_coarse),
      .cmd_fine       (cmd_fine),
      .cmd_hold       (cmd_hold),
      .cmd_relock     (cmd_relock),
      .cmd_relock_bw  (cmd_relock_bw),
      .cmd_stf_ts     (cmd_stf_ts),
      .cmd_ltf_ts     (cmd_ltf_ts),
      .corr_restart   (),
      .fb_valid       (fb_valid),
      .fb_rx_num      (fb_rx_num),
      .fb_kind        (fb_kind),
      .fb_ok          (fb_ok),
      .fb_format      (fb_format),
      .fb_bw          (fb_bw),
      .fb_bss_color   (fb_bss_color),
      .fb_ppdu_end    (fb_ppdu_end),
      .fb_field_end   (fb_field_end),
      .rx_lock        (rx_lock),
      .rx_lock_kind   (rx_lock_kind),
      .rx_lock_ts     (rx_lock_ts),
      .rx_lock_num    (rx_lock_num),
      .rx_close       (rx_close),
      .rx_close_abort (rx_close_abort),
      .rx_close_ts    (rx_close_ts),
      .streams_idle   (streams_idle),
      .evq_room       (evq_room),
      .rx_start       (rx_start),
      .rx_end         (rx_end),
      .rx_end_reason  (rx_end_reason),
      .pd_busy        (),
      .commit_pending (commit_pending),
      .swap           (swap),
      .state          (state),
      .rx_num         (),
      .rx_open        (),
      .cnt_inc        ()
  );
