// Cover points of the test plan, bound into the units of the top level or of a unit bench.

// A unit bench defines GDF_COVER_UNIT and the groups of its own units, because a
// bind to a module missing from the build would create a stray instance.
`ifndef GDF_COVER_UNIT
`define GDF_COVER_FSM
`define GDF_COVER_GCL
`define GDF_COVER_CCA
`define GDF_COVER_STREAMS
`define GDF_COVER_CSR
`define GDF_COVER_COUNTERS
`endif

`define GDF_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (expr));

`define GDF_ARC(from, to) \
  c_arc_``from``_``to : cover property (@(posedge clk) disable iff (!rst_n) \
      (state_prev == GDF_ST_``from) && (state == GDF_ST_``to));

`define GDF_REPORT(st, kind) \
  c_report_``st``_``kind : cover property (@(posedge clk) disable iff (!rst_n) \
      fb_take && (state == GDF_ST_``st) && (fb_kind == GDF_FB_``kind));

`define GDF_COUNTER(index, name) \
  if ((index) < COUNT) begin : g_``name \
    c_count_``name``_inc : cover property (@(posedge clk) disable iff (!rst_n) \
        !clear && inc[index] && !(&count[WIDTH*(index)+:WIDTH])); \
    c_count_``name``_sat : cover property (@(posedge clk) disable iff (!rst_n) \
        &count[WIDTH*(index)+:WIDTH]); \
  end

