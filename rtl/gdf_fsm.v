// Receive state machine.
module gdf_fsm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire [23:0] ts_now,
    input  wire        cfg_band,
    input  wire [ 1:0] cfg_bw,
    input  wire        cfg_dsss_en,
    input  wire        cfg_rifs_en,
    input  wire        cfg_color_en,
    input  wire        cfg_obss_en,
    input  wire [ 5:0] cfg_bss_color,
    input  wire [19:0] cfg_wdog,
    input  wire [19:0] cfg_sig_to,
    input  wire [19:0] cfg_sfd_to,
    input  wire [19:0] cfg_hdr_to,
    input  wire [23:0] cfg_ign_max,
    input  wire [11:0] cfg_rifs_range,
    input  wire [11:0] cfg_rifs_wait,
    input  wire [15:0] cfg_flush,
    input  wire [15:0] cfg_decode_max,
    input  wire [15:0] cfg_loss_hold,
    input  wire [11:0] cfg_obss_thresh,
    input  wire [11:0] cfg_lock_deadline,
    input  wire [ 7:0] cfg_ign_drop,
    input  wire [ 7:0] cfg_cap_margin,
    input  wire [ 4:0] cfg_fine_wait,
    input  wire [ 4:0] cfg_rifs_win,
    input  wire [11:0] cfg_nbr_margin,
    input  wire        evt_sat,
    input  wire        evt_detect,
    input  wire        evt_rise,
    input  wire        evt_loss,
    input  wire        evt_nbr_block,
    input  wire        evt_nbr_quiet,
    input  wire [11:0] evt_nbr_level,
    input  wire        evt_nbr_take,
    input  wire        ofd_detect,
    input  wire        dss_detect,
    input  wire        short_valid,
    input  wire        short_full,
    input  wire [ 5:0] short_win,
    input  wire [11:0] p20_dbm,
    input  wire [ 1:0] gcl_step,
    input  wire        gcl_settle_busy,
    input  wire        gcl_settle_done,
    input  wire        gcl_settled,
    input  wire        gcl_relock_done,
    input  wire        gcl_relock_late,
    output wire        cmd_init,
    output wire        cmd_coarse,
    output wire        cmd_fine,
    output wire        cmd_hold,
    output wire        cmd_relock,
    output wire [ 1:0] cmd_relock_bw,
    output wire [23:0] cmd_stf_ts,
    output wire [23:0] cmd_ltf_ts,
    output wire        corr_restart,
    input  wire        fb_valid,
    input  wire [ 3:0] fb_rx_num,
    input  wire [ 2:0] fb_kind,
    input  wire        fb_ok,
    input  wire [ 2:0] fb_format,
    input  wire [ 1:0] fb_bw,
    input  wire [ 5:0] fb_bss_color,
    input  wire [23:0] fb_ppdu_end,
    input  wire [23:0] fb_field_end,
    output wire        rx_lock,
    output wire        rx_lock_kind,
    output wire [23:0] rx_lock_ts,
    output wire [ 3:0] rx_lock_num,
    output wire        rx_close,
    output wire        rx_close_abort,
    output wire [23:0] rx_close_ts,
    input  wire        streams_idle,
    input  wire        evq_room,
    output wire        rx_start,
    output wire        rx_end,
    output wire [ 2:0] rx_end_reason,
    output wire        pd_busy,
    input  wire        commit_pending,
    output wire        swap,
    output wire        flushing,
    output wire [ 3:0] state,
    output wire [ 3:0] rx_num,
    output wire        rx_open,
    output wire [15:0] cnt_inc,
    output wire        lock_defer_inc,
    output wire        lock_late_inc,
    output wire        ign_loss_en,
    output wire [11:0] ign_loss_dbm,
    output wire        dc_hold,
    output wire        dc_restore
);
  // The shared include holds constants that this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TIMER_W = 24;
  localparam integer HOLDOFF_W = 17;
  localparam integer SAMPLE_W = 5;
  // L-SIG ends 20 us after the L-STF start, which is before the lock
  localparam [HOLDOFF_W-1:0] LSIG_END = 17'd6400;
  // A PPDU locked more than 2048 cycles after its start is lost at its SIG, so the energy of one
  // that can still be received lasts to lock + 4351 or later, and its loss comes at least
  // LOSS_HOLD + 65 cycles after that (newest leg tap 34, update 27, loss 3, plus one).
  localparam [HOLDOFF_W-1:0] LSIG_EARLY = 17'd4416;
  localparam [23:0] LTF_OFFSET = 24'd1280;
  // The lock deadline timer loads the field, one less than the deadline, so that it reads 0 in
  // the decision of cycle start + deadline.
  localparam integer LATE_W = 12;
  localparam [GDF_DB_W-1:0] DBM_MIN = 12'h800;

  // fine sub-phases
  localparam [1:0] FINE_COUNT = 2'd0;
  localparam [1:0] FINE_FULL = 2'd1;
  localparam [1:0] FINE_LOOP = 2'd2;

  // counter bits of cnt_inc
  localparam integer C_LEGACY = GDF_CNT_LEGACY - GDF_FSM_CNT_LSB;
  localparam integer C_HT = GDF_CNT_HT - GDF_FSM_CNT_LSB;
  localparam integer C_VHT = GDF_CNT_VHT - GDF_FSM_CNT_LSB;
  localparam integer C_HE = GDF_CNT_HE - GDF_FSM_CNT_LSB;
  localparam integer C_DSSS = GDF_CNT_DSSS - GDF_FSM_CNT_LSB;
  localparam integer C_DSSS_5G = GDF_CNT_DSSS_5G - GDF_FSM_CNT_LSB;
  localparam integer C_WATCHDOG = GDF_CNT_WATCHDOG - GDF_FSM_CNT_LSB;
  localparam integer C_SIG_FAIL = GDF_CNT_SIG_FAIL - GDF_FSM_CNT_LSB;
  localparam integer C_TIMEOUT = GDF_CNT_TIMEOUT - GDF_FSM_CNT_LSB;
  localparam integer C_OBSS = GDF_CNT_OBSS - GDF_FSM_CNT_LSB;
  localparam integer C_STALE = GDF_CNT_STALE - GDF_FSM_CNT_LSB;
  localparam integer C_LATE_RELOCK = GDF_CNT_LATE_RELOCK - GDF_FSM_CNT_LSB;
  localparam integer C_SAT_STEP3 = GDF_CNT_SAT_STEP3 - GDF_FSM_CNT_LSB;
  localparam integer C_RX_START = GDF_CNT_RX_START - GDF_FSM_CNT_LSB;
  localparam integer C_RX_ABORT = GDF_CNT_RX_ABORT - GDF_FSM_CNT_LSB;
  localparam integer C_RIFS = GDF_CNT_RIFS - GDF_FSM_CNT_LSB;

  // STATE REGISTERS
  reg [GDF_STATE_W-1:0] fsm_state_q;
  reg [1:0] fsm_fine_mode_q;
  reg [TIMER_W-1:0] fsm_timer_q;
  reg [LATE_W-1:0] fsm_late_q;  // OFDM lock deadline
  reg [HOLDOFF_W-1:0] fsm_holdoff_q;
  reg [15:0] fsm_flush_q;
  reg fsm_flushing_q;  // flush count not 0
  reg [SAMPLE_W-1:0] fsm_samples_q;
  reg fsm_settle_seen_q;
  reg fsm_loss_low_q;  // loss seen low since the detect phase began
  reg fsm_enable_q;
  reg fsm_stream_open_q;
  reg fsm_rx_open_q;
  reg fsm_pd_q;
  reg fsm_kind_q;
  reg fsm_relocked_q;
  reg fsm_end_known_q;
  reg fsm_nbr_ignore_q;  // IGNORE entered on the neighbour block
  reg [GDF_DB_W-1:0] fsm_nbr_level_q;  // highest neighbour since the acquisition began
  reg [1:0] fsm_nbr_start_q;  // start decisions of the last two cycles
  reg fsm_nbr_over_q;  // neighbour level over the packet reference plus the margin
  reg fsm_defer_q;  // lock deferred for event queue room
  reg [GDF_DB_W-1:0] fsm_ign_ref_q;  // highest p20_dbm of the packet
  reg [GDF_DB_W-1:0] fsm_cap_ref_q;  // packet reference at the IGNORE entry
  reg [GDF_TS_W-1:0] fsm_end_m1_q;  // reported PPDU end minus one
  reg [GDF_TS_W-1:0] fsm_end_q;
  reg [1:0] fsm_sig_bw_q;
  reg [GDF_DB_W-1:0] fsm_lock_dbm_q;
  reg fsm_sat_q;
  reg fsm_cap_rise_q;
  reg [GDF_RXNUM_W-1:0] fsm_rx_num_q;
  reg [5:0] fsm_rifs_run_q;  // consecutive updates within RANGE of the stored level
  reg fsm_rifs_clean_q;  // window of the next update wholly after the reported end

  // REGISTERED OUTPUTS
  reg fsm_cmd_init_q;
  reg fsm_cmd_coarse_q;
  reg fsm_cmd_fine_q;
  reg fsm_cmd_hold_q;
  reg fsm_cmd_relock_q;
  reg [1:0] fsm_relock_bw_q;
  reg [GDF_TS_W-1:0] fsm_stf_ts_q;
  reg fsm_corr_restart_q;
  reg fsm_dc_hold_q;
  reg fsm_dc_restore_q;
  reg fsm_fine_tail_q;
  reg fsm_lock_q;
  reg [GDF_TS_W-1:0] fsm_lock_ts_q;
  reg fsm_close_q;
  reg fsm_close_abort_q;
  reg [GDF_TS_W-1:0] fsm_close_ts_q;
  reg fsm_start_q;
  reg fsm_end_pulse_q;
  reg [GDF_REASON_W-1:0] fsm_reason_q;
  reg [GDF_FSM_CNT_N-1:0] fsm_cnt_q;
  reg fsm_defer_inc_q;
  reg fsm_late_inc_q;
  reg [GDF_DB_W-1:0] fsm_ign_dbm_q;

  // CONDITIONS
  wire in_swap_state = (fsm_state_q == GDF_ST_LISTEN) | (fsm_state_q == GDF_ST_IGNORE);
  wire swap_now = enable & in_swap_state & commit_pending & ~fsm_stream_open_q & streams_idle;
  wire timer_done = (fsm_timer_q == {TIMER_W{1'b0}});
  wire late_done = (fsm_late_q == {LATE_W{1'b0}});
  wire [GDF_TS_W-1:0] end_diff = ts_now - fsm_end_m1_q;
  wire end_reached = ~end_diff[GDF_TS_W-1];
  wire step_last = (gcl_step == 2'd3);
  wire step_first = (gcl_step == 2'd0);
  wire sat_edge = evt_sat & ~fsm_sat_q;
  // A window of OFDM data spreads by several dB, so in IGNORE a rise also has to stand
  // CAP_MARGIN above the packet reference held at the entry, or the ignored packet captures
  // itself.
  wire signed [GDF_DB_W:0] cap_diff = $signed(
      {p20_dbm[GDF_DB_W-1], p20_dbm}
  ) - $signed(
      {fsm_cap_ref_q[GDF_DB_W-1], fsm_cap_ref_q}
  );
  wire signed [GDF_DB_W:0] cap_margin = {5'd0, cfg_cap_margin};
  wire cap_rise = evt_rise & (cap_diff >= cap_margin);
  wire rise_edge = cap_rise & ~fsm_cap_rise_q;
  wire fb_take = fb_valid & fsm_stream_open_q & (fb_rx_num == fsm_rx_num_q);
  wire [GDF_TS_W-1:0] fb_end_m1 = fb_ppdu_end - 24'd1;
  wire settle_now = fsm_settle_seen_q;
  wire [12:0] rifs_diff = {p20_dbm[GDF_DB_W-1], p20_dbm} - {fsm_lock_dbm_q[GDF_DB_W-1], fsm_lock_dbm_q};
  wire [12:0] rifs_abs = rifs_diff[12] ? (13'd0 - rifs_diff) : rifs_diff;
  wire rifs_near = (rifs_abs <= {1'b0, cfg_rifs_range});
  // A RIFS window of 0 samples acts as 1.
  wire [SAMPLE_W-1:0] rifs_last = (cfg_rifs_win == 5'd0) ? 5'd0 : cfg_rifs_win - 5'd1;

  // The window of an update spans 16 x SHORT_WIN + 236 cycles of ADC time back from its cycle, so
  // the oldest of the W + 13 updates of a match lies clear of the ended PPDU from 32 x SHORT_WIN +
  // 448 cycles after its reported end. A run that long also puts the newest window wholly after
  // the first one that held the new packet, so a window still filling with it never matches.
  wire [10:0] rifs_clean_min = {short_win, 5'd0} + 11'd448;
  wire rifs_clean_next = ~end_diff[GDF_TS_W-1] & (end_diff[GDF_TS_W-2:0] >= {12'd0, rifs_clean_min});
  wire [6:0] rifs_run_min = {1'b0, short_win} + 7'd12;
  wire rifs_match = rifs_near & fsm_rifs_clean_q & ({1'b0, fsm_rifs_run_q} >= rifs_run_min);

  // OBSS-PD compares the L-STF power of the lock, because a 0.8 us window of data at the
  // HE-SIG-A report spreads by +/-3 dB.
  wire obss_hit = cfg_color_en & cfg_obss_en & (fb_bss_color != cfg_bss_color) & ($signed(
      fsm_lock_dbm_q
  ) < $signed(
      cfg_obss_thresh
  ));
  wire dsss_ok = (cfg_band == GDF_BAND_2G4) & cfg_dsss_en;
  wire fmt_he = (fb_format == GDF_FMT_HE_SU) | (fb_format == GDF_FMT_HE_ER_SU) |
      (fb_format == GDF_FMT_HE_MU);
  wire fmt_more = (fb_format == GDF_FMT_HT_MF) | (fb_format == GDF_FMT_VHT) | fmt_he;
  wire relock_kind = (fb_kind == GDF_FB_HTSIG) | (fb_kind == GDF_FB_VHTSIGA) |
      (fb_kind == GDF_FB_HESIGA) | (fb_kind == GDF_FB_HESIGB);
  wire lock_ready = gcl_settled & ((fsm_state_q == GDF_ST_CLASSIFY) |
      ((fsm_state_q == GDF_ST_FINE) & (fsm_fine_mode_q == FINE_LOOP) & ~fsm_cmd_fine_q));
  wire wait_sig = (fsm_state_q == GDF_ST_OFDM_SIG) & fsm_rx_open_q;
  wire relock_wait = wait_sig | ((fsm_state_q == GDF_ST_RX_HOLD) & (fsm_kind_q == GDF_KIND_OFDM) &
      ~fsm_relocked_q);
  wire detect_phase = (fsm_state_q == GDF_ST_COARSE) | (fsm_state_q == GDF_ST_FINE) |
      (fsm_state_q == GDF_ST_CLASSIFY);
  wire loss_fresh = evt_loss & fsm_loss_low_q;
  wire [HOLDOFF_W-1:0] holdoff_load = LSIG_END + GDF_DATA_LAT[HOLDOFF_W-1:0] + {1'b0, cfg_decode_max};
  wire [HOLDOFF_W-1:0] early_load = LSIG_EARLY + {1'b0, cfg_loss_hold};
  // The hold-off counts down from its load, so the load less the count is the age of the lock
  // while the count is not 0. Configuration changes only at a swap, which needs idle.
  wire [HOLDOFF_W-1:0] lock_age = holdoff_load - fsm_holdoff_q;
  wire loss_armed = evt_loss & ~((fsm_state_q == GDF_ST_OFDM_SIG) & ~fsm_rx_open_q &
      (fsm_holdoff_q != {HOLDOFF_W{1'b0}}) & (lock_age >= early_load));
  wire lock_want = ofd_detect | (dss_detect & dsss_ok);
  wire late_quit = late_done & ofd_detect;
  wire ref_take = short_valid & short_full & ~gcl_settle_busy & ($signed(
      p20_dbm
  ) > $signed(
      fsm_ign_ref_q
  ));
  wire [GDF_DB_W:0] ign_level = {fsm_ign_ref_q[GDF_DB_W-1], fsm_ign_ref_q} - {5'd0, cfg_ign_drop};
  wire ign_level_low = ign_level[GDF_DB_W] & ~ign_level[GDF_DB_W-1];

  // gdf_evt hands on an update two cycles after its short_valid, so one that arrives within two
  // cycles of a start decision was read before it and belongs to the acquisition before.
  wire nbr_take = evt_nbr_take & detect_phase & (fsm_nbr_start_q == 2'b00) & ($signed(
      evt_nbr_level
  ) > $signed(
      fsm_nbr_level_q
  ));
  wire signed [GDF_DB_W:0] nbr_diff = $signed(
      {fsm_nbr_level_q[GDF_DB_W-1], fsm_nbr_level_q}
  ) - $signed(
      {fsm_ign_ref_q[GDF_DB_W-1], fsm_ign_ref_q}
  );
  wire signed [GDF_DB_W:0] nbr_margin = {cfg_nbr_margin[GDF_DB_W-1], cfg_nbr_margin};

  // NEXT STATE
  reg [GDF_STATE_W-1:0] nxt_state;
  reg [1:0] nxt_fine_mode;
  reg nxt_load_wdog;
  reg nxt_load_timer;
  reg [TIMER_W-1:0] nxt_timer;
  reg nxt_init;
  reg nxt_coarse;
  reg nxt_fine;
  reg nxt_restart;
  reg nxt_lock;
  reg nxt_lock_kind;
  reg nxt_relock;
  reg [1:0] nxt_relock_bw;
  reg nxt_close;
  reg nxt_close_abort;
  reg nxt_start;
  reg nxt_rx_end;
  reg [GDF_REASON_W-1:0] nxt_reason;
  reg nxt_store_end;
  reg nxt_report_used;
  reg nxt_relocked;
  reg nxt_store_bw;
  reg nxt_end_clear;
  reg nxt_nbr_ignore;
  reg nxt_defer;
  reg nxt_late;
  reg [GDF_FSM_CNT_N-1:0] nxt_cnt;

  // close an open reception, abnormal
  task abort_rx;
    input [GDF_REASON_W-1:0] reason;
    begin
      nxt_close           = fsm_stream_open_q;
      nxt_close_abort     = 1'b1;
      nxt_rx_end          = fsm_rx_open_q;
      nxt_reason          = reason;
      nxt_cnt[C_RX_ABORT] = fsm_rx_open_q;
    end
  endtask

  // normal end at the reported PPDU end
  task normal_end;
    begin
      nxt_close     = 1'b1;
      nxt_rx_end    = 1'b1;
      nxt_end_clear = 1'b1;
      if (cfg_rifs_en) begin
        nxt_state      = GDF_ST_RIFS;
        nxt_load_timer = 1'b1;
        nxt_timer      = {12'd0, cfg_rifs_wait};
        nxt_restart    = 1'b1;
      end else begin
        nxt_state = GDF_ST_INIT;
      end
    end
  endtask

  // enter IGNORE
  task go_ignore;
    begin
      nxt_state      = GDF_ST_IGNORE;
      nxt_load_timer = 1'b1;
      nxt_timer      = cfg_ign_max;
    end
  endtask

  // leave LISTEN, IGNORE or RIFS towards a lock, or restart at coarse step 1
  // A saturation that writes coarse step 1 starts a new acquisition with its own watchdog and
  // lock deadline, because the packet need not be the one the running acquisition found.
  task go_coarse;
    input from_idle;
    begin
      nxt_load_wdog = from_idle | step_first;
      if (step_last) begin
        nxt_cnt[C_SAT_STEP3] = 1'b1;
        nxt_state            = GDF_ST_FINE;
        nxt_fine_mode        = from_idle ? FINE_COUNT : FINE_FULL;
      end else begin
        nxt_state   = GDF_ST_COARSE;
        nxt_coarse  = 1'b1;
        nxt_restart = 1'b1;
      end
    end
  endtask

  // lock on a classified packet
  task try_lock;
    begin
      if (evt_nbr_block | fsm_nbr_over_q) begin
        nxt_nbr_ignore = 1'b1;
        go_ignore;
      end else if (lock_want & ~evq_room) begin
        nxt_defer = 1'b1;
        nxt_state = GDF_ST_CLASSIFY;
      end else if (ofd_detect) begin
        nxt_state      = GDF_ST_OFDM_SIG;
        nxt_lock       = 1'b1;
        nxt_lock_kind  = GDF_KIND_OFDM;
        nxt_load_timer = 1'b1;
        nxt_timer      = {4'd0, cfg_sig_to};
      end else if (dss_detect & dsss_ok) begin
        nxt_state      = GDF_ST_DSSS_SFD;
        nxt_lock       = 1'b1;
        nxt_lock_kind  = GDF_KIND_DSSS;
        nxt_load_timer = 1'b1;
        nxt_timer      = {4'd0, cfg_sfd_to};
      end else if (dss_detect) begin
        nxt_cnt[C_DSSS_5G] = (cfg_band == GDF_BAND_5G);
        go_ignore;
      end else if (fsm_state_q == GDF_ST_FINE) begin
        nxt_state = GDF_ST_CLASSIFY;
      end
    end
  endtask

  // relock and SIG-A reports of an open OFDM reception
  task relock_report;
    begin
      nxt_report_used = 1'b1;
      if (~relock_kind) begin
        nxt_report_used = 1'b0;
      end else if (!fb_ok) begin
        nxt_cnt[C_SIG_FAIL] = 1'b1;
        abort_rx(GDF_REASON_SIG_ERR);
        go_ignore;
      end else if (fb_kind == GDF_FB_HTSIG) begin
        nxt_relock = 1'b1;
      end else if (fb_kind == GDF_FB_VHTSIGA) begin
        nxt_cnt[C_VHT] = 1'b1;
        nxt_relock     = 1'b1;
      end else if (fb_kind == GDF_FB_HESIGA) begin
        nxt_cnt[C_HE] = 1'b1;
        if (obss_hit) begin
          nxt_cnt[C_OBSS] = 1'b1;
          abort_rx(GDF_REASON_OBSS);
          go_ignore;
        end else if (fb_format == GDF_FMT_HE_MU) begin
          nxt_store_bw   = 1'b1;
          nxt_load_timer = 1'b1;
          nxt_timer      = {4'd0, cfg_sig_to};
        end else begin
          nxt_relock = 1'b1;
        end
      end else begin
        nxt_relock    = 1'b1;
        nxt_relock_bw = fsm_sig_bw_q;
      end
      if (nxt_relock) begin
        nxt_relocked = 1'b1;
        nxt_state    = GDF_ST_RX_HOLD;
      end
    end
  endtask

  always @(*) begin
    nxt_state              = fsm_state_q;
    nxt_fine_mode          = fsm_fine_mode_q;
    nxt_load_wdog          = 1'b0;
    nxt_load_timer         = 1'b0;
    nxt_timer              = {TIMER_W{1'b0}};
    nxt_init               = 1'b0;
    nxt_coarse             = 1'b0;
    nxt_fine               = 1'b0;
    nxt_restart            = 1'b0;
    nxt_lock               = 1'b0;
    nxt_lock_kind          = fsm_kind_q;
    nxt_relock             = 1'b0;
    nxt_relock_bw          = fb_bw;
    nxt_close              = 1'b0;
    nxt_close_abort        = 1'b0;
    nxt_start              = 1'b0;
    nxt_rx_end             = 1'b0;
    nxt_reason             = GDF_REASON_END;
    nxt_store_end          = 1'b0;
    nxt_report_used        = 1'b0;
    nxt_relocked           = fsm_relocked_q;
    nxt_store_bw           = 1'b0;
    nxt_end_clear          = 1'b0;
    nxt_nbr_ignore         = 1'b0;
    nxt_defer              = 1'b0;
    nxt_late               = 1'b0;
    nxt_cnt                = {GDF_FSM_CNT_N{1'b0}};
    nxt_cnt[C_LATE_RELOCK] = gcl_relock_late;

    if (!enable) begin
      abort_rx(GDF_REASON_DISABLE);
      nxt_state = GDF_ST_INIT;
    end else if (swap_now) begin
      nxt_state = GDF_ST_INIT;
    end else begin
      case (fsm_state_q)
        GDF_ST_INIT: begin
          nxt_state = GDF_ST_SETTLE;
          nxt_init  = 1'b1;
        end

        GDF_ST_SETTLE: begin
          if (settle_now & (fsm_flush_q == 16'd0)) begin
            nxt_state   = GDF_ST_LISTEN;
            nxt_restart = 1'b1;
          end
        end

        GDF_ST_LISTEN: begin
          if (evt_sat) begin
            go_coarse(1'b1);
          end else if (evt_detect | evt_rise) begin
            nxt_state     = GDF_ST_FINE;
            nxt_fine_mode = FINE_COUNT;
            nxt_load_wdog = 1'b1;
          end
        end

        GDF_ST_COARSE: begin
          if (loss_fresh) begin
            nxt_state = GDF_ST_INIT;
          end else if (timer_done) begin
            nxt_cnt[C_WATCHDOG] = 1'b1;
            go_ignore;
          end else if (late_quit) begin
            nxt_late = 1'b1;
            go_ignore;
          end else if (settle_now & evt_sat) begin
            go_coarse(1'b0);
          end else if (settle_now & short_full) begin
            nxt_state     = GDF_ST_FINE;
            nxt_fine_mode = FINE_LOOP;
            nxt_fine      = 1'b1;
          end
        end

        GDF_ST_FINE, GDF_ST_CLASSIFY: begin
          if (loss_fresh) begin
            nxt_state = GDF_ST_INIT;
          end else if (timer_done) begin
            nxt_cnt[C_WATCHDOG] = 1'b1;
            go_ignore;
          end else if (late_quit) begin
            nxt_late = 1'b1;
            go_ignore;
          end else if (evt_sat & ~step_last) begin
            go_coarse(1'b0);
          end else if (lock_ready) begin
            try_lock;
          end else if (fsm_state_q == GDF_ST_FINE) begin
            if ((fsm_fine_mode_q == FINE_COUNT) & (fsm_samples_q >= cfg_fine_wait) & short_full) begin
              nxt_fine_mode = FINE_LOOP;
              nxt_fine      = 1'b1;
            end else if ((fsm_fine_mode_q == FINE_FULL) & short_full) begin
              nxt_fine_mode = FINE_LOOP;
              nxt_fine      = 1'b1;
            end
          end
        end

        GDF_ST_OFDM_SIG: begin
          if (fsm_rx_open_q & end_reached) begin
            normal_end;
          end else if (loss_armed) begin
            abort_rx(GDF_REASON_LOSS);
            nxt_state = GDF_ST_INIT;
          end else if (timer_done) begin
            nxt_cnt[C_TIMEOUT] = 1'b1;
            abort_rx(GDF_REASON_TIMEOUT);
            go_ignore;
          end else if (fb_take & ~fsm_rx_open_q) begin
            nxt_report_used = 1'b1;
            if ((fb_kind == GDF_FB_LSIG) | ((fb_kind == GDF_FB_HTSIG) &
                (fb_format == GDF_FMT_HT_GF))) begin
              if (!fb_ok) begin
                nxt_cnt[C_SIG_FAIL] = 1'b1;
                nxt_close           = 1'b1;
                nxt_close_abort     = 1'b1;
                go_ignore;
              end else begin
                nxt_start           = 1'b1;
                nxt_store_end       = 1'b1;
                nxt_cnt[C_RX_START] = 1'b1;
                if (fb_kind == GDF_FB_HTSIG) begin
                  nxt_cnt[C_HT] = 1'b1;
                  nxt_state     = GDF_ST_RX_HOLD;
                  nxt_relocked  = 1'b1;
                end else if (fmt_more) begin
                  nxt_cnt[C_HT]  = (fb_format == GDF_FMT_HT_MF);
                  nxt_load_timer = 1'b1;
                  nxt_timer      = {4'd0, cfg_sig_to};
                end else begin
                  nxt_cnt[C_LEGACY] = 1'b1;
                  nxt_state         = GDF_ST_RX_HOLD;
                end
              end
            end else begin
              nxt_report_used = 1'b0;
            end
          end else if (fb_take) begin
            relock_report;
          end
        end

        GDF_ST_RX_HOLD: begin
          if (end_reached) begin
            normal_end;
          end else if (evt_loss) begin
            abort_rx(GDF_REASON_LOSS);
            nxt_state = GDF_ST_INIT;
          end else if (fb_take & relock_wait) begin
            relock_report;
          end
        end

        GDF_ST_DSSS_SFD, GDF_ST_DSSS_HDR: begin
          if (evt_loss) begin
            abort_rx(GDF_REASON_LOSS);
            nxt_state = GDF_ST_INIT;
          end else if (timer_done) begin
            nxt_cnt[C_TIMEOUT] = 1'b1;
            abort_rx(GDF_REASON_TIMEOUT);
            go_ignore;
          end else if (fb_take & (fb_kind == ((fsm_state_q == GDF_ST_DSSS_SFD) ?
              GDF_FB_SFD : GDF_FB_HDR))) begin
            nxt_report_used = 1'b1;
            if (!fb_ok) begin
              nxt_cnt[C_SIG_FAIL] = 1'b1;
              abort_rx(GDF_REASON_SIG_ERR);
              go_ignore;
            end else if (fsm_state_q == GDF_ST_DSSS_SFD) begin
              nxt_state      = GDF_ST_DSSS_HDR;
              nxt_load_timer = 1'b1;
              nxt_timer      = {4'd0, cfg_hdr_to};
            end else begin
              nxt_start           = 1'b1;
              nxt_store_end       = 1'b1;
              nxt_cnt[C_RX_START] = 1'b1;
              nxt_cnt[C_DSSS]     = 1'b1;
              nxt_state           = GDF_ST_RX_HOLD;
            end
          end
        end

        GDF_ST_RIFS: begin
          if (evt_loss) begin
            nxt_state = GDF_ST_INIT;
          end else if (timer_done & short_valid) begin
            if (rifs_match) begin
              nxt_cnt[C_RIFS] = 1'b1;
              nxt_state       = GDF_ST_FINE;
              nxt_fine_mode   = FINE_LOOP;
              nxt_fine        = 1'b1;
              nxt_load_wdog   = 1'b1;
            end else if ((fsm_samples_q >= rifs_last) & ~rifs_near) begin
              nxt_state = GDF_ST_INIT;
            end
          end
        end

        GDF_ST_IGNORE: begin
          if (evt_loss) begin
            nxt_state = GDF_ST_INIT;
          end else if ((fsm_end_known_q & end_reached) | timer_done) begin
            nxt_state = GDF_ST_INIT;
          end else if (fsm_nbr_ignore_q & evt_nbr_quiet) begin
            nxt_state = GDF_ST_INIT;
          end else if (sat_edge & ~step_last) begin
            go_coarse(1'b1);
          end else if (rise_edge) begin
            nxt_state     = GDF_ST_FINE;
            nxt_fine_mode = FINE_COUNT;
            nxt_load_wdog = 1'b1;
            nxt_restart   = 1'b1;
          end
        end

        default: nxt_state = GDF_ST_INIT;
      endcase
    end

    // every accepted or refused report that took no action is stale
    nxt_cnt[C_STALE] = fb_valid & ~(fb_take & nxt_report_used);
  end

  wire enable_rise = enable & ~fsm_enable_q;

  // DC LOOP HOLD
  // The DC loop is held from the decision to acquire a packet until the fine
  // write lands two cycles after cmd_fine, where the settle freeze of gdf_gcl
  // takes over. The short-term mean of a strong packet is not the offset, and
  // an estimate learned on it before a coarse step stays far too large for the
  // weaker samples that the fine measurement is taken on. The first cycle of a
  // hold also restores the estimate saved before the packet in gdf_adc.
  wire acquire_next = (nxt_state == GDF_ST_COARSE) | ((nxt_state == GDF_ST_FINE) &
      (nxt_fine_mode != FINE_LOOP));
  wire dc_hold_next = enable & (acquire_next | nxt_fine | fsm_cmd_fine_q | fsm_fine_tail_q);
  wire lock_entry = nxt_lock;
  wire idle_entry = (nxt_state == GDF_ST_INIT) | (nxt_state == GDF_ST_IGNORE);
  wire lock_state_next = (nxt_state == GDF_ST_OFDM_SIG) | (nxt_state == GDF_ST_RX_HOLD) |
      (nxt_state == GDF_ST_DSSS_SFD) | (nxt_state == GDF_ST_DSSS_HDR) |
      (nxt_state == GDF_ST_RIFS) | (nxt_state == GDF_ST_IGNORE);
  wire state_change = (nxt_state != fsm_state_q);

  // STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_state_q       <= GDF_ST_INIT;
      fsm_fine_mode_q   <= FINE_COUNT;
      fsm_timer_q       <= {TIMER_W{1'b0}};
      fsm_late_q        <= {LATE_W{1'b0}};
      fsm_holdoff_q     <= {HOLDOFF_W{1'b0}};
      fsm_flush_q       <= 16'd0;
      fsm_flushing_q    <= 1'b0;
      fsm_samples_q     <= {SAMPLE_W{1'b0}};
      fsm_settle_seen_q <= 1'b0;
      fsm_loss_low_q    <= 1'b0;
      fsm_enable_q      <= 1'b0;
      fsm_stream_open_q <= 1'b0;
      fsm_rx_open_q     <= 1'b0;
      fsm_pd_q          <= 1'b0;
      fsm_kind_q        <= GDF_KIND_OFDM;
      fsm_relocked_q    <= 1'b0;
      fsm_end_known_q   <= 1'b0;
      fsm_nbr_ignore_q  <= 1'b0;
      fsm_nbr_level_q   <= DBM_MIN;
      fsm_nbr_start_q   <= 2'b00;
      fsm_nbr_over_q    <= 1'b0;
      fsm_defer_q       <= 1'b0;
      fsm_ign_ref_q     <= DBM_MIN;
      fsm_end_m1_q      <= {GDF_TS_W{1'b0}};
      fsm_end_q         <= {GDF_TS_W{1'b0}};
      fsm_sig_bw_q      <= 2'd0;
      fsm_lock_dbm_q    <= {GDF_DB_W{1'b0}};
      fsm_sat_q         <= 1'b0;
      fsm_cap_rise_q    <= 1'b0;
      fsm_cap_ref_q     <= DBM_MIN;
      fsm_rx_num_q      <= {GDF_RXNUM_W{1'b0}};
      fsm_rifs_run_q    <= 6'd0;
      fsm_rifs_clean_q  <= 1'b0;
    end else begin
      fsm_state_q  <= nxt_state;
      fsm_enable_q <= enable;
      fsm_sat_q    <= evt_sat;
      fsm_cap_rise_q <= cap_rise;
      fsm_fine_mode_q <= nxt_fine_mode;

      // The gain of a neighbour's packet is restored once the neighbour has gone, because at
      // coarse steps 2 and 3 the primary noise floor reads above the detect and loss thresholds.
      if (nxt_nbr_ignore) fsm_nbr_ignore_q <= 1'b1;
      else if (nxt_state != GDF_ST_IGNORE) fsm_nbr_ignore_q <= 1'b0;

      // The windows are empty for the settle span after every gain write, so a neighbour can end
      // unseen and let its hold run out before the lock decision. The acquisition keeps its
      // strongest neighbour and compares it with the packet reference at the lock decision.
      fsm_nbr_start_q <= {fsm_nbr_start_q[0], nxt_load_wdog};
      if (nxt_load_wdog) fsm_nbr_level_q <= DBM_MIN;
      else if (nbr_take) fsm_nbr_level_q <= evt_nbr_level;
      if (nxt_load_wdog) fsm_nbr_over_q <= 1'b0;
      else fsm_nbr_over_q <= (nbr_diff > nbr_margin);

      fsm_defer_q <= nxt_defer;

      // packet reference for the IGNORE loss level, from the start of each acquisition
      if (nxt_load_wdog) fsm_ign_ref_q <= DBM_MIN;
      else if (ref_take) fsm_ign_ref_q <= p20_dbm;

      // capture reference, held in IGNORE
      if (fsm_state_q != GDF_ST_IGNORE) begin
        if (nxt_load_wdog) fsm_cap_ref_q <= DBM_MIN;
        else if (ref_take) fsm_cap_ref_q <= p20_dbm;
        else fsm_cap_ref_q <= fsm_ign_ref_q;
      end

      // flush after enable rise or swap
      if (swap_now | enable_rise) fsm_flush_q <= cfg_flush;
      else if (fsm_flush_q != 16'd0) fsm_flush_q <= fsm_flush_q - 16'd1;
      if (swap_now | enable_rise) fsm_flushing_q <= (cfg_flush != 16'd0);
      else fsm_flushing_q <= (fsm_flush_q > 16'd1);

      // state timer, shared by the watchdog phase and the waits
      if (nxt_load_wdog) fsm_timer_q <= {4'd0, cfg_wdog};
      else if (nxt_load_timer) fsm_timer_q <= nxt_timer;
      else if (!timer_done) fsm_timer_q <= fsm_timer_q - 24'd1;

      if (nxt_load_wdog) fsm_late_q <= cfg_lock_deadline;
      else if (!late_done) fsm_late_q <= fsm_late_q - 12'd1;

      if (lock_entry) fsm_holdoff_q <= holdoff_load;
      else if (fsm_holdoff_q != {HOLDOFF_W{1'b0}}) fsm_holdoff_q <= fsm_holdoff_q - 17'd1;

      // samples since entry to FINE or since the RIFS wait ended
      if (state_change | nxt_fine) fsm_samples_q <= {SAMPLE_W{1'b0}};
      else if (short_valid & (fsm_samples_q != 5'd31) &
          ((fsm_state_q == GDF_ST_FINE) | ((fsm_state_q == GDF_ST_RIFS) & timer_done)))
        fsm_samples_q <= fsm_samples_q + 5'd1;

      // RIFS run and clean window, kept in every state
      if (short_valid) begin
        if (!rifs_near) fsm_rifs_run_q <= 6'd0;
        else if (fsm_rifs_run_q != 6'd63) fsm_rifs_run_q <= fsm_rifs_run_q + 6'd1;
      end
      fsm_rifs_clean_q <= rifs_clean_next;

      // settle seen after the latest init or coarse command
      if (nxt_init | nxt_coarse) fsm_settle_seen_q <= 1'b0;
      else if (gcl_settle_done & ~fsm_cmd_init_q & ~fsm_cmd_coarse_q) fsm_settle_seen_q <= 1'b1;

      // A loss level that was already high when the detect phase began is stale.
      if (!evt_loss) fsm_loss_low_q <= 1'b1;
      else if (!detect_phase) fsm_loss_low_q <= 1'b0;

      // reception bits
      if (nxt_lock) begin
        fsm_stream_open_q <= 1'b1;
        fsm_kind_q        <= nxt_lock_kind;
        fsm_rx_num_q      <= fsm_rx_num_q + 4'd1;
        fsm_lock_dbm_q    <= p20_dbm;
        fsm_relocked_q    <= 1'b0;
        fsm_end_known_q   <= 1'b0;
        fsm_sig_bw_q      <= 2'd0;
      end else begin
        if (nxt_close) fsm_stream_open_q <= 1'b0;
        fsm_relocked_q <= nxt_relocked;
        if (nxt_store_bw) fsm_sig_bw_q <= fb_bw;
      end
      if (nxt_start) fsm_rx_open_q <= 1'b1;
      else if (nxt_rx_end) fsm_rx_open_q <= 1'b0;
      if (nxt_lock) fsm_pd_q <= 1'b1;
      else if (nxt_close | idle_entry) fsm_pd_q <= 1'b0;
      if (nxt_store_end) begin
        fsm_end_q       <= fb_ppdu_end;
        fsm_end_m1_q    <= fb_end_m1;
        fsm_end_known_q <= 1'b1;
      end else if (nxt_end_clear | nxt_load_wdog | (nxt_state == GDF_ST_INIT)) begin
        fsm_end_known_q <= 1'b0;
      end
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm_cmd_init_q     <= 1'b0;
      fsm_cmd_coarse_q   <= 1'b0;
      fsm_cmd_fine_q     <= 1'b0;
      fsm_cmd_hold_q     <= 1'b0;
      fsm_cmd_relock_q   <= 1'b0;
      fsm_relock_bw_q    <= 2'd0;
      fsm_stf_ts_q       <= {GDF_TS_W{1'b0}};
      fsm_corr_restart_q <= 1'b0;
      fsm_dc_hold_q      <= 1'b0;
      fsm_dc_restore_q   <= 1'b0;
      fsm_fine_tail_q    <= 1'b0;
      fsm_lock_q         <= 1'b0;
      fsm_lock_ts_q      <= {GDF_TS_W{1'b0}};
      fsm_close_q        <= 1'b0;
      fsm_close_abort_q  <= 1'b0;
      fsm_close_ts_q     <= {GDF_TS_W{1'b0}};
      fsm_start_q        <= 1'b0;
      fsm_end_pulse_q    <= 1'b0;
      fsm_reason_q       <= GDF_REASON_END;
      fsm_cnt_q          <= {GDF_FSM_CNT_N{1'b0}};
      fsm_defer_inc_q    <= 1'b0;
      fsm_late_inc_q     <= 1'b0;
      fsm_ign_dbm_q      <= DBM_MIN;
    end else begin
      fsm_cmd_init_q     <= nxt_init;
      fsm_cmd_coarse_q   <= nxt_coarse;
      fsm_cmd_fine_q     <= nxt_fine;
      fsm_cmd_hold_q     <= enable & lock_state_next;
      fsm_cmd_relock_q   <= nxt_relock;
      fsm_corr_restart_q <= nxt_restart;
      fsm_dc_hold_q      <= dc_hold_next;
      fsm_dc_restore_q   <= dc_hold_next & ~fsm_dc_hold_q;
      fsm_fine_tail_q    <= fsm_cmd_fine_q;
      fsm_lock_q         <= nxt_lock;
      fsm_close_q        <= nxt_close;
      fsm_close_abort_q  <= nxt_close & nxt_close_abort;
      fsm_start_q        <= nxt_start;
      fsm_end_pulse_q    <= nxt_rx_end;
      fsm_cnt_q          <= nxt_cnt;
      fsm_defer_inc_q    <= nxt_defer & ~fsm_defer_q;
      fsm_late_inc_q     <= nxt_late;
      fsm_ign_dbm_q      <= ign_level_low ? DBM_MIN : ign_level[GDF_DB_W-1:0];
      if (nxt_relock) begin
        fsm_relock_bw_q <= nxt_relock_bw;
        fsm_stf_ts_q    <= fb_field_end;
      end
      if (nxt_lock) fsm_lock_ts_q <= ts_now + 24'd1;
      if (nxt_close) fsm_close_ts_q <= nxt_close_abort ? ts_now : fsm_end_q;
      if (nxt_rx_end) fsm_reason_q <= nxt_reason;
    end
  end

  // OUTPUTS
  assign cmd_init       = fsm_cmd_init_q;
  assign cmd_coarse     = fsm_cmd_coarse_q;
  assign cmd_fine       = fsm_cmd_fine_q;
  assign cmd_hold       = fsm_cmd_hold_q;
  assign cmd_relock     = fsm_cmd_relock_q;
  assign cmd_relock_bw  = fsm_relock_bw_q;
  assign cmd_stf_ts     = fsm_stf_ts_q;
  assign cmd_ltf_ts     = fsm_stf_ts_q + LTF_OFFSET;
  assign corr_restart   = fsm_corr_restart_q;
  assign dc_hold        = fsm_dc_hold_q;
  assign dc_restore     = fsm_dc_restore_q;
  assign rx_lock        = fsm_lock_q;
  assign rx_lock_kind   = fsm_kind_q;
  assign rx_lock_ts     = fsm_lock_ts_q;
  assign rx_lock_num    = fsm_rx_num_q;
  assign rx_close       = fsm_close_q;
  assign rx_close_abort = fsm_close_abort_q;
  assign rx_close_ts    = fsm_close_ts_q;
  assign rx_start       = fsm_start_q;
  assign rx_end         = fsm_end_pulse_q;
  assign rx_end_reason  = fsm_reason_q;
  assign pd_busy        = fsm_pd_q;
  assign swap           = swap_now;
  assign flushing       = fsm_flushing_q;
  assign state          = fsm_state_q;
  assign rx_num         = fsm_rx_num_q;
  assign rx_open        = fsm_rx_open_q;
  assign cnt_inc        = fsm_cnt_q;
  assign lock_defer_inc = fsm_defer_inc_q;
  assign lock_late_inc  = fsm_late_inc_q;
  assign ign_loss_en    = (fsm_state_q == GDF_ST_IGNORE);
  assign ign_loss_dbm   = fsm_ign_dbm_q;

  // Bandwidth, the relock done pulse and the settle level are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cfg_bw, gcl_relock_done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
