// Formal checker of the loss bound, bound into the state machine.
module gdf_fsm_loss_check (
    input wire        clk,
    input wire        rst_n,
    input wire        enable,
    input wire [ 3:0] state,
    input wire        evt_loss,
    input wire        rx_open,
    input wire [16:0] holdoff,
    input wire        lock,
    input wire        load_wdog,
    input wire [23:0] timer,
    input wire        loss_low,
    input wire [15:0] cfg_decode_max,
    input wire        ign_loss_en,
    input wire [11:0] ign_loss_dbm,
    input wire [11:0] ign_ref
);
  // The shared include holds constants that this checker does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [17:0] BOUND_MAX = 18'd6400 + GDF_DATA_LAT[17:0] + 18'd65535 + 18'd3;
  localparam [20:0] STALE_MAX = 21'h100000;  // largest watchdog plus one
  localparam [16:0] EARLY = 17'd4416 + 17'd1280;  // early loss window at the formal LOSS_HOLD
  wire [17:0] load = 18'd6400 + GDF_DATA_LAT[17:0] + {2'b00, cfg_decode_max};
  wire post_detect = (state == GDF_ST_COARSE) || (state == GDF_ST_FINE) ||
      (state == GDF_ST_CLASSIFY) || (state == GDF_ST_OFDM_SIG) || (state == GDF_ST_RX_HOLD) ||
      (state == GDF_ST_DSSS_SFD) || (state == GDF_ST_DSSS_HDR) || (state == GDF_ST_RIFS);
  wire deferred = (state == GDF_ST_OFDM_SIG) && !rx_open && (holdoff != 17'd0);
  wire short_state = (state == GDF_ST_COARSE) || (state == GDF_ST_FINE) ||
      (state == GDF_ST_CLASSIFY) || (state == GDF_ST_DSSS_SFD) || (state == GDF_ST_DSSS_HDR);

  wire pre_lock = (state == GDF_ST_COARSE) || (state == GDF_ST_FINE) || (state == GDF_ST_CLASSIFY);

  // loss low at least once since the detect phase began
  reg low_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) low_seen_q <= 1'b0;
    else if (!evt_loss) low_seen_q <= 1'b1;
    else if (!pre_lock) low_seen_q <= 1'b0;
  end

  // Before lock only a loss that rose inside the detect phase counts. A loss carried in from
  // LISTEN is bounded by the watchdog instead.
  wire fresh = evt_loss && post_detect && (low_seen_q || !pre_lock);
  wire stale = evt_loss && pre_lock && !low_seen_q;

  reg [17:0] loss_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loss_run_q <= 18'd0;
    else if (fresh && (loss_run_q != 18'h3FFFF)) loss_run_q <= loss_run_q + 18'd1;
    else if (!fresh) loss_run_q <= 18'd0;
  end

  // The stale run restarts at every watchdog load. In the block a restart at coarse step 1 is a
  // gain write, which clears the loss level, so no stale loss spans one.
  reg [20:0] stale_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_run_q <= 21'd0;
    else if (load_wdog) stale_run_q <= 21'd0;
    else if (stale && (stale_run_q != 21'h1FFFFF)) stale_run_q <= stale_run_q + 21'd1;
    else if (!stale) stale_run_q <= 21'd0;
  end

  // EARLY LOSS
  // cycles since the lock, saturating
  reg  [16:0] age_q;
  wire [16:0] age = lock ? 17'd0 : age_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= 17'h1FFFF;
    else age_q <= (age == 17'h1FFFF) ? age : age + 17'd1;
  end
  wire sig_wait = (state == GDF_ST_OFDM_SIG) && !rx_open;
  reg  early_loss_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) early_loss_q <= 1'b0;
    else early_loss_q <= sig_wait && evt_loss && (age < EARLY);
  end

  // IGNORE LOSS EXIT
  reg ignore_loss_q;
  reg [11:0] ref_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignore_loss_q <= 1'b0;
      ref_q <= 12'h800;
    end else begin
      ignore_loss_q <= (state == GDF_ST_IGNORE) && evt_loss;
      ref_q <= ign_ref;
    end
  end
  wire [12:0] ign_level = {ref_q[11], ref_q} - 13'd80;
  wire [11:0] ign_expect = (ign_level[12] && !ign_level[11]) ? 12'h800 : ign_level[11:0];

  always @(posedge clk) begin
    if (rst_n) begin
      p_ignore_loss_exit : assert (!ignore_loss_q || (state == GDF_ST_INIT));
      p_ignore_loss_en : assert (ign_loss_en == (state == GDF_ST_IGNORE));
      p_ignore_loss_level : assert (ign_loss_dbm == ign_expect);
      p_ignore_ref_rises : assert ((ign_ref == 12'h800) || ($signed(ign_ref) >= $signed(ref_q)));
      // proven target
      p_loss_bound : assert (loss_run_q <= BOUND_MAX);
      p_loss_bound_cfg : assert (loss_run_q <= load + 18'd3);
      p_stale_bound : assert (stale_run_q <= STALE_MAX);
      p_early_loss : assert (!early_loss_q || (state == GDF_ST_INIT));
      // helper invariants, proven with the target
      h_holdoff : assert ({1'b0, holdoff} <= load);
      h_deferred : assert (!deferred || (loss_run_q + {1'b0, holdoff} <= load));
      h_short : assert (!short_state || (loss_run_q <= 18'd1));
      h_sig :
      assert (!((state == GDF_ST_OFDM_SIG) || (state == GDF_ST_RX_HOLD)) || (loss_run_q <= load + 18'd1));
      h_rifs : assert (!(state == GDF_ST_RIFS) || (loss_run_q <= load + 18'd2));
      h_idle : assert (post_detect || (loss_run_q <= load + 18'd3));
      h_stale :
      assert (!pre_lock || (stale_run_q == 21'd0) || ({3'd0, stale_run_q} + timer <= 24'h0FFFFF));
      h_timer : assert (!pre_lock || (timer <= 24'h0FFFFF));
      h_low : assert (!pre_lock || (low_seen_q == loss_low));
      h_stale_idle : assert (pre_lock || (stale_run_q <= STALE_MAX));
      h_age :
      assert (!(state == GDF_ST_OFDM_SIG) || ({1'b0, holdoff} == (({1'b0, age} < load) ? (load - {1'b0, age}) : 18'd0)));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, enable};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind gdf_fsm gdf_fsm_loss_check u_loss_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .state         (fsm_state_q),
    .evt_loss      (evt_loss),
    .rx_open       (fsm_rx_open_q),
    .holdoff       (fsm_holdoff_q),
    .lock          (rx_lock),
    .load_wdog     (nxt_load_wdog),
    .timer         (fsm_timer_q),
    .loss_low      (fsm_loss_low_q),
    .cfg_decode_max(cfg_decode_max),
    .ign_loss_en   (ign_loss_en),
    .ign_loss_dbm  (ign_loss_dbm),
    .ign_ref       (fsm_ign_ref_q)
);