// RECEIVE STATE MACHINE
module gdf_cover_fsm (
    input wire        clk,
    input wire        rst_n,
    input wire        enable,
    input wire [ 3:0] state,
    input wire        fb_valid,
    input wire        fb_take,
    input wire [ 2:0] fb_kind,
    input wire        fb_ok,
    input wire [ 2:0] fb_format,
    input wire        rx_end,
    input wire [ 2:0] rx_end_reason,
    input wire [15:0] cnt_inc,
    input wire        stream_open,
    input wire        streams_idle,
    input wire        commit_pending,
    input wire        swap,
    input wire        color_other,
    input wire        obss_hit,
    input wire        evt_loss,
    input wire        cmd_coarse,
    input wire [ 1:0] gcl_step
);
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [3:0] state_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_prev <= GDF_ST_INIT;
    else state_prev <= state;
  end

  wire in_swap_state = (state == GDF_ST_LISTEN) || (state == GDF_ST_IGNORE);

  // STATES
  `GDF_COVER(c_state_init, state == GDF_ST_INIT)
  `GDF_COVER(c_state_settle, state == GDF_ST_SETTLE)
  `GDF_COVER(c_state_listen, state == GDF_ST_LISTEN)
  `GDF_COVER(c_state_coarse, state == GDF_ST_COARSE)
  `GDF_COVER(c_state_fine, state == GDF_ST_FINE)
  `GDF_COVER(c_state_classify, state == GDF_ST_CLASSIFY)
  `GDF_COVER(c_state_ofdm_sig, state == GDF_ST_OFDM_SIG)
  `GDF_COVER(c_state_rx_hold, state == GDF_ST_RX_HOLD)
  `GDF_COVER(c_state_dsss_sfd, state == GDF_ST_DSSS_SFD)
  `GDF_COVER(c_state_dsss_hdr, state == GDF_ST_DSSS_HDR)
  `GDF_COVER(c_state_rifs, state == GDF_ST_RIFS)
  `GDF_COVER(c_state_ignore, state == GDF_ST_IGNORE)

  // TRANSITIONS
  `GDF_ARC(INIT, SETTLE)
  `GDF_ARC(SETTLE, LISTEN)
  `GDF_ARC(SETTLE, INIT)
  `GDF_ARC(LISTEN, COARSE)
  `GDF_ARC(LISTEN, FINE)
  `GDF_ARC(LISTEN, INIT)
  `GDF_ARC(COARSE, INIT)
  `GDF_ARC(COARSE, IGNORE)
  `GDF_ARC(COARSE, FINE)
  `GDF_ARC(FINE, INIT)
  `GDF_ARC(FINE, IGNORE)
  `GDF_ARC(FINE, COARSE)
  `GDF_ARC(FINE, CLASSIFY)
  `GDF_ARC(FINE, OFDM_SIG)
  `GDF_ARC(FINE, DSSS_SFD)
  `GDF_ARC(CLASSIFY, INIT)
  `GDF_ARC(CLASSIFY, IGNORE)
  `GDF_ARC(CLASSIFY, COARSE)
  `GDF_ARC(CLASSIFY, OFDM_SIG)
  `GDF_ARC(CLASSIFY, DSSS_SFD)
  `GDF_ARC(OFDM_SIG, RX_HOLD)
  `GDF_ARC(OFDM_SIG, IGNORE)
  `GDF_ARC(OFDM_SIG, INIT)
  `GDF_ARC(OFDM_SIG, RIFS)
  `GDF_ARC(RX_HOLD, INIT)
  `GDF_ARC(RX_HOLD, RIFS)
  `GDF_ARC(RX_HOLD, IGNORE)
  `GDF_ARC(DSSS_SFD, DSSS_HDR)
  `GDF_ARC(DSSS_SFD, IGNORE)
  `GDF_ARC(DSSS_SFD, INIT)
  `GDF_ARC(DSSS_HDR, RX_HOLD)
  `GDF_ARC(DSSS_HDR, IGNORE)
  `GDF_ARC(DSSS_HDR, INIT)
  `GDF_ARC(RIFS, FINE)
  `GDF_ARC(RIFS, INIT)
  `GDF_ARC(IGNORE, INIT)
  `GDF_ARC(IGNORE, COARSE)
  `GDF_ARC(IGNORE, FINE)
  `GDF_COVER(c_coarse_again,
             (state_prev == GDF_ST_COARSE) && (state == GDF_ST_COARSE) && cmd_coarse)

  // FEEDBACK REPORTS
  `GDF_REPORT(OFDM_SIG, LSIG)
  `GDF_REPORT(OFDM_SIG, HTSIG)
  `GDF_REPORT(OFDM_SIG, VHTSIGA)
  `GDF_REPORT(OFDM_SIG, HESIGA)
  `GDF_REPORT(OFDM_SIG, HESIGB)
  `GDF_REPORT(RX_HOLD, HTSIG)
  `GDF_REPORT(RX_HOLD, VHTSIGA)
  `GDF_REPORT(RX_HOLD, HESIGA)
  `GDF_REPORT(RX_HOLD, HESIGB)
  `GDF_REPORT(DSSS_SFD, SFD)
  `GDF_REPORT(DSSS_HDR, HDR)
  `GDF_COVER(
      c_report_htgf_first,
      fb_take && (state == GDF_ST_OFDM_SIG) && (fb_kind == GDF_FB_HTSIG) && (fb_format == GDF_FMT_HT_GF))
  `GDF_COVER(c_report_sig_not_ok, fb_take && (state == GDF_ST_OFDM_SIG) && !fb_ok)
  `GDF_COVER(c_report_relock_not_ok, fb_take && (state == GDF_ST_RX_HOLD) && !fb_ok)
  `GDF_COVER(c_report_sfd_not_ok, fb_take && (state == GDF_ST_DSSS_SFD) && !fb_ok)
  `GDF_COVER(c_report_hdr_not_ok, fb_take && (state == GDF_ST_DSSS_HDR) && !fb_ok)
  `GDF_COVER(c_report_stale, cnt_inc[GDF_CNT_STALE-GDF_FSM_CNT_LSB])
  `GDF_COVER(c_report_wrong_number, fb_valid && stream_open && !fb_take)
  `GDF_COVER(c_report_no_reception, fb_valid && !stream_open)

  // RX_END REASONS
  `GDF_COVER(c_end_normal, rx_end && (rx_end_reason == GDF_REASON_END))
  `GDF_COVER(c_end_loss, rx_end && (rx_end_reason == GDF_REASON_LOSS))
  `GDF_COVER(c_end_obss, rx_end && (rx_end_reason == GDF_REASON_OBSS))
  `GDF_COVER(c_end_sig_err, rx_end && (rx_end_reason == GDF_REASON_SIG_ERR))
  `GDF_COVER(c_end_timeout, rx_end && (rx_end_reason == GDF_REASON_TIMEOUT))
  `GDF_COVER(c_end_disable, rx_end && (rx_end_reason == GDF_REASON_DISABLE))

  // OBSS-PD AND RIFS
  `GDF_COVER(c_obss_terminate, fb_take && (fb_kind == GDF_FB_HESIGA) && fb_ok && obss_hit)
  `GDF_COVER(c_obss_other_color_above,
             fb_take && (fb_kind == GDF_FB_HESIGA) && fb_ok && color_other && !obss_hit)
  `GDF_COVER(c_rifs_taken, (state_prev == GDF_ST_RIFS) && (state == GDF_ST_FINE))
  `GDF_COVER(c_rifs_refused,
             (state_prev == GDF_ST_RIFS) && (state == GDF_ST_INIT) && enable && !evt_loss)

  // COARSE STEP 3
  `GDF_COVER(c_sat_step3, cnt_inc[GDF_CNT_SAT_STEP3-GDF_FSM_CNT_LSB])
  `GDF_COVER(c_sat_step3_gcl, cmd_coarse && (gcl_step == 2'd3))

  // SWAP
  `GDF_COVER(c_swap_taken, swap)
  `GDF_COVER(c_swap_held_rx, enable && commit_pending && stream_open)
  `GDF_COVER(c_swap_held_drain,
             enable && commit_pending && in_swap_state && !stream_open && !streams_idle)
endmodule

`ifdef GDF_COVER_FSM
bind gdf_fsm gdf_cover_fsm u_gdf_cover_fsm (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .state         (state),
    .fb_valid      (fb_valid),
    .fb_take       (fb_take),
    .fb_kind       (fb_kind),
    .fb_ok         (fb_ok),
    .fb_format     (fb_format),
    .rx_end        (rx_end),
    .rx_end_reason (rx_end_reason),
    .cnt_inc       (cnt_inc),
    .stream_open   (fsm_stream_open_q),
    .streams_idle  (streams_idle),
    .commit_pending(commit_pending),
    .swap          (swap),
    .color_other   (cfg_color_en && cfg_obss_en && (fb_bss_color != cfg_bss_color)),
    .obss_hit      (obss_hit),
    .evt_loss      (evt_loss),
    .cmd_coarse    (cmd_coarse),
    .gcl_step      (gcl_step)
);
`endif

// GAIN CONTROL
module gdf_cover_gcl (
    input wire       clk,
    input wire       rst_n,
    input wire       coarse_write,
    input wire [1:0] step_next,
    input wire       cmd_relock,
    input wire       run,
    input wire [1:0] cmd_relock_bw,
    input wire       relock_late
);
  `GDF_COVER(c_coarse_step0, coarse_write && (step_next == 2'd0))
  `GDF_COVER(c_coarse_step1, coarse_write && (step_next == 2'd1))
  `GDF_COVER(c_coarse_step2, coarse_write && (step_next == 2'd2))
  `GDF_COVER(c_coarse_step3, coarse_write && (step_next == 2'd3))
  `GDF_COVER(c_relock_bw20, run && cmd_relock && (cmd_relock_bw == 2'd0))
  `GDF_COVER(c_relock_bw40, run && cmd_relock && (cmd_relock_bw == 2'd1))
  `GDF_COVER(c_relock_bw80, run && cmd_relock && (cmd_relock_bw == 2'd2))
  `GDF_COVER(c_relock_bw160, run && cmd_relock && (cmd_relock_bw == 2'd3))
  `GDF_COVER(c_relock_late, relock_late)
endmodule

`ifdef GDF_COVER_GCL
bind gdf_gcl gdf_cover_gcl u_gdf_cover_gcl (
    .clk          (clk),
    .rst_n        (rst_n),
    .coarse_write (coarse_write),
    .step_next    (step_next),
    .cmd_relock   (cmd_relock),
    .run          (run),
    .cmd_relock_bw(cmd_relock_bw),
    .relock_late  (relock_late)
);
`endif

module gdf_cover_gcl_chain (
    input wire       clk,
    input wire       rst_n,
    input wire       fine_apply,
    input wire       run,
    input wire       coarse_write,
    input wire [1:0] lna_now,
    input wire [1:0] lna_fine,
    input wire       loop_apply,
    input wire       settled,
    input wire       index_under,
    input wire       index_over,
    input wire       fine_stage
);
  reg settled_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_prev <= 1'b0;
    else settled_prev <= settled;
  end

  `GDF_COVER(c_lna_up, run && !coarse_write && fine_apply && (lna_fine > lna_now))
  `GDF_COVER(c_lna_down, run && !coarse_write && fine_apply && (lna_fine < lna_now))
  `GDF_COVER(c_fine_index_under, fine_stage && index_under)
  `GDF_COVER(c_fine_index_over, fine_stage && index_over)
  `GDF_COVER(c_loop_large_step, loop_apply && !settled)
  `GDF_COVER(c_loop_small_step, loop_apply && settled)
  `GDF_COVER(c_settled_rise, settled && !settled_prev)
endmodule

`ifdef GDF_COVER_GCL
bind gdf_gcl_chain gdf_cover_gcl_chain u_gdf_cover_gcl_chain (
    .clk         (clk),
    .rst_n       (rst_n),
    .fine_apply  (fine_apply),
    .run         (run),
    .coarse_write(coarse_write),
    .lna_now     (gcl_lna_q),
    .lna_fine    (gcl_lna_s2),
    .loop_apply  (loop_apply),
    .settled     (gcl_settled_q),
    .index_under (index_under),
    .index_over  (index_over),
    .fine_stage  (gcl_fine_s1)
);
`endif

// CCA
module gdf_cover_cca (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire [1:0] cfg_bw,
    input wire       primary_busy,
    input wire [7:0] ed_bitmap,
    input wire       sec20_busy,
    input wire       sec40_busy,
    input wire       sec80_busy
);
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg       primary_prev;
  reg [7:0] ed_prev;
  reg [2:0] sec_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primary_prev <= 1'b0;
      ed_prev      <= 8'd0;
      sec_prev     <= 3'd0;
    end else begin
      primary_prev <= primary_busy;
      ed_prev      <= ed_bitmap;
      sec_prev     <= {sec80_busy, sec40_busy, sec20_busy};
    end
  end

  wire       primary_rise = enable && primary_busy && !primary_prev;
  wire       primary_fall = enable && !primary_busy && primary_prev;
  wire [7:0] ed_rise = {8{enable}} & ed_bitmap & ~ed_prev;
  wire [7:0] ed_fall = {8{enable}} & ~ed_bitmap & ed_prev;
  wire [2:0] sec_now = {sec80_busy, sec40_busy, sec20_busy};
  wire [2:0] sec_rise = {3{enable}} & sec_now & ~sec_prev;
  wire [2:0] sec_fall = {3{enable}} & ~sec_now & sec_prev;

  `GDF_COVER(c_cca_primary_busy_bw20, primary_rise && (cfg_bw == GDF_BW_20))
  `GDF_COVER(c_cca_primary_idle_bw20, primary_fall && (cfg_bw == GDF_BW_20))
  `GDF_COVER(c_cca_primary_busy_bw40, primary_rise && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_primary_idle_bw40, primary_fall && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_primary_busy_bw80, primary_rise && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_primary_idle_bw80, primary_fall && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_primary_busy_bw160, primary_rise && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_primary_idle_bw160, primary_fall && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_ed_busy_bw20, (|ed_rise) && (cfg_bw == GDF_BW_20))
  `GDF_COVER(c_cca_ed_idle_bw20, (|ed_fall) && (cfg_bw == GDF_BW_20))
  `GDF_COVER(c_cca_ed_busy_bw40, (|ed_rise) && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_ed_idle_bw40, (|ed_fall) && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_ed_busy_bw80, (|ed_rise) && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_ed_idle_bw80, (|ed_fall) && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_ed_busy_bw160, (|ed_rise) && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_ed_idle_bw160, (|ed_fall) && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_ed0_busy, ed_rise[0])
  `GDF_COVER(c_cca_ed0_idle, ed_fall[0])
  `GDF_COVER(c_cca_ed1_busy, ed_rise[1])
  `GDF_COVER(c_cca_ed1_idle, ed_fall[1])
  `GDF_COVER(c_cca_ed2_busy, ed_rise[2])
  `GDF_COVER(c_cca_ed2_idle, ed_fall[2])
  `GDF_COVER(c_cca_ed3_busy, ed_rise[3])
  `GDF_COVER(c_cca_ed3_idle, ed_fall[3])
  `GDF_COVER(c_cca_ed4_busy, ed_rise[4])
  `GDF_COVER(c_cca_ed4_idle, ed_fall[4])
  `GDF_COVER(c_cca_ed5_busy, ed_rise[5])
  `GDF_COVER(c_cca_ed5_idle, ed_fall[5])
  `GDF_COVER(c_cca_ed6_busy, ed_rise[6])
  `GDF_COVER(c_cca_ed6_idle, ed_fall[6])
  `GDF_COVER(c_cca_ed7_busy, ed_rise[7])
  `GDF_COVER(c_cca_ed7_idle, ed_fall[7])
  `GDF_COVER(c_cca_sec20_busy_bw40, sec_rise[0] && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_sec20_idle_bw40, sec_fall[0] && (cfg_bw == GDF_BW_40))
  `GDF_COVER(c_cca_sec20_busy_bw80, sec_rise[0] && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_sec20_idle_bw80, sec_fall[0] && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_sec20_busy_bw160, sec_rise[0] && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_sec20_idle_bw160, sec_fall[0] && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_sec40_busy_bw80, sec_rise[1] && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_sec40_idle_bw80, sec_fall[1] && (cfg_bw == GDF_BW_80))
  `GDF_COVER(c_cca_sec40_busy_bw160, sec_rise[1] && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_sec40_idle_bw160, sec_fall[1] && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_sec80_busy_bw160, sec_rise[2] && (cfg_bw == GDF_BW_160))
  `GDF_COVER(c_cca_sec80_idle_bw160, sec_fall[2] && (cfg_bw == GDF_BW_160))
endmodule

`ifdef GDF_COVER_CCA
bind gdf_cca gdf_cover_cca u_gdf_cover_cca (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (enable),
    .cfg_bw      (cfg_bw),
    .primary_busy(primary_busy),
    .ed_bitmap   (ed_bitmap),
    .sec20_busy  (sec20_busy),
    .sec40_busy  (sec40_busy),
    .sec80_busy  (sec80_busy)
);
`endif

// STREAMS
module gdf_cover_streams (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] full,
    input wire [4:0] drop,
    input wire [4:0] drop_start,
    input wire [4:0] drop_last,
    input wire [4:0] sticky_write
);
  `GDF_COVER(c_p20_full, full[0])
  `GDF_COVER(c_p20_overflow, drop[0])
  `GDF_COVER(c_p20_drop_start, drop_start[0])
  `GDF_COVER(c_p20_drop_last, drop_last[0])
  `GDF_COVER(c_p20_sticky_out, sticky_write[0])
  `GDF_COVER(c_s20_full, full[1])
  `GDF_COVER(c_s20_overflow, drop[1])
  `GDF_COVER(c_s20_drop_start, drop_start[1])
  `GDF_COVER(c_s20_drop_last, drop_last[1])
  `GDF_COVER(c_s20_sticky_out, sticky_write[1])
  `GDF_COVER(c_p40_full, full[2])
  `GDF_COVER(c_p40_overflow, drop[2])
  `GDF_COVER(c_p40_drop_start, drop_start[2])
  `GDF_COVER(c_p40_drop_last, drop_last[2])
  `GDF_COVER(c_p40_sticky_out, sticky_write[2])
  `GDF_COVER(c_p80_full, full[3])
  `GDF_COVER(c_p80_overflow, drop[3])
  `GDF_COVER(c_p80_drop_start, drop_start[3])
  `GDF_COVER(c_p80_drop_last, drop_last[3])
  `GDF_COVER(c_p80_sticky_out, sticky_write[3])
  `GDF_COVER(c_w160_full, full[4])
  `GDF_COVER(c_w160_overflow, drop[4])
  `GDF_COVER(c_w160_drop_start, drop_start[4])
  `GDF_COVER(c_w160_drop_last, drop_last[4])
  `GDF_COVER(c_w160_sticky_out, sticky_write[4])
endmodule

`define GDF_STREAM_TAP(signal) \
  {g_out[4].u_out.signal, g_out[3].u_out.signal, g_out[2].u_out.signal, \
   g_out[1].u_out.signal, g_out[0].u_out.signal}

`ifdef GDF_COVER_STREAMS
bind gdf_chz_streams gdf_cover_streams u_gdf_cover_streams (
    .clk         (clk),
    .rst_n       (rst_n),
    .full        (`GDF_STREAM_TAP(fifo_full)),
    .drop        (`GDF_STREAM_TAP(drop)),
    .drop_start  (`GDF_STREAM_TAP(drop) & `GDF_STREAM_TAP(tag_flags[0])),
    .drop_last   (`GDF_STREAM_TAP(drop) & `GDF_STREAM_TAP(tag_flags[1])),
    .sticky_write(`GDF_STREAM_TAP(write) & `GDF_STREAM_TAP(pend_gap))
);
`endif

// REGISTERS AND COUNTERS
module gdf_cover_csr (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire       band,
    input wire [1:0] bw,
    input wire [2:0] primary,
    input wire [3:0] chain_mask,
    input wire       refused
);
  `GDF_COVER(c_band_2g4, enable && (band == 1'b0))
  `GDF_COVER(c_band_5g, enable && (band == 1'b1))
  `GDF_COVER(c_bw20, enable && (bw == 2'd0))
  `GDF_COVER(c_bw40, enable && (bw == 2'd1))
  `GDF_COVER(c_bw80, enable && (bw == 2'd2))
  `GDF_COVER(c_bw160, enable && (bw == 2'd3))
  `GDF_COVER(c_primary0, enable && (primary == 3'd0))
  `GDF_COVER(c_primary1, enable && (primary == 3'd1))
  `GDF_COVER(c_primary2, enable && (primary == 3'd2))
  `GDF_COVER(c_primary3, enable && (primary == 3'd3))
  `GDF_COVER(c_primary4, enable && (primary == 3'd4))
  `GDF_COVER(c_primary5, enable && (primary == 3'd5))
  `GDF_COVER(c_primary6, enable && (primary == 3'd6))
  `GDF_COVER(c_primary7, enable && (primary == 3'd7))
  `GDF_COVER(c_mask1, enable && (chain_mask == 4'd1))
  `GDF_COVER(c_mask2, enable && (chain_mask == 4'd2))
  `GDF_COVER(c_mask3, enable && (chain_mask == 4'd3))
  `GDF_COVER(c_mask4, enable && (chain_mask == 4'd4))
  `GDF_COVER(c_mask5, enable && (chain_mask == 4'd5))
  `GDF_COVER(c_mask6, enable && (chain_mask == 4'd6))
  `GDF_COVER(c_mask7, enable && (chain_mask == 4'd7))
  `GDF_COVER(c_mask8, enable && (chain_mask == 4'd8))
  `GDF_COVER(c_mask9, enable && (chain_mask == 4'd9))
  `GDF_COVER(c_mask10, enable && (chain_mask == 4'd10))
  `GDF_COVER(c_mask11, enable && (chain_mask == 4'd11))
  `GDF_COVER(c_mask12, enable && (chain_mask == 4'd12))
  `GDF_COVER(c_mask13, enable && (chain_mask == 4'd13))
  `GDF_COVER(c_mask14, enable && (chain_mask == 4'd14))
  `GDF_COVER(c_mask15, enable && (chain_mask == 4'd15))
  `GDF_COVER(c_swap_refused, refused)
endmodule

`ifdef GDF_COVER_CSR
bind gdf_csr gdf_cover_csr u_gdf_cover_csr (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (cfg_enable),
    .band      (cfg_band),
    .bw        (cfg_bw),
    .primary   (cfg_primary),
    .chain_mask(cfg_chain_mask),
    .refused   (csr_refused)
);
`endif

module gdf_cover_counters #(
    parameter integer COUNT = 35,
    parameter integer WIDTH = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clear,
    input wire [      COUNT-1:0] inc,
    input wire [COUNT*WIDTH-1:0] count
);
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  generate
    `GDF_COUNTER(GDF_CNT_SAT, sat)
    `GDF_COUNTER(GDF_CNT_DETECT, detect)
    `GDF_COUNTER(GDF_CNT_RISE, rise)
    `GDF_COUNTER(GDF_CNT_LOSS, loss)
    `GDF_COUNTER(GDF_CNT_LEGACY, legacy)
    `GDF_COUNTER(GDF_CNT_HT, ht)
    `GDF_COUNTER(GDF_CNT_VHT, vht)
    `GDF_COUNTER(GDF_CNT_HE, he)
    `GDF_COUNTER(GDF_CNT_DSSS, dsss)
    `GDF_COUNTER(GDF_CNT_DSSS_5G, dsss_5g)
    `GDF_COUNTER(GDF_CNT_WATCHDOG, watchdog)
    `GDF_COUNTER(GDF_CNT_SIG_FAIL, sig_fail)
    `GDF_COUNTER(GDF_CNT_TIMEOUT, timeout)
    `GDF_COUNTER(GDF_CNT_OBSS, obss)
    `GDF_COUNTER(GDF_CNT_STALE, stale)
    `GDF_COUNTER(GDF_CNT_LATE_RELOCK, late_relock)
    `GDF_COUNTER(GDF_CNT_SAT_STEP3, sat_step3)
    `GDF_COUNTER(GDF_CNT_RX_START, rx_start)
    `GDF_COUNTER(GDF_CNT_RX_ABORT, rx_abort)
    `GDF_COUNTER(GDF_CNT_RIFS, rifs)
    `GDF_COUNTER(GDF_CNT_OVF0, ovf_p20)
    `GDF_COUNTER(GDF_CNT_OVF0 + 1, ovf_s20)
    `GDF_COUNTER(GDF_CNT_OVF0 + 2, ovf_p40)
    `GDF_COUNTER(GDF_CNT_OVF0 + 3, ovf_p80)
    `GDF_COUNTER(GDF_CNT_OVF0 + 4, ovf_w160)
    `GDF_COUNTER(GDF_CNT_CLIP0, clip0)
    `GDF_COUNTER(GDF_CNT_CLIP0 + 1, clip1)
    `GDF_COUNTER(GDF_CNT_CLIP0 + 2, clip2)
    `GDF_COUNTER(GDF_CNT_CLIP0 + 3, clip3)
    `GDF_COUNTER(GDF_CNT_INVALID0, invalid0)
    `GDF_COUNTER(GDF_CNT_INVALID0 + 1, invalid1)
    `GDF_COUNTER(GDF_CNT_INVALID0 + 2, invalid2)
    `GDF_COUNTER(GDF_CNT_INVALID0 + 3, invalid3)
    `GDF_COUNTER(GDF_CNT_REFUSED, refused)
    `GDF_COUNTER(GDF_CNT_SWAP, swap)
  endgenerate
endmodule

`ifdef GDF_COVER_COUNTERS
bind gdf_csr_cnt gdf_cover_counters #(
    .COUNT(COUNT),
    .WIDTH(WIDTH)
) u_gdf_cover_counters (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .inc  (inc),
    .count(count)
);
`endif

`undef GDF_COVER
`undef GDF_ARC
`undef GDF_REPORT
`undef GDF_COUNTER
`undef GDF_STREAM_TAP
`undef GDF_COVER_FSM
`undef GDF_COVER_GCL
`undef GDF_COVER_CCA
`undef GDF_COVER_STREAMS
`undef GDF_COVER_CSR
`undef GDF_COVER_COUNTERS
