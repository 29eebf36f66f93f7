// Bound checkers of the ADC conditioning: invalid cycles, clips, the clip window and the DC load.
module gdf_adc_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_valid,
    input logic [11:0] adc_i,
    input logic [11:0] adc_q,
    input logic [ 7:0] cfg_clip_win,
    input logic        cfg_dc_en,
    input logic        cfg_dc_acq,
    input logic [ 3:0] cfg_dc_acq_len,
    input logic [11:0] cond_i,
    input logic [11:0] cond_q,
    input logic        clip,
    input logic [ 7:0] clip_count,
    input logic        clip_inc,
    input logic        invalid_inc,
    input logic        settling,
    input logic        settle_end,
    input logic        gain_hold,
    input logic        dc_load,
    input logic        dc_restore,
    input logic [27:0] acc_i,
    input logic [27:0] acc_q
);

  // INVALID CYCLES
  a_invalid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_valid |-> ##2 invalid_inc);
  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !adc_valid |-> ##2 (cond_i == 12'd0) && (cond_q == 12'd0) && !clip);

  // CLIPS
  a_clip_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
      adc_valid && ((adc_i == 12'h7ff) || (adc_i == 12'h800) || (adc_q == 12'h7ff) ||
      (adc_q == 12'h800)) |-> ##2 clip && clip_inc);
  a_clip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clip_inc == clip);
  a_clip_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_count <= ((cfg_clip_win == 8'd0) ? 8'd1 : cfg_clip_win));
  a_clip_counted :
  assert property (@(posedge clk) disable iff (!rst_n) clip |-> clip_count != 8'd0);

  // DC LOAD
  // The load follows the settle end by the length in force at that settle end, plus one.
  logic [10:0] since_settle;  // cycles since the last settle end, saturating
  logic [10:0] load_at;
  wire  [ 3:0] acq_log2 = (cfg_dc_acq_len < 4'd8) ? 4'd8 : (cfg_dc_acq_len > 4'd10) ? 4'd10 :
      cfg_dc_acq_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_settle <= 11'd2047;
      load_at <= 11'd257;
    end else if (settle_end) begin
      since_settle <= 11'd1;
      load_at <= (11'd1 << acq_log2) + 11'd1;
    end else if (since_settle != 11'd2047) begin
      since_settle <= since_settle + 11'd1;
    end
  end

  a_load_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) dc_load |-> since_settle == load_at);
  a_load_single :
  assert property (@(posedge clk) disable iff (!rst_n) dc_load |=> !dc_load);

  // SETTLE CLEAR
  // A sample taken in a settle cycle has nothing subtracted.
  logic [11:0] adc_i_d1, adc_i_d2, adc_q_d1, adc_q_d2;
  logic clear_d1, clear_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_i_d1 <= 12'd0;
      adc_i_d2 <= 12'd0;
      adc_q_d1 <= 12'd0;
      adc_q_d2 <= 12'd0;
      clear_d1 <= 1'b0;
      clear_d2 <= 1'b0;
    end else begin
      adc_i_d1 <= adc_i;
      adc_i_d2 <= adc_i_d1;
      adc_q_d1 <= adc_q;
      adc_q_d2 <= adc_q_d1;
      clear_d1 <= cfg_dc_en && cfg_dc_acq && settling && adc_valid;
      clear_d2 <= clear_d1;
    end
  end

  a_settle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_d2 |-> (cond_i == adc_i_d2) && (cond_q == adc_q_d2));

  // LOOP HOLD
  // With DC_ACQ set only an acquisition load, a restore or a settle clear moves the estimate under
  // a held gain.
  logic hold_d1;
  logic [27:0] acc_i_d1, acc_q_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_d1  <= 1'b0;
      acc_i_d1 <= 28'd0;
      acc_q_d1 <= 28'd0;
    end else begin
      hold_d1  <= cfg_dc_en && cfg_dc_acq && gain_hold && !settling && !dc_load && !dc_restore;
      acc_i_d1 <= acc_i;
      acc_q_d1 <= acc_q;
    end
  end

  a_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_d1 |-> (acc_i == acc_i_d1) && (acc_q == acc_q_d1));

endmodule

bind gdf_adc gdf_adc_sva u_adc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_valid     (adc_valid),
    .adc_i         (adc_i),
    .adc_q         (adc_q),
    .cfg_clip_win  (cfg_clip_win),
    .cfg_dc_en     (cfg_dc_en),
    .cfg_dc_acq    (cfg_dc_acq),
    .cfg_dc_acq_len(cfg_dc_acq_len),
    .cond_i        (cond_i),
    .cond_q        (cond_q),
    .clip          (clip),
    .clip_count    (clip_count),
    .clip_inc      (clip_inc),
    .invalid_inc   (invalid_inc),
    .settling      (settling),
    .settle_end    (settle_end),
    .gain_hold     (gain_hold),
    .dc_load       (dc_load),
    .dc_restore    (dc_restore),
    .acc_i         (adc_acc_i),
    .acc_q         (adc_acc_q)
);
