// Formal top of the event queue bound: the state machine and the queue, with free detectors.
module gdf_evq_bound_formal (
    input wire        clk,
    input wire        enable,
    input wire        cfg_band,
    input wire [ 1:0] cfg_bw,
    input wire        cfg_dsss_en,
    input wire        cfg_rifs_en,
    input wire        cfg_color_en,
    input wire        cfg_obss_en,
    input wire [ 5:0] cfg_bss_color,
    input wire [19:0] cfg_wdog,
    input wire [19:0] cfg_sig_to,
    input wire [19:0] cfg_sfd_to,
    input wire [19:0] cfg_hdr_to,
    input wire [23:0] cfg_ign_max,
    input wire [11:0] cfg_rifs_range,
    input wire [11:0] cfg_rifs_wait,
    input wire [15:0] cfg_flush,
    input wire [11:0] cfg_obss_thresh,
    input wire        evt_sat,
    input wire        evt_detect,
    input wire        evt_rise,
    input wire        evt_loss,
    input wire        evt_nbr_block,
    input wire        evt_nbr_quiet,
    input wire        ofd_detect,
    input wire        dss_detect,
    input wire        short_valid,
    input wire        short_full,
    input wire [11:0] p20_dbm,
    input wire [ 1:0] gcl_step,
    input wire        gcl_settle_busy,
    input wire        gcl_settle_done,
    input wire        gcl_settled,
    input wire        gcl_relock_done,
    input wire        gcl_relock_late,
    input wire        fb_valid,
    input wire [ 3:0] fb_rx_num,
    input wire [ 2:0] fb_kind,
    input wire        fb_ok,
    input wire [ 2:0] fb_format,
    input wire [ 1:0] fb_bw,
    input wire [ 5:0] fb_bss_color,
    input wire [23:0] fb_ppdu_end,
    input wire [23:0] fb_field_end,
    input wire        streams_idle,
    input wire        commit_pending,
    input wire [15:0] cfg_decode_max
);
  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // TIMESTAMP
  reg [23:0] ts_now;
  always @(posedge clk) ts_now <= ts_now + 24'd1;

  wire        rx_lock;
  wire        rx_lock_kind;
  wire [23:0] rx_lock_ts;
  wire [ 3:0] rx_lock_num;
  wire        rx_close_abort;
  wire [23:0] rx_close_ts;
  wire        rx_close;
  wire        evq_room;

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
      .cmd_init       (),
      .cmd_coarse     (),
      .cmd_fine       (),
      .cmd_hold       (),
      .cmd_relock     (),
      .cmd_relock_bw  (),
      .cmd_stf_ts     (),
      .cmd_ltf_ts     (),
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
      .rx_start       (),
      .rx_end         (),
      .rx_end_reason  (),
      .pd_busy        (),
      .commit_pending (commit_pending),
      .swap           (),
      .state          (),
      .rx_num         (),
      .rx_open        (),
      .cnt_inc        ()
  );

  // EVENT QUEUE
  wire queue_lost;
  gdf_chz_evq u_evq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ts_now        (ts_now),
      .rx_lock       (rx_lock),
      .rx_lock_kind  (rx_lock_kind),
      .rx_lock_ts    (rx_lock_ts),
      .rx_lock_num   (rx_lock_num),
      .rx_close      (rx_close),
      .rx_close_abort(rx_close_abort),
      .rx_close_ts   (rx_close_ts),
      .cursor_ts     (),
      .cursor_start  (),
      .cursor_last   (),
      .cursor_abort  (),
      .cursor_ofdm   (),
      .cursor_dsss   (),
      .cursor_rx_num (),
      .queue_empty   (),
      .queue_lost    (queue_lost),
      .queue_room    (evq_room),
      .rx_open       (),
      .ofdm_en       (),
      .dsss_en       ()
  );

  always @(posedge clk) begin
    if (rst_n) begin
      p_queue_never_lost : assert (!queue_lost);
    end
  end

endmodule
