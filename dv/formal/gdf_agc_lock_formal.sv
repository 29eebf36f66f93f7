// Formal top of lock-after-settled: gain control and state machine wired as in the top level.
module gdf_agc_lock_formal (
    input wire        clk,
    input wire        enable,
    input wire [23:0] ts_now,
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
    input wire        evq_room,
    input wire        commit_pending,
    input wire [15:0] cfg_decode_max,
    input wire [ 3:0] cfg_chain_mask,
    input wire [ 9:0] cfg_settle,
    input wire [31:0] cfg_lna_gain,
    input wire [27:0] cfg_step_index,
    input wire [ 7:0] cfg_step_lna,
    input wire [11:0] cfg_ta,
    input wire [11:0] cfg_td,
    input wire [ 5:0] cfg_loop_n,
    input wire [ 7:0] cfg_loop_dev,
    input wire [ 3:0] cfg_loop_large,
    input wire [ 3:0] cfg_loop_small,
    input wire        cfg_track_en,
    input wire [23:0] adc_dbfs,
    input wire [23:0] p20_dbfs,
    input wire [ 1:0] short_fill,
    input wire        hist_done,
    input wire [23:0] hist_dbfs
);
  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;


  // configuration held constant
  wire [144:0] cfg_now = {
    cfg_chain_mask,
    cfg_settle,
    cfg_lna_gain,
    cfg_step_index,
    cfg_step_lna,
    cfg_ta,
    cfg_td,
    cfg_loop_n,
    cfg_loop_dev,
    cfg_loop_large,
    cfg_loop_small,
    cfg_track_en,
    cfg_decode_max
  };
  reg [144:0] cfg_q;
  always @(posedge clk) begin
    cfg_q <= cfg_now;
    if (rst_n) assume (cfg_now == cfg_q);
  end

  wire [1:0] gcl_step;
  wire gcl_settle_busy, gcl_settle_done, gcl_settled, gcl_relock_done, gcl_relock_late;
  wire [1:0] gcl_strobe;

  `include "gdf_fsm_formal_inst.svh"

  gdf_gcl #(
      .NUM_CHAINS(2)
  ) u_gcl (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .clear         (swap),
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
      .cfg_hist_wait (8'd255),  // reset value of the field
      .ts_now        (ts_now),
      .cmd_init      (cmd_init),
      .cmd_coarse    (cmd_coarse),
      .cmd_fine      (cmd_fine),
      .cmd_hold      (cmd_hold),
      .cmd_relock    (cmd_relock),
      .cmd_relock_bw (cmd_relock_bw),
      .cmd_stf_ts    (cmd_stf_ts),
      .cmd_ltf_ts    (cmd_ltf_ts),
      .short_valid   (short_valid),
      .adc_dbfs      (adc_dbfs),
      .p20_dbfs      (p20_dbfs),
      .short_fill    (short_fill),
      .hist_req      (),
      .hist_bw       (),
      .hist_ts       (),
      .hist_done     (hist_done),
      .hist_dbfs     (hist_dbfs),
      .rfic_index    (),
      .rfic_lna      (),
      .rfic_strobe   (gcl_strobe),
      .dc_freeze     (),
      .settling      (),
      .settle_end    (),
      .rho           (),
      .theta         (),
      .relock_valid  (),
      .relock_ts     (),
      .step          (gcl_step),
      .settle_busy   (gcl_settle_busy),
      .settle_done   (gcl_settle_done),
      .settled       (gcl_settled),
      .relock_done   (gcl_relock_done),
      .relock_late   (gcl_relock_late)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      p_lock_settled : assert (!rx_lock || gcl_settled);
      // the lock window runs from the rx_lock cycle to the cycle before rx_close
      p_no_strobe_in_window : assert (!(u_fsm.fsm_stream_open_q && (gcl_strobe != 2'b00)));
      h_open_state :
      assert (!u_fsm.fsm_stream_open_q || (u_fsm.fsm_state_q == 4'd6) ||
          (u_fsm.fsm_state_q == 4'd7) || (u_fsm.fsm_state_q == 4'd8) || (u_fsm.fsm_state_q == 4'd9));
      h_cmd_fine : assert (!cmd_fine || (u_fsm.fsm_state_q == 4'd4));
      h_cmd_coarse : assert (!cmd_coarse || (u_fsm.fsm_state_q == 4'd3));
      h_cmd_init : assert (!cmd_init || (u_fsm.fsm_state_q == 4'd1));
      h_open_hold : assert (!u_fsm.fsm_stream_open_q || cmd_hold);
      h_fine0 :
      assert (!(u_gcl.g_chain[0].u_chain.gcl_fine_s1 || u_gcl.g_chain[0].u_chain.gcl_fine_s2) ||
          !u_gcl.g_chain[0].u_chain.gcl_settled_q);
      h_fine1 :
      assert (!(u_gcl.g_chain[1].u_chain.gcl_fine_s1 || u_gcl.g_chain[1].u_chain.gcl_fine_s2) ||
          !u_gcl.g_chain[1].u_chain.gcl_settled_q);
    end
  end

endmodule
