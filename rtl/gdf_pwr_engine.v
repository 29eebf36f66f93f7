// Power engine of one chain: sample powers, short and long windows, history words.
module gdf_pwr_engine (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  5:0] cfg_win,
    input  wire [  5:0] cfg_ring,
    input  wire [  2:0] cfg_primary,
    input  wire         cfg_alternate,
    input  wire         meas_valid,
    input  wire [127:0] leg_i,
    input  wire [127:0] leg_q,
    input  wire [ 11:0] adc_i,
    input  wire [ 11:0] adc_q,
    input  wire [  7:0] rho,
    input  wire         settling,
    input  wire         settle_end,
    input  wire         seq_valid,
    input  wire [  3:0] seq_index,
    input  wire [  4:0] short_ptr,
    input  wire         long_restart,
    input  wire         long_first,
    input  wire         long_close,
    input  wire [  5:0] long_ptr,
    input  wire [  5:0] long_count,
    output wire         short_valid,
    output wire [  3:0] short_index,
    output wire [ 11:0] short_db,
    output wire         short_zero,
    output wire         short_fill,
    output wire         short_full,
    output wire         long_valid,
    output wire [  2:0] long_index,
    output wire [ 11:0] long_db,
    output wire         long_zero,
    output wire         long_empty,
    output reg          hist_wr,
    output reg  [ 83:0] hist_word
);

  // The shared include holds constants for every unit. Verilator reports the
  // table functions as hiding those of the converter instances below.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off VARHIDDEN */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_pwr_tab.vh"
  `include "gdf_pwr_defs.vh"
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = 38;
  localparam integer LSUM_W = 62;
  localparam integer ADC_STREAM = 8;
  localparam integer LOSS_STREAM = 9;  // ring rows and converter tag of the loss power
  localparam integer LOSS_Y_W = 21;
  localparam integer LOSS_X_W = 41;
  // A leg sample is counted only when its oldest tap is at or after the restart, because the
  // symmetric legs put half their energy into the samples before the output centre.
  localparam integer MEAS_GUARD_N = PWR_FILL_LAT - 1;
  localparam integer ADC_GUARD_N = GDF_CYCLES_PER_S20 + GDF_ADC_LAT - 2;
  localparam [7:0] MEAS_GUARD = MEAS_GUARD_N[7:0];
  localparam [4:0] ADC_GUARD = ADC_GUARD_N[4:0];
  localparam integer LAG = GDF_MEAS_LAT / GDF_CYCLES_PER_S20;  // updates to the centre tap
  localparam integer RHO_N = LAG + 1;

  // A block is dropped when a settle group reaches any ADC sample that carries weight in either of
  // its two samples, from the oldest tap of the first to the newest tap of the second.
  localparam integer TAINT_FIRST = PWR_TAINT_FIRST;
  localparam integer TAINT_LAST = PWR_TAINT_LAST;
  localparam integer TAINT_N = TAINT_LAST + 1;
  localparam [21:0] DROP_WORD = {16'd0, 6'd63};  // no clean block produces it
  localparam integer OFF_ADC_N = 26 * PWR_LOG2_Q10;
  localparam integer OFF_LEG_N = 30 * PWR_LOG2_Q10;
  localparam integer OFF_LONG_N = 53 * PWR_LOG2_Q10;
  localparam [20:0] OFF_ADC = OFF_ADC_N[20:0];
  localparam [20:0] OFF_LEG = OFF_LEG_N[20:0];
  localparam [20:0] OFF_LONG = OFF_LONG_N[20:0];

  integer k;

  // CAPTURE
  reg [15:0] eng_cap_i[0:GDF_LEGS-1];
  reg [15:0] eng_cap_q[0:GDF_LEGS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        eng_cap_i[k] <= 16'd0;
        eng_cap_q[k] <= 16'd0;
      end
    end else if (meas_valid) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        eng_cap_i[k] <= leg_i[16*k+:16];
        eng_cap_q[k] <= leg_q[16*k+:16];
      end
    end
  end

  // ADC BLOCK
  wire signed [23:0] eng_adc_sq_i = $signed(adc_i) * $signed(adc_i);
  wire signed [23:0] eng_adc_sq_q = $signed(adc_q) * $signed(adc_q);
  reg [23:0] eng_adc_sq_s1;
  reg [27:0] eng_adc_acc;
  reg [27:0] eng_adc_blk;
  reg eng_meas_valid_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_adc_sq_s1 <= 24'd0;
      eng_adc_acc <= 28'd0;
      eng_adc_blk <= 28'd0;
      eng_meas_valid_d <= 1'b0;
    end else begin
      eng_adc_sq_s1 <= eng_adc_sq_i + eng_adc_sq_q;
      eng_meas_valid_d <= meas_valid;
      if (eng_meas_valid_d) begin
        eng_adc_blk <= eng_adc_acc + {4'd0, eng_adc_sq_s1};
        eng_adc_acc <= 28'd0;
      end else begin
        eng_adc_acc <= eng_adc_acc + {4'd0, eng_adc_sq_s1};
      end
    end
  end

  // RESTART AND FILL
  wire eng_restart = settling || settle_end || clear;
  reg eng_restart_seen;
  reg [7:0] eng_meas_guard;
  reg [4:0] eng_adc_guard;
  reg [5:0] eng_meas_fill;
  reg [5:0] eng_adc_fill;
  reg eng_per_restart;
  reg eng_per_meas_ok;
  reg eng_per_adc_ok;
  reg eng_per_meas_full;
  reg eng_per_adc_full;
  reg [5:0] eng_per_meas_n;
  reg [5:0] eng_per_adc_n;

  wire eng_rs_period = eng_restart_seen || eng_restart;
  wire eng_meas_ok = (eng_meas_guard == 8'd0) && !eng_restart;
  wire eng_adc_ok = (eng_adc_guard == 5'd0) && !eng_restart;
  wire [5:0] eng_meas_fill_next = eng_rs_period ? 6'd0 :
      (eng_meas_ok && (eng_meas_fill < cfg_win)) ? eng_meas_fill + 6'd1 : eng_meas_fill;
  wire [5:0] eng_adc_fill_next = eng_rs_period ? 6'd0 :
      (eng_adc_ok && (eng_adc_fill < cfg_win)) ? eng_adc_fill + 6'd1 : eng_adc_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_restart_seen <= 1'b0;
      eng_meas_guard <= MEAS_GUARD;
      eng_adc_guard <= ADC_GUARD;
      eng_meas_fill <= 6'd0;
      eng_adc_fill <= 6'd0;
      eng_per_restart <= 1'b0;
      eng_per_meas_ok <= 1'b0;
      eng_per_adc_ok <= 1'b0;
      eng_per_meas_full <= 1'b0;
      eng_per_adc_full <= 1'b0;
      eng_per_meas_n <= 6'd0;
      eng_per_adc_n <= 6'd0;
    end else begin
      if (eng_restart) begin
        eng_meas_guard <= MEAS_GUARD;
        eng_adc_guard  <= ADC_GUARD;
      end else begin
        if (eng_meas_guard != 8'd0) begin
          eng_meas_guard <= eng_meas_guard - 8'd1;
        end
        if (eng_adc_guard != 5'd0) begin
          eng_adc_guard <= eng_adc_guard - 5'd1;
        end
      end
      if (meas_valid) begin
        eng_restart_seen <= 1'b0;
        eng_meas_fill <= eng_meas_fill_next;
        eng_adc_fill <= eng_adc_fill_next;
        eng_per_restart <= eng_rs_period;
        eng_per_meas_ok <= eng_meas_ok;
        eng_per_adc_ok <= eng_adc_ok;
        eng_per_meas_full <= (eng_meas_fill == cfg_win) && !eng_rs_period;
        eng_per_adc_full <= (eng_adc_fill == cfg_win) && !eng_rs_period;
        eng_per_meas_n <= eng_meas_fill_next;
        eng_per_adc_n <= eng_adc_fill_next;
      end else if (eng_restart) begin
        eng_restart_seen <= 1'b1;
      end
    end
  end

  // TAINT AND RHO AT CAPTURE
  reg eng_settle_seen;
  reg [TAINT_N-1:0] eng_taint_line;
  reg [7:0] eng_rho_line[0:RHO_N-1];
  reg eng_per_taint;
  reg eng_block_live;  // no long restart since the block closed
  reg [15:0] eng_per_gain_mant;
  reg [6:0] eng_per_gain_exp;

  wire eng_taint_now = |eng_taint_line[TAINT_LAST:TAINT_FIRST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_settle_seen <= 1'b0;
      eng_taint_line  <= {TAINT_N{1'b0}};
      for (k = 0; k < RHO_N; k = k + 1) begin
        eng_rho_line[k] <= 8'd0;
      end
      eng_per_taint <= 1'b0;
      eng_block_live <= 1'b0;
      eng_per_gain_mant <= 16'd0;
      eng_per_gain_exp <= 7'd0;
    end else begin
      if (meas_valid) begin
        eng_settle_seen <= 1'b0;
        eng_taint_line  <= {eng_taint_line[TAINT_N-2:0], eng_settle_seen || settling};
        eng_rho_line[0] <= rho;
        for (k = 1; k < RHO_N; k = k + 1) begin
          eng_rho_line[k] <= eng_rho_line[k-1];
        end
      end else if (settling) begin
        eng_settle_seen <= 1'b1;
      end
      if (long_restart) begin
        eng_block_live <= 1'b0;
      end else if (meas_valid) begin
        eng_block_live <= 1'b1;
      end
      if (eng_meas_valid_d) begin
        eng_per_taint <= eng_taint_now;
        eng_per_gain_mant <= pwr_tab_gain_mant(eng_rho_line[RHO_N-1]);
        eng_per_gain_exp <= pwr_tab_gain_exp(eng_rho_line[RHO_N-1]);
      end
    end
  end

  // S0: SQUARES AND RING READ
  wire [2:0] eng_leg_s0 = seq_index[2:0];
  wire signed [15:0] eng_op_i = eng_cap_i[eng_leg_s0];
  wire signed [15:0] eng_op_q = eng_cap_q[eng_leg_s0];
  wire signed [31:0] eng_sq_i = eng_op_i * eng_op_i;
  wire signed [31:0] eng_sq_q = eng_op_q * eng_op_q;
  reg [31:0] eng_sq_i_s1;
  reg [31:0] eng_sq_q_s1;
  reg eng_valid_s1;
  reg [3:0] eng_index_s1;

  wire [4:0] eng_old_ptr = short_ptr - cfg_win[4:0];
  wire [31:0] eng_short_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sq_i_s1  <= 32'd0;
      eng_sq_q_s1  <= 32'd0;
      eng_valid_s1 <= 1'b0;
      eng_index_s1 <= 4'd0;
    end else begin
      eng_sq_i_s1  <= eng_sq_i;
      eng_sq_q_s1  <= eng_sq_q;
      eng_valid_s1 <= seq_valid;
      eng_index_s1 <= seq_index;
    end
  end

  // S1: SAMPLE AND BLOCK POWER
  reg [31:0] eng_first[0:GDF_LEGS-1];
  reg [31:0] eng_power_s2;
  reg [32:0] eng_block_s2;
  reg [31:0] eng_old_s2;
  reg eng_valid_s2;
  reg [3:0] eng_index_s2;

  wire [31:0] eng_power_s1 = eng_sq_i_s1 + eng_sq_q_s1;
  wire eng_is_leg_s1 = (eng_index_s1 != ADC_STREAM[3:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        eng_first[k] <= 32'd0;
      end
      eng_power_s2 <= 32'd0;
      eng_block_s2 <= 33'd0;
      eng_old_s2   <= 32'd0;
      eng_valid_s2 <= 1'b0;
      eng_index_s2 <= 4'd0;
    end else begin
      eng_power_s2 <= eng_is_leg_s1 ? eng_power_s1 : {4'd0, eng_adc_blk};
      eng_block_s2 <= {1'b0, eng_first[eng_index_s1[2:0]]} + {1'b0, eng_power_s1};
      eng_old_s2   <= eng_short_rd_data;
      eng_valid_s2 <= eng_valid_s1;
      eng_index_s2 <= eng_index_s1;
      if (eng_valid_s1 && eng_is_leg_s1 && long_first) begin
        eng_first[eng_index_s1[2:0]] <= eng_power_s1;
      end
    end
  end

  // S2: SHORT WINDOW SUM
  // The converter takes the loss power in m + 12, the cycle after the ADC stream.
  reg [SUM_W-1:0] eng_sum[0:ADC_STREAM];
  reg eng_log_valid_s3;
  reg [LOSS_X_W-1:0] eng_log_x_s3;
  reg [20:0] eng_log_off_s3;
  reg [5:0] eng_log_tag_s3;
  reg [36:0] eng_loss_sum;  // S_p, at most 2^36
  reg eng_loss_go_s3;
  wire [LOSS_X_W-1:0] eng_loss_x;
  wire [20:0] eng_loss_off;

  wire eng_is_adc_s2 = (eng_index_s2 == ADC_STREAM[3:0]);
  wire eng_ok_s2 = eng_is_adc_s2 ? eng_per_adc_ok : eng_per_meas_ok;
  wire eng_full_s2 = eng_is_adc_s2 ? eng_per_adc_full : eng_per_meas_full;
  wire [5:0] eng_n_s2 = eng_is_adc_s2 ? eng_per_adc_n : eng_per_meas_n;
  wire [SUM_W-1:0] eng_sum_cur = eng_sum[eng_index_s2];
  wire [SUM_W-1:0] eng_sum_next = eng_per_restart ? {SUM_W{1'b0}} :
      !eng_ok_s2 ? eng_sum_cur :
      eng_sum_cur + {6'd0, eng_power_s2} - (eng_full_s2 ? {6'd0, eng_old_s2} : {SUM_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k <= ADC_STREAM; k = k + 1) begin
        eng_sum[k] <= {SUM_W{1'b0}};
      end
      eng_log_valid_s3 <= 1'b0;
      eng_log_x_s3 <= {LOSS_X_W{1'b0}};
      eng_log_off_s3 <= 21'd0;
      eng_log_tag_s3 <= 6'd0;
    end else begin
      eng_log_valid_s3 <= eng_valid_s2 || eng_loss_go_s3;
      if (eng_valid_s2) begin
        eng_sum[eng_index_s2] <= eng_sum_next;
        eng_log_x_s3 <= {{(LOSS_X_W - SUM_W) {1'b0}}, eng_sum_next};
        eng_log_off_s3 <= (eng_is_adc_s2 ? OFF_ADC : OFF_LEG) + {4'd0, pwr_tab_count(eng_n_s2)};
        eng_log_tag_s3 <= {eng_n_s2 == cfg_win, eng_n_s2 != 6'd0, eng_index_s2};
      end else if (eng_loss_go_s3) begin
        eng_log_x_s3   <= eng_loss_x;
        eng_log_off_s3 <= eng_loss_off;
        eng_log_tag_s3 <= {1'b0, eng_per_meas_n != 6'd0, LOSS_STREAM[3:0]};
      end
    end
  end

  // LOSS: COMPLEX SUM OF THE PRIMARY
  // A sample is negated when the alternating sign is on and its ring pointer is odd, so the sign
  // of the oldest sample follows from its pointer and the window length.
  wire [15:0] eng_prim_i = eng_cap_i[cfg_primary];
  wire [15:0] eng_prim_q = eng_cap_q[cfg_primary];
  wire eng_loss_new_neg = cfg_alternate && short_ptr[0];
  wire eng_loss_old_neg = cfg_alternate && (short_ptr[0] ^ cfg_win[0]);
  reg [LOSS_Y_W-1:0] eng_loss_y_i;
  reg [LOSS_Y_W-1:0] eng_loss_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_loss_y_i <= {LOSS_Y_W{1'b0}};
      eng_loss_y_q <= {LOSS_Y_W{1'b0}};
    end else if (eng_meas_valid_d) begin
      if (eng_per_restart) begin
        eng_loss_y_i <= {LOSS_Y_W{1'b0}};
        eng_loss_y_q <= {LOSS_Y_W{1'b0}};
      end else if (eng_per_meas_ok) begin
        eng_loss_y_i <= loss_rail(
            eng_loss_y_i,
            eng_prim_i,
            eng_loss_new_neg,
            eng_short_rd_data[31:16],
            eng_loss_old_neg,
            eng_per_meas_full
        );
        eng_loss_y_q <= loss_rail(
            eng_loss_y_q,
            eng_prim_q,
            eng_loss_new_neg,
            eng_short_rd_data[15:0],
            eng_loss_old_neg,
            eng_per_meas_full
        );
      end
    end
  end

  // Each sign is applied as an inversion and a carry, so the update is a single add of four terms.
  function automatic [LOSS_Y_W-1:0] loss_rail;
    input [LOSS_Y_W-1:0] sum;
    input [15:0] new_x;
    input new_neg;
    input [15:0] old_x;
    input old_neg;
    input old_take;
    reg [LOSS_Y_W-1:0] new_term;
    reg [LOSS_Y_W-1:0] old_term;
    reg [1:0] carry;
    begin
      new_term = {{(LOSS_Y_W - 16) {new_x[15]}}, new_x} ^ {LOSS_Y_W{new_neg}};
      old_term = old_take ? {{(LOSS_Y_W - 16) {old_x[15]}}, old_x} ^ {LOSS_Y_W{!old_neg}} :
          {LOSS_Y_W{1'b0}};
      carry = {1'b0, new_neg} + {1'b0, old_take && !old_neg};
      loss_rail = sum + new_term + old_term + {{(LOSS_Y_W - 2) {1'b0}}, carry};
    end
  endfunction

  // LOSS: SQUARE OF THE SUM
  // One 21 x 11 multiplier takes each rail r over two cycles as r x r[9:0] and r x r[20:10],
  // real rail in m + 2 and m + 3, imaginary rail in m + 4 and m + 5, and the four products are
  // summed in m + 3 to m + 6. The magnitude and the difference below are kept modulo 2^41, which
  // holds X exactly because X is below 2^41.
  reg [4:0] eng_loss_step;  // m + 2 to m + 6
  reg signed [31:0] eng_loss_mul_s;
  reg [LOSS_X_W-1:0] eng_loss_mag;

  wire eng_loss_on_re = eng_loss_step[0] || eng_loss_step[1];
  wire eng_loss_on_low = eng_loss_step[0] || eng_loss_step[2];
  wire signed [LOSS_Y_W-1:0] eng_loss_mul_a = eng_loss_on_re ? eng_loss_y_i : eng_loss_y_q;
  wire signed [10:0] eng_loss_mul_b = eng_loss_on_low ? {1'b0, eng_loss_mul_a[9:0]} :
      eng_loss_mul_a[20:10];
  wire signed [31:0] eng_loss_mul = eng_loss_mul_a * eng_loss_mul_b;
  wire [LOSS_X_W-1:0] eng_loss_part = {{(LOSS_X_W - 32) {eng_loss_mul_s[31]}}, eng_loss_mul_s};
  wire eng_loss_part_high = eng_loss_step[2] || eng_loss_step[4];
  wire [LOSS_X_W-1:0] eng_loss_addend = eng_loss_part_high ?
      {eng_loss_part[LOSS_X_W-11:0], 10'd0} : eng_loss_part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_loss_step  <= 5'd0;
      eng_loss_mul_s <= 32'sd0;
      eng_loss_mag   <= {LOSS_X_W{1'b0}};
    end else begin
      eng_loss_step <= {eng_loss_step[3:0], eng_meas_valid_d};
      if (|eng_loss_step[3:0]) begin
        eng_loss_mul_s <= eng_loss_mul;
      end
      if (eng_loss_step[1]) begin
        eng_loss_mag <= eng_loss_addend;
      end else if (|eng_loss_step[4:2]) begin
        eng_loss_mag <= eng_loss_mag + eng_loss_addend;
      end
    end
  end

  // The loss stream takes the ring in the free slots around the legs: its oldest sample is read
  // in the meas_valid cycle and the new primary sample is written in the cycle after.
  wire [4:0] eng_loss_old_ptr = short_ptr + 5'd1 - cfg_win[4:0];
  wire eng_ring_wr = eng_valid_s2 || eng_meas_valid_d;
  wire [8:0] eng_ring_wr_addr = eng_valid_s2 ? {eng_index_s2, short_ptr} :
      {LOSS_STREAM[3:0], short_ptr};
  wire [31:0] eng_ring_wr_data = eng_valid_s2 ? eng_power_s2 : {eng_prim_i, eng_prim_q};
  wire eng_ring_rd = seq_valid || meas_valid;
  wire [8:0] eng_ring_rd_addr = seq_valid ? {seq_index, eng_old_ptr} :
      {LOSS_STREAM[3:0], eng_loss_old_ptr};

  gdf_ram_1r1w #(
      .DEPTH (512),
      .WIDTH (32),
      .ADDR_W(9)
  ) u_short_ring (
      .clk    (clk),
      .wr_en  (eng_ring_wr),
      .wr_addr(eng_ring_wr_addr),
      .wr_data(eng_ring_wr_data),
      .rd_en  (eng_ring_rd),
      .rd_addr(eng_ring_rd_addr),
      .rd_data(eng_short_rd_data)
  );

  gdf_pwr_log #(
      .IN_W (LOSS_X_W),
      .TAG_W(6)
  ) u_short_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_log_valid_s3),
      .in_x     (eng_log_x_s3),
      .in_off   (eng_log_off_s3),
      .in_tag   (eng_log_tag_s3),
      .out_valid(short_valid),
      .out_db   (short_db),
      .out_zero (short_zero),
      .out_tag  ({short_full, short_fill, short_index})
  );

  // S2: ANTENNA REFERENCE
  // A block closed before a long restart still runs to its output (lpass), but only a block
  // with no restart since its close (lvalid) may write the history.
  wire eng_long_s2 = eng_valid_s2 && !eng_is_adc_s2 && long_close;
  reg eng_lpass_s3;
  reg eng_lvalid_s3;
  reg [2:0] eng_lindex_s3;
  reg [48:0] eng_prod_s3;

  // No block is scaled in the ADC stream's slot (m + 11 to the next update), so there the
  // multiplier takes n x S_p[36:4] for the loss power.
  wire [32:0] eng_mul_a = eng_is_adc_s2 ? eng_loss_sum[36:4] : eng_block_s2;
  wire [15:0] eng_mul_b = eng_is_adc_s2 ? {10'd0, eng_per_meas_n} : eng_per_gain_mant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_lpass_s3  <= 1'b0;
      eng_lvalid_s3 <= 1'b0;
      eng_lindex_s3 <= 3'd0;
      eng_prod_s3   <= 49'd0;
    end else begin
      eng_lpass_s3  <= eng_long_s2;
      eng_lvalid_s3 <= eng_long_s2 && eng_block_live && !long_restart;
      eng_lindex_s3 <= eng_index_s2[2:0];
      eng_prod_s3   <= eng_mul_a * eng_mul_b;
    end
  end

  // S3: LEADING ONE OF THE PRODUCT
  reg [5:0] eng_prod_lead;
  always @(*) begin
    eng_prod_lead = 6'd0;
    for (k = 0; k < 49; k = k + 1) begin
      if (eng_prod_s3[k]) begin
        eng_prod_lead = k[5:0];
      end
    end
  end

  reg eng_lpass_s4;
  reg eng_lvalid_s4;
  reg [2:0] eng_lindex_s4;
  reg [48:0] eng_prod_s4;
  reg [5:0] eng_prod_exp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_lpass_s4 <= 1'b0;
      eng_lvalid_s4 <= 1'b0;
      eng_lindex_s4 <= 3'd0;
      eng_prod_s4 <= 49'd0;
      eng_prod_exp_s4 <= 6'd0;
    end else begin
      eng_lpass_s4 <= eng_lpass_s3;
      eng_lvalid_s4 <= eng_lvalid_s3 && !long_restart;
      eng_lindex_s4 <= eng_lindex_s3;
      eng_prod_s4 <= eng_prod_s3;
      eng_prod_exp_s4 <= (eng_prod_lead > 6'd15) ? eng_prod_lead - 6'd15 : 6'd0;
    end
  end

  // S4: MANTISSA
  /* verilator lint_off UNUSEDSIGNAL */
  // The product is at most 49 bits, so only the low 16 bits survive the shift.
  wire [48:0] eng_prod_shift = eng_prod_s4 >> eng_prod_exp_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [8:0] eng_word_shift = $signed(
      {3'd0, eng_prod_exp_s4}
  ) + 9'sd7 - $signed(
      {2'd0, eng_per_gain_exp}
  );

  reg eng_lpass_s5;
  reg [2:0] eng_lindex_s5;
  reg [15:0] eng_mant_s5;
  reg signed [8:0] eng_shift_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_lpass_s5  <= 1'b0;
      eng_lindex_s5 <= 3'd0;
      eng_mant_s5   <= 16'd0;
      eng_shift_s5  <= 9'sd0;
    end else begin
      eng_lpass_s5  <= eng_lpass_s4;
      eng_lindex_s5 <= eng_lindex_s4;
      eng_mant_s5   <= eng_prod_shift[15:0];
      eng_shift_s5  <= eng_word_shift;
    end
  end

  // S5: DENORMAL AND RING READ
  wire [8:0] eng_neg_shift = 9'd0 - eng_shift_s5;
  wire [15:0] eng_mant_den = (eng_neg_shift > 9'd15) ? 16'd0 : eng_mant_s5 >> eng_neg_shift[3:0];
  wire [5:0] eng_long_old_ptr = long_ptr - cfg_ring;
  wire [21:0] eng_long_rd_data;

  reg eng_lpass_s6;
  reg [2:0] eng_lindex_s6;
  reg [21:0] eng_word_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_lpass_s6  <= 1'b0;
      eng_lindex_s6 <= 3'd0;
      eng_word_s6   <= 22'd0;
    end else begin
      eng_lpass_s6  <= eng_lpass_s5;
      eng_lindex_s6 <= eng_lindex_s5;
      if (eng_shift_s5 < 9'sd0) begin
        eng_word_s6 <= {eng_mant_den, 6'd0};
      end else begin
        eng_word_s6 <= {eng_mant_s5, eng_shift_s5[5:0]};
      end
    end
  end

  // S6: DROP AND RING WRITE
  // A dropped block keeps its ring slot as a zero word that is not counted, so the window still
  // spans exactly R blocks of time.
  reg eng_lpass_s7;
  reg [2:0] eng_lindex_s7;
  reg [LSUM_W-1:0] eng_new_s7;
  reg [LSUM_W-1:0] eng_old_s7;
  reg eng_new_live_s7;
  reg eng_old_live_s7;

  wire [21:0] eng_stored = eng_per_taint ? DROP_WORD : eng_word_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_lpass_s7 <= 1'b0;
      eng_lindex_s7 <= 3'd0;
      eng_new_s7 <= {LSUM_W{1'b0}};
      eng_old_s7 <= {LSUM_W{1'b0}};
      eng_new_live_s7 <= 1'b0;
      eng_old_live_s7 <= 1'b0;
    end else begin
      eng_lpass_s7 <= eng_lpass_s6;
      eng_lindex_s7 <= eng_lindex_s6;
      eng_new_s7 <= {{(LSUM_W - 16) {1'b0}}, eng_stored[21:6]} << eng_stored[5:0];
      eng_old_s7 <= {{(LSUM_W - 16) {1'b0}}, eng_long_rd_data[21:6]} << eng_long_rd_data[5:0];
      eng_new_live_s7 <= !eng_per_taint;
      eng_old_live_s7 <= eng_long_rd_data != DROP_WORD;
    end
  end

  gdf_ram_1r1w #(
      .DEPTH (512),
      .WIDTH (22),
      .ADDR_W(9)
  ) u_long_ring (
      .clk    (clk),
      .wr_en  (eng_lpass_s6),
      .wr_addr({eng_lindex_s6, long_ptr}),
      .wr_data(eng_stored),
      .rd_en  (eng_lpass_s5),
      .rd_addr({eng_lindex_s5, eng_long_old_ptr}),
      .rd_data(eng_long_rd_data)
  );

  // S7: LONG WINDOW SUM AND COUNT
  reg [LSUM_W-1:0] eng_lsum[0:GDF_LEGS-1];
  reg [5:0] eng_lcount;  // blocks counted in the ring, the same for every leg
  reg eng_llog_valid_s8;
  reg [LSUM_W-1:0] eng_llog_x_s8;
  reg [20:0] eng_llog_off_s8;
  reg [3:0] eng_llog_tag_s8;

  wire eng_ring_full = (long_count == cfg_ring);
  wire [LSUM_W-1:0] eng_lsum_base = (long_count == 6'd0) ? {LSUM_W{1'b0}} : eng_lsum[eng_lindex_s7];
  wire [LSUM_W-1:0] eng_lsum_next = eng_lsum_base + eng_new_s7 -
      (eng_ring_full ? eng_old_s7 : {LSUM_W{1'b0}});

  // Leg 0 counts the block and the other legs of the same block reuse its count.
  wire [5:0] eng_lcount_base = (long_count == 6'd0) ? 6'd0 : eng_lcount;
  wire [5:0] eng_lcount_block = eng_lcount_base + {5'd0, eng_new_live_s7} -
      {5'd0, eng_ring_full && eng_old_live_s7};
  wire [5:0] eng_lcount_leg = (eng_lindex_s7 == 3'd0) ? eng_lcount_block : eng_lcount;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        eng_lsum[k] <= {LSUM_W{1'b0}};
      end
      eng_lcount <= 6'd0;
      eng_llog_valid_s8 <= 1'b0;
      eng_llog_x_s8 <= {LSUM_W{1'b0}};
      eng_llog_off_s8 <= 21'd0;
      eng_llog_tag_s8 <= 4'd0;
    end else begin
      eng_llog_valid_s8 <= eng_lpass_s7;
      if (eng_lpass_s7) begin
        eng_lsum[eng_lindex_s7] <= eng_lsum_next;
        eng_lcount <= eng_lcount_leg;
        eng_llog_x_s8 <= eng_lsum_next;
        eng_llog_off_s8 <= OFF_LONG + {4'd0, pwr_tab_count(eng_lcount_leg)};
        eng_llog_tag_s8 <= {eng_lcount_leg == 6'd0, eng_lindex_s7};
      end
    end
  end

  gdf_pwr_log #(
      .IN_W (LSUM_W),
      .TAG_W(4)
  ) u_long_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_llog_valid_s8),
      .in_x     (eng_llog_x_s8),
      .in_off   (eng_llog_off_s8),
      .in_tag   (eng_llog_tag_s8),
      .out_valid(long_valid),
      .out_db   (long_db),
      .out_zero (long_zero),
      .out_tag  ({long_empty, long_index})
  );

  // LOSS: WINDOW POWER
  // S_p is taken in the primary's S2 slot. In m + 11 the long multiplier forms n x S_p[36:4] and
  // a small one n x S_p[3:0], and X enters the short converter in m + 12.
  reg [8:0] eng_loss_low_s3;

  wire eng_loss_full = (eng_per_meas_n == cfg_win);
  wire [16:0] eng_loss_tn = pwr_tab_count(eng_per_meas_n);
  wire [LOSS_X_W-1:0] eng_loss_diff = {eng_prod_s3[LOSS_X_W-5:0], 4'd0} +
      {{(LOSS_X_W - 9) {1'b0}}, eng_loss_low_s3} - eng_loss_mag;

  assign eng_loss_x = eng_loss_full ? eng_loss_diff : {4'd0, eng_loss_sum};
  assign eng_loss_off = OFF_LEG + (eng_loss_full ? {3'd0, eng_loss_tn, 1'b0} : {4'd0, eng_loss_tn});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_loss_sum <= 37'd0;
      eng_loss_low_s3 <= 9'd0;
      eng_loss_go_s3 <= 1'b0;
    end else begin
      eng_loss_go_s3 <= eng_valid_s2 && eng_is_adc_s2;
      if (eng_valid_s2 && (eng_index_s2 == {1'b0, cfg_primary})) begin
        eng_loss_sum <= eng_sum_next[36:0];
      end
      eng_loss_low_s3 <= eng_per_meas_n * eng_loss_sum[3:0];
    end
  end

  // HISTORY GROUP SUMS
  wire [36:0] eng_block_ext = {4'd0, eng_block_s2};
  wire eng_in20 = (eng_index_s2[2:0] == cfg_primary);
  wire eng_in40 = (eng_index_s2[2:1] == cfg_primary[2:1]);
  wire eng_in80 = (eng_index_s2[2] == cfg_primary[2]);
  wire eng_group_first = (eng_index_s2 == 4'd0);
  reg [36:0] eng_group[0:3];
  reg eng_group_done;
  reg eng_hist_norm;
  reg [36:0] eng_hist_val[0:3];
  reg [4:0] eng_hist_exp[0:3];
  reg [4:0] eng_group_lead[0:3];
  integer group;

  always @(*) begin
    for (group = 0; group < 4; group = group + 1) begin
      eng_group_lead[group] = 5'd0;
      for (k = 16; k < 37; k = k + 1) begin
        if (eng_group[group][k]) begin
          eng_group_lead[group] = k[4:0] - 5'd15;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (group = 0; group < 4; group = group + 1) begin
        eng_group[group] <= 37'd0;
        eng_hist_val[group] <= 37'd0;
        eng_hist_exp[group] <= 5'd0;
      end
      eng_group_done <= 1'b0;
      eng_hist_norm <= 1'b0;
      hist_wr <= 1'b0;
      hist_word <= 84'd0;
    end else begin
      eng_group_done <= eng_long_s2 && (eng_index_s2 == 4'd7);
      if (eng_long_s2) begin
        eng_group[0] <= (eng_group_first ? 37'd0 : eng_group[0]) +
            (eng_in20 ? eng_block_ext : 37'd0);
        eng_group[1] <= (eng_group_first ? 37'd0 : eng_group[1]) +
            (eng_in40 ? eng_block_ext : 37'd0);
        eng_group[2] <= (eng_group_first ? 37'd0 : eng_group[2]) +
            (eng_in80 ? eng_block_ext : 37'd0);
        eng_group[3] <= (eng_group_first ? 37'd0 : eng_group[3]) + eng_block_ext;
      end
      eng_hist_norm <= eng_group_done;
      if (eng_group_done) begin
        for (group = 0; group < 4; group = group + 1) begin
          eng_hist_val[group] <= eng_group[group];
          eng_hist_exp[group] <= eng_group_lead[group];
        end
      end
      // The group sums leave with leg 7, whose live flag is in s4 in this cycle.
      hist_wr <= eng_hist_norm && eng_lvalid_s4 && !long_restart;
      if (eng_hist_norm) begin
        for (group = 0; group < 4; group = group + 1) begin
          hist_word[21*group+:21] <= {
            hist_mant(eng_hist_val[group], eng_hist_exp[group]), eng_hist_exp[group]
          };
        end
      end
    end
  end

  // A normalized group sum has its leading one at bit 15 or below.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [15:0] hist_mant;
    input [36:0] value;
    input [4:0] shift;
    reg [36:0] shifted;
    begin
      shifted   = value >> shift;
      hist_mant = shifted[15:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
