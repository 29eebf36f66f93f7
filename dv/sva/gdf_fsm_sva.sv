// Bound checker of the receive state machine.
module gdf_fsm_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        enable,
    input wire [ 3:0] state,
    input wire        evt_loss,
    input wire        gcl_settled,
    input wire        rx_lock,
    input wire        rx_lock_kind,
    input wire        rx_close,
    input wire        rx_start,
    input wire        rx_end,
    input wire [ 2:0] rx_end_reason,
    input wire        rx_open,
    input wire        pd_busy,
    input wire        swap,
    input wire        streams_idle,
    input wire        cmd_init,
    input wire        cmd_coarse,
    input wire        cmd_fine,
    input wire        cmd_hold,
    input wire [15:0] cnt_inc,
    input wire        stream_open,
    input wire [15:0] cfg_decode_max,
    input wire [15:0] cfg_loss_hold,
    input wire [ 1:0] gcl_step,
    input wire        evq_room,
    input wire        lock_defer_inc,
    input wire        lock_late_inc,
    input wire        ign_loss_en,
    input wire [11:0] ign_loss_dbm,
    input wire [11:0] ign_ref,
    input wire [11:0] cfg_lock_deadline,
    input wire [ 7:0] cfg_ign_drop
);
  // The shared include holds constants that this checker does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // consecutive cycles with loss in a state after detect; a normal end through RIFS adds one
  localparam [17:0] LOSS_BOUND = 18'd6400 + GDF_DATA_LAT[17:0] + 18'd65535 + 18'd2;
  wire post_detect = (state == GDF_ST_COARSE) || (state == GDF_ST_FINE) ||
      (state == GDF_ST_CLASSIFY) || (state == GDF_ST_OFDM_SIG) || (state == GDF_ST_RX_HOLD) ||
      (state == GDF_ST_DSSS_SFD) || (state == GDF_ST_DSSS_HDR) || (state == GDF_ST_RIFS);
  wire pre_lock = (state == GDF_ST_COARSE) || (state == GDF_ST_FINE) || (state == GDF_ST_CLASSIFY);

  // cycles since the lock, saturating
  reg [17:0] since_lock_q;
  wire [17:0] since_lock = rx_lock ? 18'd0 : since_lock_q;
  wire [17:0] early_end = 18'd4416 + {2'd0, cfg_loss_hold};
  wire [17:0] holdoff_end = 18'd6400 + GDF_DATA_LAT[17:0] + {2'd0, cfg_decode_max};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_lock_q <= 18'h3FFFF;
    else since_lock_q <= (since_lock == 18'h3FFFF) ? since_lock : since_lock + 18'd1;
  end

  // Before the report a loss waits only from lock + LOSS_HOLD + 4416 to the hold-off limit.
  wire loss_waits = (state == GDF_ST_OFDM_SIG) && !rx_open && (since_lock >= early_end) &&
      (since_lock < holdoff_end);
  wire fast_loss = post_detect && !loss_waits;
  wire idle_state = (state == GDF_ST_INIT) || (state == GDF_ST_IGNORE);

  // loss low at least once since the detect phase began
  reg low_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) low_seen_q <= 1'b0;
    else if (!evt_loss) low_seen_q <= 1'b1;
    else if (!pre_lock) low_seen_q <= 1'b0;
  end
  wire fresh = evt_loss && post_detect && (low_seen_q || !pre_lock);
  wire stale = evt_loss && pre_lock && !low_seen_q;

  // a loss carried in from LISTEN lasts at most the largest watchdog
  localparam [20:0] STALE_BOUND = 21'h100000;
  reg [17:0] loss_run_q;
  reg [20:0] stale_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_run_q  <= 18'd0;
      stale_run_q <= 21'd0;
    end else begin
      loss_run_q  <= fresh ? loss_run_q + 18'd1 : 18'd0;
      stale_run_q <= stale ? stale_run_q + 21'd1 : 21'd0;
    end
  end

  // LOCK ONLY WHEN SETTLED
  a_lock_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lock |-> $past(gcl_settled));

  // LOCK AND CLOSE PAIRING
  a_lock_opens :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lock |-> stream_open && !$past(
      stream_open
  ));

  a_close_after_lock :
  assert property (@(posedge clk) disable iff (!rst_n) rx_close |-> !stream_open && $past(
      stream_open
  ));

  a_open_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (stream_open && !rx_lock) |-> $past(
      stream_open
  ));

  // NO GAIN WRITE IN A LOCK WINDOW
  a_window_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_open |-> !cmd_init && !cmd_coarse && !cmd_fine && cmd_hold);

  // RX_START AND RX_END PAIRING
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> rx_open && !$past(rx_open));

  a_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> !rx_open && $past(rx_open));

  a_open_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_open && !rx_start) |-> $past(rx_open));

  a_start_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> stream_open);

  a_abort_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_end |-> (cnt_inc[GDF_CNT_RX_ABORT-GDF_FSM_CNT_LSB] == (rx_end_reason != GDF_REASON_END)));

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_inc[GDF_CNT_RX_START-GDF_FSM_CNT_LSB] == rx_start);

  // PD CLEARING
  a_pd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_state |-> !pd_busy);

  a_pd_disable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !pd_busy && !stream_open && !rx_open);

  a_disable_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> state == GDF_ST_INIT);

  // LOSS BOUND
  a_loss_fast :
  assert property (@(posedge clk) disable iff (!rst_n) (fresh && fast_loss) |-> ##[1:2] idle_state);

  a_loss_bound :
  assert property (@(posedge clk) disable iff (!rst_n) loss_run_q <= LOSS_BOUND);

  a_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stale_run_q <= STALE_BOUND);

  // IGNORE LOSS LEVEL
  wire [12:0] ign_level = {ign_ref[11], ign_ref} - {5'd0, cfg_ign_drop};
  wire [11:0] ign_expect = (ign_level[12] && !ign_level[11]) ? 12'h800 : ign_level[11:0];

  a_ignore_loss_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == GDF_ST_IGNORE) && evt_loss) |=> state == GDF_ST_INIT);

  a_ignore_loss_en :
  assert property (@(posedge clk) disable iff (!rst_n) ign_loss_en == (state == GDF_ST_IGNORE));

  a_ignore_loss_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ign_loss_dbm == $past(ign_expect));

  // LOCK DEFERRAL
  a_lock_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lock |-> $past(evq_room));

  a_defer_no_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_defer_inc |-> !rx_lock && (state == GDF_ST_CLASSIFY));

  // OFDM LOCK DEADLINE
  // cycles since the decision that began the acquisition, saturating
  wire [12:0] deadline = {1'b0, cfg_lock_deadline} + 13'd1;
  reg [3:0] prev_state_q;
  reg [1:0] prev_step_q;
  reg [12:0] age_q;
  wire acquire_exit = ((prev_state_q == GDF_ST_LISTEN) || (prev_state_q == GDF_ST_IGNORE) ||
      (prev_state_q == GDF_ST_RIFS)) && ((state == GDF_ST_COARSE) || (state == GDF_ST_FINE));
  wire acquire_restart = ((prev_state_q == GDF_ST_FINE) || (prev_state_q == GDF_ST_CLASSIFY)) &&
      (state == GDF_ST_COARSE) && (prev_step_q == 2'd0);
  wire acquire_entry = acquire_exit || acquire_restart;
  wire [12:0] age = acquire_entry ? 13'd1 : age_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_state_q <= GDF_ST_INIT;
      prev_step_q  <= 2'd0;
      age_q        <= 13'h1FFF;
    end else begin
      prev_state_q <= state;
      prev_step_q  <= gcl_step;
      age_q        <= (age == 13'h1FFF) ? age : age + 13'd1;
    end
  end

  a_lock_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_lock && (rx_lock_kind == GDF_KIND_OFDM)) |-> age <= deadline);

  a_late_quit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_late_inc |-> !rx_lock && (state == GDF_ST_IGNORE) && (age > deadline));

  // SWAP GATING
  a_swap_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> streams_idle && !stream_open && ((state == GDF_ST_LISTEN) || (state == GDF_ST_IGNORE)));

  a_swap_init :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> state == GDF_ST_INIT);

