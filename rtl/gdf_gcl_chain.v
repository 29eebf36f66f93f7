// Gain registers, fine gain arithmetic and digital loop of one chain.
module gdf_gcl_chain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        run,
    input  wire        active,
    input  wire        hold,
    input  wire        coarse_write,
    input  wire [ 6:0] coarse_index,
    input  wire [ 1:0] coarse_lna,
    input  wire        fine_start,
    input  wire        relock_apply,
    input  wire [11:0] hist_dbfs,
    input  wire        settle_end,
    input  wire [31:0] cfg_lna_gain,
    input  wire [11:0] cfg_ta,
    input  wire [11:0] cfg_td,
    input  wire [ 5:0] cfg_loop_n,
    input  wire [ 7:0] cfg_loop_dev,
    input  wire [ 3:0] cfg_loop_large,
    input  wire [ 3:0] cfg_loop_small,
    input  wire        cfg_track_en,
    input  wire        short_valid,
    input  wire [11:0] adc_dbfs,
    input  wire [11:0] p20_dbfs,
    input  wire        short_fill,
    output wire        strobe_next,
    output wire [ 6:0] index,
    output wire [ 1:0] lna,
    output wire        strobe,
    output wire [ 7:0] rho,
    output wire [ 9:0] theta,
    output wire        settled
);
  // The shared include holds constants that this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIFF_W = 14;  // dB differences, 0.25 dB
  localparam integer ERR_W = 14;
  localparam integer RUN_W = 6;
  localparam signed [GDF_THETA_W-1:0] THETA_MAX = 10'sd511;
  localparam signed [GDF_THETA_W-1:0] THETA_MIN = -10'sd512;

  // THETA SATURATION
  function [GDF_THETA_W-1:0] theta_sat;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > $signed({{(DIFF_W - GDF_THETA_W) {THETA_MAX[GDF_THETA_W-1]}}, THETA_MAX}))
        theta_sat = THETA_MAX;
      else if (value < $signed({{(DIFF_W - GDF_THETA_W) {THETA_MIN[GDF_THETA_W-1]}}, THETA_MIN}))
        theta_sat = THETA_MIN;
      else theta_sat = value[GDF_THETA_W-1:0];
    end
  endfunction

  reg [GDF_GAIN_W-1:0] gcl_index_q;
  reg [GDF_LNA_W-1:0] gcl_lna_q;
  reg [GDF_RHO_W-1:0] gcl_rho_q;
  reg gcl_strobe_q;
  reg [GDF_THETA_W-1:0] gcl_theta_q;
  reg gcl_settled_q;
  reg gcl_loop_run_q;
  reg gcl_wait_settle_q;
  reg [RUN_W-1:0] gcl_run_count_q;

  // FINE GAIN PIPELINE
  reg gcl_fine_s1;
  reg signed [DIFF_W-3:0] gcl_delta_s1;  // whole dB, rounded
  reg signed [DIFF_W-1:0] gcl_cd_s1;  // TD - Cd
  reg gcl_fine_s2;
  reg [GDF_GAIN_W-1:0] gcl_index_s2;
  reg [GDF_LNA_W-1:0] gcl_lna_s2;
  reg signed [GDF_GAIN_W+2:0] gcl_lna_step_s2;  // LNA_GAIN[lna'] - LNA_GAIN[lna]
  reg signed [DIFF_W-1:0] gcl_cd_s2;

  wire signed [DIFF_W-1:0] ta_ext = $signed({{(DIFF_W - GDF_DB_W) {cfg_ta[GDF_DB_W-1]}}, cfg_ta});
  wire signed [DIFF_W-1:0] td_ext = $signed({{(DIFF_W - GDF_DB_W) {cfg_td[GDF_DB_W-1]}}, cfg_td});
  wire signed [DIFF_W-1:0] ca_ext = $signed(
      {{(DIFF_W - GDF_DB_W) {adc_dbfs[GDF_DB_W-1]}}, adc_dbfs}
  );
  wire signed [DIFF_W-1:0] cd_ext = $signed(
      {{(DIFF_W - GDF_DB_W) {p20_dbfs[GDF_DB_W-1]}}, p20_dbfs}
  );
  wire signed [DIFF_W-1:0] ta_diff = ta_ext - ca_ext + 14'sd2;
  // The rounding shift drops the two low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] ta_diff_r = ta_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DIFF_W-3:0] ta_delta = $signed(ta_diff_r[DIFF_W-1:2]);

  // index + delta, clamped to 0..127
  wire signed [DIFF_W-2:0] index_sum = $signed({6'd0, gcl_index_q}) + gcl_delta_s1;
  wire [GDF_GAIN_W-1:0] index_clamp = index_sum[DIFF_W-2] ? {GDF_GAIN_W{1'b0}} :
      (|index_sum[DIFF_W-3:GDF_GAIN_W]) ? {GDF_GAIN_W{1'b1}} : index_sum[GDF_GAIN_W-1:0];
  wire index_under = index_sum[DIFF_W-2];
  wire index_over = ~index_sum[DIFF_W-2] & (|index_sum[DIFF_W-3:GDF_GAIN_W]);

  // LNA change when the index range cannot reach rho' = rho + delta
  wire [7:0] lna_gain_now = cfg_lna_gain[8*gcl_lna_q+:8];
  wire signed [DIFF_W-2:0] rho_goal = index_sum + $signed({5'd0, lna_gain_now});
  reg [GDF_LNA_W-1:0] lna_pick;
  reg signed [DIFF_W-2:0] index_pick;
  reg signed [DIFF_W-2:0] lna_cand;
  integer state;
  always @(*) begin
    lna_pick = gcl_lna_q;
    lna_cand = {(DIFF_W - 1) {1'b0}};
    state = 0;
    if (index_under) begin
      lna_pick = 2'd0;
      for (state = 0; state < 4; state = state + 1) begin
        lna_cand = rho_goal - $signed({5'd0, cfg_lna_gain[8*state+:8]});
        if ((state < gcl_lna_q) && !lna_cand[DIFF_W-2]) lna_pick = state[GDF_LNA_W-1:0];
      end
    end else if (index_over) begin
      lna_pick = 2'd3;
      for (state = 3; state >= 0; state = state - 1) begin
        lna_cand = rho_goal - $signed({5'd0, cfg_lna_gain[8*state+:8]});
        if ((state > gcl_lna_q) && (lna_cand < 13'sd128)) lna_pick = state[GDF_LNA_W-1:0];
      end
    end
    index_pick = rho_goal - $signed({5'd0, cfg_lna_gain[8*lna_pick+:8]});
  end
  wire [GDF_GAIN_W-1:0] index_fine = (index_under | index_over) ? (index_pick[DIFF_W-2] ?
      {GDF_GAIN_W{1'b0}} : (|index_pick[DIFF_W-3:GDF_GAIN_W]) ? {GDF_GAIN_W{1'b1}} :
      index_pick[GDF_GAIN_W-1:0]) : index_clamp;
  wire signed [GDF_GAIN_W+2:0] lna_step = $signed(
      {2'b00, cfg_lna_gain[8*lna_pick+:8]}
  ) - $signed(
      {2'b00, lna_gain_now}
  );

  // theta = TD - Cd - 4 (rho' - rho)
  wire signed [GDF_GAIN_W:0] index_step = $signed(
      {1'b0, gcl_index_s2}
  ) - $signed(
      {1'b0, gcl_index_q}
  );
  wire signed [GDF_GAIN_W+3:0] rho_step = $signed(
      {{3{index_step[GDF_GAIN_W]}}, index_step}
  ) + $signed(
      {gcl_lna_step_s2[GDF_GAIN_W+2], gcl_lna_step_s2}
  );
  wire signed [DIFF_W-1:0] fine_theta_raw = gcl_cd_s2 - $signed(
      {{(DIFF_W - GDF_GAIN_W - 6) {rho_step[GDF_GAIN_W+3]}}, rho_step, 2'b00}
  );
  wire [GDF_THETA_W-1:0] fine_theta = theta_sat(fine_theta_raw);

  // A command in the write cycle itself cancels the write, as one a cycle earlier does.
  wire fine_apply = gcl_fine_s2 & active & ~hold & ~fine_start & ~coarse_write;
  assign strobe_next = fine_apply & ((gcl_index_s2 != gcl_index_q) | (gcl_lna_s2 != gcl_lna_q));

  // LOOP PIPELINE
  reg gcl_loop_s1;
  reg signed [ERR_W-1:0] gcl_err_s1;
  reg gcl_loop_s2;
  reg gcl_within_s2;
  reg signed [ERR_W-1:0] gcl_step_s2;

  wire signed [ERR_W-1:0] theta_ext = $signed(
      {{(ERR_W - GDF_THETA_W) {gcl_theta_q[GDF_THETA_W-1]}}, gcl_theta_q}
  );
  wire signed [ERR_W-1:0] loop_err = td_ext - cd_ext - theta_ext;
  wire loop_take = run & active & ~hold & short_valid & short_fill & gcl_loop_run_q &
      (~gcl_settled_q | cfg_track_en);

  // |e| <= DEV
  wire signed [ERR_W-1:0] err_abs = gcl_err_s1[ERR_W-1] ? -gcl_err_s1 : gcl_err_s1;
  wire err_within = $signed(err_abs) <= $signed({{(ERR_W - 8) {1'b0}}, cfg_loop_dev});

  // e >>> k, rounded half up
  wire [3:0] loop_shift = gcl_settled_q ? cfg_loop_small : cfg_loop_large;
  wire signed [ERR_W+1:0] err_wide = $signed({{2{gcl_err_s1[ERR_W-1]}}, gcl_err_s1});
  wire [ERR_W+1:0] round_half = {{(ERR_W + 1) {1'b0}}, 1'b1} << (loop_shift - 4'd1);
  wire signed [ERR_W+1:0] err_round = (loop_shift == 4'd0) ? err_wide : err_wide + $signed(
      round_half
  );
  // The top bits of the shifted sum copy the sign, since |e| + 1 fits ERR_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERR_W+1:0] err_shr = err_round >>> loop_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ERR_W-1:0] err_step = $signed(err_shr[ERR_W-1:0]);

  wire signed [ERR_W-1:0] loop_theta_raw = theta_ext + gcl_step_s2;
  wire [GDF_THETA_W-1:0] loop_theta = theta_sat(loop_theta_raw);

  wire loop_kill = ~run | coarse_write | fine_start | fine_apply | relock_apply | hold;
  wire loop_apply = gcl_loop_s2 & ~loop_kill;
  wire [5:0] loop_need = (cfg_loop_n == 6'd0) ? 6'd1 : cfg_loop_n;
  wire [RUN_W-1:0] run_count_next = ~gcl_within_s2 ? {RUN_W{1'b0}} :
      (&gcl_run_count_q) ? gcl_run_count_q : gcl_run_count_q + 6'd1;

  // RELOCK
  wire signed [DIFF_W-1:0] hist_ext = $signed(
      {{(DIFF_W - GDF_DB_W) {hist_dbfs[GDF_DB_W-1]}}, hist_dbfs}
  );
  wire signed [DIFF_W-1:0] relock_theta_raw = td_ext - hist_ext;
  wire [GDF_THETA_W-1:0] relock_theta = theta_sat(relock_theta_raw);

  // GAIN AND RHO
  wire coarse_take = coarse_write & active;
  wire [GDF_GAIN_W-1:0] index_next = coarse_take ? coarse_index : gcl_index_s2;
  wire [GDF_LNA_W-1:0] lna_next = coarse_take ? coarse_lna : gcl_lna_s2;
  wire [7:0] lna_gain = cfg_lna_gain[8*lna_next+:8];
  wire [8:0] rho_sum = {2'b00, index_next} + {1'b0, lna_gain};
  wire [GDF_RHO_W-1:0] rho_next = rho_sum[8] ? 8'hFF : rho_sum[7:0];
  wire gain_write = coarse_take | strobe_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_index_q  <= {GDF_GAIN_W{1'b0}};
      gcl_lna_q    <= {GDF_LNA_W{1'b0}};
      gcl_rho_q    <= {GDF_RHO_W{1'b0}};
      gcl_strobe_q <= 1'b0;
    end else begin
      gcl_strobe_q <= run & gain_write;
      if (run & gain_write) begin
        gcl_index_q <= index_next;
        gcl_lna_q   <= lna_next;
        gcl_rho_q   <= rho_next;
      end
    end
  end

  // FINE STAGES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_fine_s1  <= 1'b0;
      gcl_delta_s1 <= {(DIFF_W - 2) {1'b0}};
      gcl_cd_s1    <= {DIFF_W{1'b0}};
      gcl_fine_s2  <= 1'b0;
      gcl_index_s2 <= {GDF_GAIN_W{1'b0}};
      gcl_lna_s2   <= {GDF_LNA_W{1'b0}};
      gcl_lna_step_s2 <= {(GDF_GAIN_W + 3) {1'b0}};
      gcl_cd_s2    <= {DIFF_W{1'b0}};
    end else begin
      gcl_fine_s1 <= run & fine_start & ~coarse_write;
      gcl_fine_s2 <= run & gcl_fine_s1 & ~coarse_write & ~fine_start;
      if (fine_start) begin
        gcl_delta_s1 <= ta_delta;
        gcl_cd_s1    <= td_ext - cd_ext;
      end
      if (gcl_fine_s1) begin
        gcl_index_s2 <= index_fine;
        gcl_lna_s2   <= lna_pick;
        gcl_lna_step_s2 <= lna_step;
        gcl_cd_s2    <= gcl_cd_s1;
      end
    end
  end

  // LOOP STAGES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_loop_s1   <= 1'b0;
      gcl_err_s1    <= {ERR_W{1'b0}};
      gcl_loop_s2   <= 1'b0;
      gcl_within_s2 <= 1'b0;
      gcl_step_s2   <= {ERR_W{1'b0}};
    end else begin
      gcl_loop_s1 <= loop_take & ~loop_kill;
      gcl_loop_s2 <= gcl_loop_s1 & ~loop_kill;
      if (loop_take) gcl_err_s1 <= loop_err;
      if (gcl_loop_s1) begin
        gcl_within_s2 <= err_within;
        gcl_step_s2   <= err_step;
      end
    end
  end

  // THETA, SETTLED
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_theta_q       <= {GDF_THETA_W{1'b0}};
      gcl_settled_q     <= 1'b0;
      gcl_loop_run_q    <= 1'b0;
      gcl_wait_settle_q <= 1'b0;
      gcl_run_count_q   <= {RUN_W{1'b0}};
    end else if (~run | coarse_write) begin
      gcl_theta_q       <= {GDF_THETA_W{1'b0}};
      gcl_settled_q     <= 1'b0;
      gcl_loop_run_q    <= 1'b0;
      gcl_wait_settle_q <= 1'b0;
      gcl_run_count_q   <= {RUN_W{1'b0}};
    end else if (fine_start) begin
      gcl_settled_q     <= 1'b0;
      gcl_loop_run_q    <= 1'b0;
      gcl_wait_settle_q <= 1'b0;
      gcl_run_count_q   <= {RUN_W{1'b0}};
    end else begin
      if (relock_apply & active) begin
        gcl_theta_q <= relock_theta;
      end else if (fine_apply) begin
        gcl_theta_q <= fine_theta;
      end else if (loop_apply) begin
        gcl_theta_q <= loop_theta;
      end

      if (fine_apply) begin
        gcl_wait_settle_q <= strobe_next;
        gcl_loop_run_q    <= ~strobe_next;
      end else if (gcl_wait_settle_q & settle_end) begin
        gcl_wait_settle_q <= 1'b0;
        gcl_loop_run_q    <= 1'b1;
      end

      if (loop_apply & ~gcl_settled_q) begin
        gcl_run_count_q <= run_count_next;
        if (run_count_next >= loop_need) gcl_settled_q <= 1'b1;
      end
    end
  end

  assign index   = gcl_index_q;
  assign lna     = gcl_lna_q;
  assign strobe  = gcl_strobe_q;
  assign rho     = gcl_rho_q;
  assign theta   = gcl_theta_q;
  assign settled = gcl_settled_q;

endmodule
