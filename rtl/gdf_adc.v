// Input conditioning of one ADC chain: DC-offset loop and clip counting.
module gdf_adc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        clear,
    input  wire        cfg_dc_en,
    input  wire        cfg_dc_acq,
    input  wire [ 3:0] cfg_dc_acq_len,
    input  wire [ 3:0] cfg_dc_shift,
    input  wire [ 7:0] cfg_clip_win,
    input  wire        adc_valid,
    input  wire [11:0] adc_i,
    input  wire [11:0] adc_q,
    input  wire        dc_freeze,
    input  wire        dc_restore,
    input  wire        gain_hold,
    input  wire        settling,
    input  wire        settle_end,
    output wire [11:0] cond_i,
    output wire [11:0] cond_q,
    output wire        clip,
    output wire [ 7:0] clip_count,
    output wire        clip_inc,
    output wire        invalid_inc,
    output wire        dc_load
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADC_FRAC_W = 16;
  localparam integer ADC_ACC_W = GDF_ADC_W + ADC_FRAC_W;
  localparam integer ADC_HIST_N = 256;
  localparam integer ADC_SNAP_W = 9;  // one saved estimate every 512 cycles
  // The acquisition spans 1, 2 or 4 L-STF periods of 256 cycles, so its mean holds no tone.
  localparam [3:0] ADC_ACQ_LOG2_MIN = 4'd8;
  localparam [3:0] ADC_ACQ_LOG2_MAX = 4'd10;
  localparam integer ADC_ACQ_CNT_W = 11;
  localparam integer ADC_ACQ_W = GDF_ADC_W + 10;
  localparam signed [GDF_ADC_W-1:0] ADC_MAX = 12'sd2047;
  localparam signed [GDF_ADC_W-1:0] ADC_MIN = -12'sd2048;

  // STAGE 1: INPUT REGISTER
  reg signed [GDF_ADC_W-1:0] adc_i_s1;
  reg signed [GDF_ADC_W-1:0] adc_q_s1;
  reg adc_valid_s1;
  reg adc_clip_s1;
  reg adc_taken_s1;  // stage 1 holds a sample, not the reset value

  wire adc_rail_clip = (adc_i == ADC_MAX) || (adc_i == ADC_MIN) ||
      (adc_q == ADC_MAX) || (adc_q == ADC_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_i_s1 <= {GDF_ADC_W{1'b0}};
      adc_q_s1 <= {GDF_ADC_W{1'b0}};
      adc_valid_s1 <= 1'b0;
      adc_clip_s1 <= 1'b0;
      adc_taken_s1 <= 1'b0;
    end else begin
      adc_i_s1 <= adc_valid ? adc_i : {GDF_ADC_W{1'b0}};
      adc_q_s1 <= adc_valid ? adc_q : {GDF_ADC_W{1'b0}};
      adc_valid_s1 <= adc_valid;
      adc_clip_s1 <= adc_valid && adc_rail_clip;
      adc_taken_s1 <= 1'b1;
    end
  end

  // DC ESTIMATE
  reg signed [ADC_ACC_W-1:0] adc_acc_i;
  reg signed [ADC_ACC_W-1:0] adc_acc_q;

  // FRACTION CARRY
  // The fraction of every subtraction is carried into the next, so the integers subtracted average
  // to the estimate and no fractional offset is left at DC. Only the carry out of the fraction add
  // reaches the subtraction, as its borrow in.
  reg [ADC_FRAC_W-1:0] adc_frac_i;
  reg [ADC_FRAC_W-1:0] adc_frac_q;
  wire [ADC_FRAC_W:0] adc_frac_sum_i = {1'b0, adc_acc_i[ADC_FRAC_W-1:0]} + {1'b0, adc_frac_i};
  wire [ADC_FRAC_W:0] adc_frac_sum_q = {1'b0, adc_acc_q[ADC_FRAC_W-1:0]} + {1'b0, adc_frac_q};
  wire signed [GDF_ADC_W-1:0] adc_dc_i = cfg_dc_en ? adc_acc_i[ADC_ACC_W-1:ADC_FRAC_W] :
      {GDF_ADC_W{1'b0}};
  wire signed [GDF_ADC_W-1:0] adc_dc_q = cfg_dc_en ? adc_acc_q[ADC_ACC_W-1:ADC_FRAC_W] :
      {GDF_ADC_W{1'b0}};
  wire adc_carry_i = cfg_dc_en && adc_frac_sum_i[ADC_FRAC_W];
  wire adc_carry_q = cfg_dc_en && adc_frac_sum_q[ADC_FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_frac_i <= {ADC_FRAC_W{1'b0}};
      adc_frac_q <= {ADC_FRAC_W{1'b0}};
    end else if (cfg_dc_en) begin
      adc_frac_i <= adc_frac_sum_i[ADC_FRAC_W-1:0];
      adc_frac_q <= adc_frac_sum_q[ADC_FRAC_W-1:0];
    end
  end

  // Both shift terms come straight from registers, so the update is one
  // three-input add.
  wire [4:0] adc_up_shift = 5'd16 - {1'b0, cfg_dc_shift};
  wire signed [ADC_ACC_W+1:0] adc_in_i = $signed(
      {{18{adc_i_s1[GDF_ADC_W-1]}}, adc_i_s1}
  ) <<< adc_up_shift;
  wire signed [ADC_ACC_W+1:0] adc_in_q = $signed(
      {{18{adc_q_s1[GDF_ADC_W-1]}}, adc_q_s1}
  ) <<< adc_up_shift;
  wire signed [ADC_ACC_W+1:0] adc_leak_i = $signed(
      {{2{adc_acc_i[ADC_ACC_W-1]}}, adc_acc_i}
  ) >>> cfg_dc_shift;
  wire signed [ADC_ACC_W+1:0] adc_leak_q = $signed(
      {{2{adc_acc_q[ADC_ACC_W-1]}}, adc_acc_q}
  ) >>> cfg_dc_shift;
  // The accumulator stays within its 28 bits, so the guard bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ADC_ACC_W+1:0] adc_next_i = $signed(
      {{2{adc_acc_i[ADC_ACC_W-1]}}, adc_acc_i}
  ) + adc_in_i - adc_leak_i;
  wire signed [ADC_ACC_W+1:0] adc_next_q = $signed(
      {{2{adc_acc_q[ADC_ACC_W-1]}}, adc_acc_q}
  ) + adc_in_q - adc_leak_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire adc_acq_on = cfg_dc_en && cfg_dc_acq;

  // A clipped sample is not taken into the estimate, because the mean of a clipped packet at too
  // high a gain is far from the offset. With DC_ACQ set the loop is also held while the gain is
  // held, so the acquisition's estimate stands for as long as the gain does.
  wire adc_dc_hold = dc_freeze || !adc_valid_s1 || adc_clip_s1 || (adc_acq_on && gain_hold);

  // ACQUISITION AFTER A SETTLE
  // Every gain write steps the analog offset, so the estimate of the old gain is cleared through
  // the settle and the mean of the first 2^DC_ACQ_LEN samples after it is loaded. A clip, an
  // invalid cycle or a new settle abandons the acquisition and the loop goes on from where it is.
  // The length is kept from the start of the acquisition, because a swap can fall inside it.
  wire [3:0] adc_acq_log2 = (cfg_dc_acq_len < ADC_ACQ_LOG2_MIN) ? ADC_ACQ_LOG2_MIN :
      (cfg_dc_acq_len > ADC_ACQ_LOG2_MAX) ? ADC_ACQ_LOG2_MAX : cfg_dc_acq_len;
  wire [ADC_ACQ_CNT_W-1:0] adc_acq_len = {{(ADC_ACQ_CNT_W - 1) {1'b0}}, 1'b1} << adc_acq_log2;
  reg [ADC_ACQ_CNT_W-1:0] adc_acq_cnt;
  reg [3:0] adc_acq_log2_q;
  reg signed [ADC_ACQ_W-1:0] adc_acq_sum_i;
  reg signed [ADC_ACQ_W-1:0] adc_acq_sum_q;
  reg adc_acq_load;
  wire adc_acq_run = adc_acq_cnt != {ADC_ACQ_CNT_W{1'b0}};
  wire adc_acq_bad = settling || !adc_valid_s1 || adc_clip_s1;

  wire adc_settle_clear = adc_acq_on && settling;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_acq_cnt <= {ADC_ACQ_CNT_W{1'b0}};
      adc_acq_log2_q <= ADC_ACQ_LOG2_MIN;
      adc_acq_sum_i <= {ADC_ACQ_W{1'b0}};
      adc_acq_sum_q <= {ADC_ACQ_W{1'b0}};
      adc_acq_load <= 1'b0;
    end else if (!adc_acq_on) begin
      adc_acq_cnt  <= {ADC_ACQ_CNT_W{1'b0}};
      adc_acq_load <= 1'b0;
    end else if (settle_end) begin
      adc_acq_cnt <= adc_acq_len;
      adc_acq_log2_q <= adc_acq_log2;
      adc_acq_sum_i <= {ADC_ACQ_W{1'b0}};
      adc_acq_sum_q <= {ADC_ACQ_W{1'b0}};
      adc_acq_load <= 1'b0;
    end else if (adc_acq_run && adc_acq_bad) begin
      adc_acq_cnt  <= {ADC_ACQ_CNT_W{1'b0}};
      adc_acq_load <= 1'b0;
    end else if (adc_acq_run) begin
      adc_acq_cnt   <= adc_acq_cnt - {{(ADC_ACQ_CNT_W - 1) {1'b0}}, 1'b1};
      adc_acq_sum_i <= adc_acq_sum_i + {{10{adc_i_s1[GDF_ADC_W-1]}}, adc_i_s1};
      adc_acq_sum_q <= adc_acq_sum_q + {{10{adc_q_s1[GDF_ADC_W-1]}}, adc_q_s1};
      adc_acq_load  <= adc_acq_cnt == {{(ADC_ACQ_CNT_W - 1) {1'b0}}, 1'b1};
    end else begin
      adc_acq_load <= 1'b0;
    end
  end

  // The sum of 2^n samples shifted up by 16 - n is the mean with 16 fraction bits. The sum of
  // 2^n samples fits in 12 + n bits, so the upper bits dropped here are copies of its sign.
  reg signed [ADC_ACC_W-1:0] adc_acq_mean_i;
  reg signed [ADC_ACC_W-1:0] adc_acq_mean_q;

  always @* begin
    case (adc_acq_log2_q)
      4'd9: begin
        adc_acq_mean_i = {adc_acq_sum_i[ADC_ACQ_W-2:0], 7'd0};
        adc_acq_mean_q = {adc_acq_sum_q[ADC_ACQ_W-2:0], 7'd0};
      end
      4'd10: begin
        adc_acq_mean_i = {adc_acq_sum_i, 6'd0};
        adc_acq_mean_q = {adc_acq_sum_q, 6'd0};
      end
      default: begin
        adc_acq_mean_i = {adc_acq_sum_i[ADC_ACQ_W-3:0], 8'd0};
        adc_acq_mean_q = {adc_acq_sum_q[ADC_ACQ_W-3:0], 8'd0};
      end
    endcase
  end

  // SAVED ESTIMATES
  // The estimate follows the low tones of a strong packet while its detection
  // is still under way. A restore at the start of an acquisition takes the
  // older of two saved estimates, 512 to 1023 cycles old, which predates the
  // packet.
  reg [ADC_SNAP_W-1:0] adc_snap_count;
  reg signed [ADC_ACC_W-1:0] adc_snap_new_i;
  reg signed [ADC_ACC_W-1:0] adc_snap_new_q;
  reg signed [ADC_ACC_W-1:0] adc_snap_old_i;
  reg signed [ADC_ACC_W-1:0] adc_snap_old_q;
  wire adc_snap_take = (adc_snap_count == {ADC_SNAP_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_snap_count <= {ADC_SNAP_W{1'b0}};
      adc_snap_new_i <= {ADC_ACC_W{1'b0}};
      adc_snap_new_q <= {ADC_ACC_W{1'b0}};
      adc_snap_old_i <= {ADC_ACC_W{1'b0}};
      adc_snap_old_q <= {ADC_ACC_W{1'b0}};
    end else begin
      adc_snap_count <= adc_snap_count + {{(ADC_SNAP_W - 1) {1'b0}}, 1'b1};
      // Both saved estimates follow a clear or a load, so a restore never brings back the old
      // gain's.
      if (adc_settle_clear) begin
        adc_snap_new_i <= {ADC_ACC_W{1'b0}};
        adc_snap_new_q <= {ADC_ACC_W{1'b0}};
        adc_snap_old_i <= {ADC_ACC_W{1'b0}};
        adc_snap_old_q <= {ADC_ACC_W{1'b0}};
      end else if (adc_acq_load) begin
        adc_snap_new_i <= adc_acq_mean_i;
        adc_snap_new_q <= adc_acq_mean_q;
        adc_snap_old_i <= adc_acq_mean_i;
        adc_snap_old_q <= adc_acq_mean_q;
      end else if (dc_restore) begin
        adc_snap_new_i <= adc_snap_old_i;
        adc_snap_new_q <= adc_snap_old_q;
      end else if (adc_snap_take) begin
        adc_snap_new_i <= adc_acc_i;
        adc_snap_new_q <= adc_acc_q;
        adc_snap_old_i <= adc_snap_new_i;
        adc_snap_old_q <= adc_snap_new_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_acc_i <= {ADC_ACC_W{1'b0}};
      adc_acc_q <= {ADC_ACC_W{1'b0}};
    end else if (!cfg_dc_en || adc_settle_clear) begin
      adc_acc_i <= {ADC_ACC_W{1'b0}};
      adc_acc_q <= {ADC_ACC_W{1'b0}};
    end else if (adc_acq_load) begin
      adc_acc_i <= adc_acq_mean_i;
      adc_acc_q <= adc_acq_mean_q;
    end else if (dc_restore) begin
      adc_acc_i <= adc_snap_old_i;
      adc_acc_q <= adc_snap_old_q;
    end else if (!adc_dc_hold) begin
      adc_acc_i <= adc_next_i[ADC_ACC_W-1:0];
      adc_acc_q <= adc_next_q[ADC_ACC_W-1:0];
    end
  end

  // STAGE 2: DC SUBTRACTION
  wire signed [GDF_ADC_W:0] adc_sub_i = {adc_i_s1[GDF_ADC_W-1], adc_i_s1} -
      {adc_dc_i[GDF_ADC_W-1], adc_dc_i} - {{GDF_ADC_W{1'b0}}, adc_carry_i};
  wire signed [GDF_ADC_W:0] adc_sub_q = {adc_q_s1[GDF_ADC_W-1], adc_q_s1} -
      {adc_dc_q[GDF_ADC_W-1], adc_dc_q} - {{GDF_ADC_W{1'b0}}, adc_carry_q};

  function automatic [GDF_ADC_W-1:0] adc_sat;
    input signed [GDF_ADC_W:0] value;
    begin
      if (value[GDF_ADC_W] != value[GDF_ADC_W-1]) begin
        adc_sat = value[GDF_ADC_W] ? ADC_MIN : ADC_MAX;
      end else begin
        adc_sat = value[GDF_ADC_W-1:0];
      end
    end
  endfunction

  reg [GDF_ADC_W-1:0] adc_cond_i_s2;
  reg [GDF_ADC_W-1:0] adc_cond_q_s2;
  reg adc_clip_s2;
  reg adc_invalid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_cond_i_s2 <= {GDF_ADC_W{1'b0}};
      adc_cond_q_s2 <= {GDF_ADC_W{1'b0}};
      adc_clip_s2 <= 1'b0;
      adc_invalid_s2 <= 1'b0;
    end else begin
      adc_cond_i_s2 <= adc_valid_s1 ? adc_sat(adc_sub_i) : {GDF_ADC_W{1'b0}};
      adc_cond_q_s2 <= adc_valid_s1 ? adc_sat(adc_sub_q) : {GDF_ADC_W{1'b0}};
      adc_clip_s2 <= adc_clip_s1;
      adc_invalid_s2 <= adc_taken_s1 && !adc_valid_s1;
    end
  end

  // CLIP WINDOW
  reg [ADC_HIST_N-1:0] adc_hist;
  reg [7:0] adc_hist_ptr;
  reg [GDF_CLIPCNT_W-1:0] adc_clip_cnt_s2;

  wire [7:0] adc_win = (cfg_clip_win == 8'd0) ? 8'd1 : cfg_clip_win;
  wire [7:0] adc_old_ptr = adc_hist_ptr - adc_win;
  wire adc_clip_old = adc_hist[adc_old_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_hist <= {ADC_HIST_N{1'b0}};
      adc_hist_ptr <= 8'd0;
      adc_clip_cnt_s2 <= {GDF_CLIPCNT_W{1'b0}};
    end else begin
      adc_hist_ptr <= adc_hist_ptr + 8'd1;
      if (clear) begin
        adc_hist <= {ADC_HIST_N{1'b0}};
        adc_hist[adc_hist_ptr] <= adc_clip_s1;
        adc_clip_cnt_s2 <= {{(GDF_CLIPCNT_W - 1) {1'b0}}, adc_clip_s1};
      end else begin
        adc_hist[adc_hist_ptr] <= adc_clip_s1;
        adc_clip_cnt_s2 <= adc_clip_cnt_s2 + {{(GDF_CLIPCNT_W - 1) {1'b0}}, adc_clip_s1} -
            {{(GDF_CLIPCNT_W - 1) {1'b0}}, adc_clip_old};
      end
    end
  end

  assign cond_i = adc_cond_i_s2;
  assign cond_q = adc_cond_q_s2;
  assign clip = adc_clip_s2;
  assign clip_inc = adc_clip_s2;
  assign invalid_inc = adc_invalid_s2;
  assign clip_count = adc_clip_cnt_s2;
  assign dc_load = adc_acq_load;

  // The conditioning runs whatever the enable, so the trees drain.
  /* verilator lint_off UNUSEDSIGNAL */
  wire adc_unused = enable;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