endmodule

bind gdf_fsm gdf_fsm_sva u_gdf_fsm_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .state            (state),
    .evt_loss         (evt_loss),
    .gcl_settled      (gcl_settled),
    .rx_lock          (rx_lock),
    .rx_lock_kind     (rx_lock_kind),
    .rx_close         (rx_close),
    .rx_start         (rx_start),
    .rx_end           (rx_end),
    .rx_end_reason    (rx_end_reason),
    .rx_open          (rx_open),
    .pd_busy          (pd_busy),
    .swap             (swap),
    .streams_idle     (streams_idle),
    .cmd_init         (cmd_init),
    .cmd_coarse       (cmd_coarse),
    .cmd_fine         (cmd_fine),
    .cmd_hold         (cmd_hold),
    .cnt_inc          (cnt_inc),
    .stream_open      (fsm_stream_open_q),
    .cfg_decode_max   (cfg_decode_max),
    .cfg_loss_hold    (cfg_loss_hold),
    .gcl_step         (gcl_step),
    .evq_room         (evq_room),
    .lock_defer_inc   (lock_defer_inc),
    .lock_late_inc    (lock_late_inc),
    .ign_loss_en      (ign_loss_en),
    .ign_loss_dbm     (ign_loss_dbm),
    .ign_ref          (fsm_ign_ref_q),
    .cfg_lock_deadline(cfg_lock_deadline),
    .cfg_ign_drop     (cfg_ign_drop)
);
