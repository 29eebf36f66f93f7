// Per-chain engine of the DSSS detector: referred samples, Barker matched filter and lag product magnitude.
module gdf_dss_chain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire [11:0] stage,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    input  wire [ 7:0] rho,
    input  wire        settling,
    output reg  [35:0] mag,
    output reg         mag_ok
);

  // The shared includes hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SETTLE MASK
  // Same clusters and sample gain as the OFDM detector.
  reg [DET_SPAN_W-1:0] dss_lead_cnt;
  reg [DET_SPAN_W-1:0] dss_tail_cnt;
  reg [3:0] dss_flush_age;  // cycles since the last flush, saturating
  reg dss_fresh;
  reg [GDF_RHO_W-1:0] dss_rho_prev;
  reg [GDF_RHO_W-1:0] dss_rho_old;
  wire dss_event = settling | (rho != dss_rho_prev);
  wire dss_start = dss_event & (dss_tail_cnt == 0);
  wire dss_flush_near = dss_flush_age != DET_FRESH[3:0];
  wire dss_fresh_set = (dss_start & (flush | dss_flush_near)) | (flush & (dss_lead_cnt != 0));
  wire dss_taint = ((dss_tail_cnt != 0) & (dss_lead_cnt == 0)) | dss_fresh | (dss_start & dss_flush_near);
  wire [GDF_RHO_W-1:0] dss_rho_sample = dss_start ? dss_rho_prev :
      (dss_lead_cnt != 0) ? dss_rho_old : rho;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_lead_cnt  <= {DET_SPAN_W{1'b0}};
      dss_tail_cnt  <= {DET_SPAN_W{1'b0}};
      dss_flush_age <= DET_FRESH[3:0];
      dss_fresh     <= 1'b0;
      dss_rho_prev  <= {GDF_RHO_W{1'b0}};
      dss_rho_old   <= {GDF_RHO_W{1'b0}};
    end else begin
      dss_rho_prev <= rho;

      if (dss_event) begin
        dss_tail_cnt <= DET_TAIL[DET_SPAN_W-1:0];
      end else if (dss_tail_cnt != 0) begin
        dss_tail_cnt <= dss_tail_cnt - 1'b1;
      end

      if (dss_start) begin
        dss_lead_cnt <= DET_LEAD[DET_SPAN_W-1:0] - 1'b1;
        dss_rho_old  <= dss_rho_prev;
      end else if (dss_lead_cnt != 0) begin
        dss_lead_cnt <= dss_lead_cnt - 1'b1;
      end

      if (flush) begin
        dss_flush_age <= 4'd1;
      end else if (dss_flush_near) begin
        dss_flush_age <= dss_flush_age + 1'b1;
      end

      if (dss_fresh_set) begin
        dss_fresh <= 1'b1;
      end else if (dss_lead_cnt == 0) begin
        dss_fresh <= 1'b0;
      end
    end
  end

  // CLEAN RUN AND GAIN REFERENCE (cycle 0)
  reg [DET_RUN_W-1:0] dss_run;
  reg dss_armed;
  reg [GDF_RHO_W-1:0] dss_ref;
  wire [DET_RUN_W-1:0] dss_run_next = dss_taint ? {DET_RUN_W{1'b0}} :
      (dss_run == DET_RUN_MAX) ? DET_RUN_MAX : dss_run + 1'b1;
  wire [GDF_RHO_W-1:0] dss_ref_eff = (dss_armed & !dss_taint) ? dss_rho_sample : dss_ref;
  wire signed [GDF_RHO_W:0] dss_diff = $signed(
      {1'b0, dss_ref_eff}
  ) - $signed(
      {1'b0, dss_rho_sample}
  );
  wire signed [GDF_RHO_W:0] dss_u_wide = dss_diff + 9'sd48;
  wire [6:0] dss_u = (dss_u_wide < 9'sd0) ? 7'd0 : (dss_u_wide > 9'sd95) ? 7'd95 : dss_u_wide[6:0];
  reg dss_ok_s0;
  reg [15:0] dss_x_i_s0;
  reg [15:0] dss_x_q_s0;
  reg [6:0] dss_u_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_run    <= {DET_RUN_W{1'b0}};
      dss_armed  <= 1'b1;
      dss_ref    <= {GDF_RHO_W{1'b0}};
      dss_ok_s0  <= 1'b0;
      dss_x_i_s0 <= 16'd0;
      dss_x_q_s0 <= 16'd0;
      dss_u_s0   <= 7'd0;
    end else if (flush) begin
      dss_run   <= {DET_RUN_W{1'b0}};
      dss_armed <= 1'b1;
      dss_ref   <= {GDF_RHO_W{1'b0}};
      dss_ok_s0 <= 1'b0;
    end else if (stage[0]) begin
      dss_run <= dss_run_next;
      if (dss_armed & !dss_taint) begin
        dss_armed <= 1'b0;
        dss_ref   <= dss_rho_sample;
      end
      dss_ok_s0  <= dss_run_next >= DSS_VALID_FROM[DET_RUN_W-1:0];
      dss_x_i_s0 <= in_i;
      dss_x_q_s0 <= in_q;
      dss_u_s0   <= dss_u;
    end
  end

  // GAIN MANTISSA (cycle 1)
  // Multiply by 171/1024 is floor(u/6) for u up to 95, the low product bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] dss_u171 = dss_u_s0 * 8'd171;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 3:0] dss_q = dss_u171[13:10];
  wire [ 2:0] dss_r = dss_u_s0[2:0] - ({dss_q[1:0], 1'b0} + {dss_q[0], 2'b00});
  reg  [15:0] dss_mant_s1;
  reg  [ 4:0] dss_shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_mant_s1  <= 16'd4096;
      dss_shift_s1 <= 5'd12;
    end else if (stage[1]) begin
      case (dss_r)
        3'd0:    dss_mant_s1 <= 16'd4096;
        3'd1:    dss_mant_s1 <= 16'd4596;
        3'd2:    dss_mant_s1 <= 16'd5157;
        3'd3:    dss_mant_s1 <= 16'd5786;
        3'd4:    dss_mant_s1 <= 16'd6492;
        default: dss_mant_s1 <= 16'd7284;
      endcase
      dss_shift_s1 <= 5'd20 - {1'b0, dss_q};
    end
  end

  // MULTIPLIER
  // One real product a cycle: the gain scaling in cycles 2 and 3, the lag product in cycles 5 to 8.
  reg [DSS_YT_W-1:0] dss_yt_i;
  reg [DSS_YT_W-1:0] dss_yt_q;
  reg [DSS_YT_W-1:0] dss_yl_i[0:DSS_LAG-1];
  reg [DSS_YT_W-1:0] dss_yl_q[0:DSS_LAG-1];
  reg [DSS_YT_W-1:0] dss_mul_a;
  reg [DSS_YT_W-1:0] dss_mul_b;
  wire dss_mul_go = stage[2] | stage[3] | stage[5] | stage[6] | stage[7] | stage[8];

  always @* begin
    dss_mul_a = {{(DSS_YT_W - 16) {dss_x_i_s0[15]}}, dss_x_i_s0};
    dss_mul_b = {{(DSS_YT_W - 16) {1'b0}}, dss_mant_s1};
    if (stage[3]) begin
      dss_mul_a = {{(DSS_YT_W - 16) {dss_x_q_s0[15]}}, dss_x_q_s0};
    end else if (stage[5]) begin
      dss_mul_a = dss_yt_i;
      dss_mul_b = dss_yl_i[DSS_LAG-1];
    end else if (stage[6]) begin
      dss_mul_a = dss_yt_q;
      dss_mul_b = dss_yl_q[DSS_LAG-1];
    end else if (stage[7]) begin
      dss_mul_a = dss_yt_q;
      dss_mul_b = dss_yl_i[DSS_LAG-1];
    end else if (stage[8]) begin
      dss_mul_a = dss_yt_i;
      dss_mul_b = dss_yl_q[DSS_LAG-1];
    end
  end

  wire signed [2*DSS_YT_W-1:0] dss_prod_full = $signed(dss_mul_a) * $signed(dss_mul_b);
  reg         [2*DSS_YT_W-1:0] dss_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_prod <= {(2 * DSS_YT_W) {1'b0}};
    end else if (dss_mul_go) begin
      dss_prod <= $unsigned(dss_prod_full);
    end
  end

  // REFERRED SAMPLE LINE (cycles 3 and 4)
  function automatic [15:0] dss_scale;
    input [2*DSS_YT_W-1:0] product;
    input [4:0] shift;
    reg [2*DSS_YT_W:0] rounded;
    reg signed [2*DSS_YT_W:0] shifted;
    begin
      rounded = {product[2*DSS_YT_W-1], product} + ({{(2 * DSS_YT_W) {1'b0}}, 1'b1} << (shift - 5'd1));
      shifted = $signed(rounded) >>> shift;
      if (shifted > 37'sd32767) begin
        dss_scale = 16'h7fff;
      end else if (shifted < -37'sd32768) begin
        dss_scale = 16'h8000;
      end else begin
        dss_scale = shifted[15:0];
      end
    end
  endfunction

  reg [15:0] dss_x_i[0:DSS_TAPS-1];
  reg [15:0] dss_x_q[0:DSS_TAPS-1];
  reg [15:0] dss_s_i;  // referred I, one cycle ahead of Q
  reg dss_ok_s3;
  wire [15:0] dss_scaled = dss_scale(dss_prod, dss_shift_s1);
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_s_i   <= 16'd0;
      dss_ok_s3 <= 1'b0;
    end else if (stage[3]) begin
      dss_s_i   <= dss_scaled;
      dss_ok_s3 <= dss_ok_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= 16'd0;
        dss_x_q[k] <= 16'd0;
      end
    end else if (stage[4]) begin
      dss_x_i[0] <= dss_s_i;
      dss_x_q[0] <= dss_scaled;
      for (k = 1; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= dss_x_i[k-1];
        dss_x_q[k] <= dss_x_q[k-1];
      end
    end
  end

  // BARKER FILTER (cycles 4 to 11)
  // The filter is updated in place. After a line shift the accumulator holds the taps 0 to 18 of
  // the new sample's window, and the new sample at tap 19 completes y (I in cycle 4, Q in cycle 5).
  // Steps 2 to 7 then add the difference to the next window, that is the old sample at tap 0 and
  // the samples where the tap sign changes (taps 1/2, 3/4, 6/7, 8/9 and 14/15), each twice.
  // The step counter is started by the line shift and ignores flush, so every shift is followed by
  // its full update and the accumulator never drifts from the line.
  localparam [DSS_Y_W-1:0] DSS_Y_ZERO = {DSS_Y_W{1'b0}};

  reg [        2:0] dss_step;
  reg [DSS_Y_W-1:0] dss_acc_i;
  reg [DSS_Y_W-1:0] dss_acc_q;
  reg [       15:0] dss_term_i;
  reg [       15:0] dss_term_q;
  reg               dss_term_add;
  reg               dss_term_double;

  always @* begin
    dss_term_i      = dss_x_i[0];
    dss_term_q      = dss_x_q[0];
    dss_term_add    = DSS_BARKER20[DSS_TAPS-1];
    dss_term_double = 1'b0;
    case (dss_step)
      3'd2: begin
        dss_term_i   = dss_x_i[DSS_TAPS-1];
        dss_term_q   = dss_x_q[DSS_TAPS-1];
        dss_term_add = !DSS_BARKER20[0];
      end
      3'd3: begin
        dss_term_i      = dss_x_i[17];
        dss_term_q      = dss_x_q[17];
        dss_term_add    = DSS_BARKER20[1];
        dss_term_double = 1'b1;
      end
      3'd4: begin
        dss_term_i      = dss_x_i[15];
        dss_term_q      = dss_x_q[15];
        dss_term_add    = DSS_BARKER20[3];
        dss_term_double = 1'b1;
      end
      3'd5: begin
        dss_term_i      = dss_x_i[12];
        dss_term_q      = dss_x_q[12];
        dss_term_add    = DSS_BARKER20[6];
        dss_term_double = 1'b1;
      end
      3'd6: begin
        dss_term_i      = dss_x_i[10];
        dss_term_q      = dss_x_q[10];
        dss_term_add    = DSS_BARKER20[8];
        dss_term_double = 1'b1;
      end
      3'd7: begin
        dss_term_i      = dss_x_i[4];
        dss_term_q      = dss_x_q[4];
        dss_term_add    = DSS_BARKER20[14];
        dss_term_double = 1'b1;
      end
      default: ;
    endcase
  end

  // The new I is taken from its holding register, as the line takes it in the same cycle.
  wire [DSS_Y_W-1:0] dss_new_i = {{(DSS_Y_W - 16) {dss_s_i[15]}}, dss_s_i};
  wire [DSS_Y_W-1:0] dss_ext_i = dss_term_double ? {{(DSS_Y_W - 17) {dss_term_i[15]}}, dss_term_i, 1'b0} :
      {{(DSS_Y_W - 16) {dss_term_i[15]}}, dss_term_i};
  wire [DSS_Y_W-1:0] dss_ext_q = dss_term_double ? {{(DSS_Y_W - 17) {dss_term_q[15]}}, dss_term_q, 1'b0} :
      {{(DSS_Y_W - 16) {dss_term_q[15]}}, dss_term_q};
  wire [DSS_Y_W-1:0] dss_tap19_i = DSS_BARKER20[DSS_TAPS-1] ? dss_acc_i + dss_new_i : dss_acc_i - dss_new_i;
  wire [DSS_Y_W-1:0] dss_step_i = dss_term_add ? dss_acc_i + dss_ext_i : dss_acc_i - dss_ext_i;
  wire [DSS_Y_W-1:0] dss_step_q = dss_term_add ? dss_acc_q + dss_ext_q : dss_acc_q - dss_ext_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_step  <= 3'd0;
      dss_acc_i <= DSS_Y_ZERO;
      dss_acc_q <= DSS_Y_ZERO;
      dss_yt_i  <= {DSS_YT_W{1'b0}};
      dss_yt_q  <= {DSS_YT_W{1'b0}};
    end else begin
      if (stage[4]) begin
        dss_step  <= 3'd1;
        dss_acc_i <= dss_tap19_i;
        dss_yt_i  <= dss_tap19_i[DSS_Y_W-1:DSS_YT_SHIFT];
      end else if (dss_step != 3'd0) begin
        dss_step <= dss_step + 1'b1;
        if (dss_step != 3'd1) begin
          dss_acc_i <= dss_step_i;
        end
      end
      if (dss_step == 3'd1) begin
        dss_yt_q <= dss_step_q[DSS_Y_W-1:DSS_YT_SHIFT];
      end
      if (dss_step != 3'd0) begin
        dss_acc_q <= dss_step_q;
      end
    end
  end

  // LAG LINE (cycle 8)
  // Written after the last lag product has read the entry of sample n - 20.
  reg dss_ok_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= {DSS_YT_W{1'b0}};
        dss_yl_q[k] <= {DSS_YT_W{1'b0}};
      end
    end else if (stage[8]) begin
      dss_yl_i[0] <= dss_yt_i;
      dss_yl_q[0] <= dss_yt_q;
      for (k = 1; k < DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= dss_yl_i[k-1];
        dss_yl_q[k] <= dss_yl_q[k-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_ok_s7 <= 1'b0;
    end else if (stage[7]) begin
      dss_ok_s7 <= dss_ok_s3;
    end
  end

  // LAG PRODUCT (cycles 6 to 9)
  wire [DSS_Z_W-1:0] dss_prod_wide = {dss_prod[2*DSS_YT_W-1], dss_prod};
  reg  [DSS_Z_W-1:0] dss_z_i;
  reg  [DSS_Z_W-1:0] dss_z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_z_i <= {DSS_Z_W{1'b0}};
      dss_z_q <= {DSS_Z_W{1'b0}};
    end else begin
      if (stage[6]) begin
        dss_z_i <= dss_prod_wide;
      end
      if (stage[7]) begin
        dss_z_i <= dss_z_i + dss_prod_wide;
      end
      if (stage[8]) begin
        dss_z_q <= dss_prod_wide;
      end
      if (stage[9]) begin
        dss_z_q <= dss_z_q - dss_prod_wide;
      end
    end
  end

  // MAGNITUDE (cycles 10 and 11)
  // Both parts are below 2^35 in size, so the absolute values fit 36 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DSS_Z_W-1:0] dss_abs_i_full = dss_z_i[DSS_Z_W-1] ? {DSS_Z_W{1'b0}} - dss_z_i : dss_z_i;
  wire [DSS_Z_W-1:0] dss_abs_q_full = dss_z_q[DSS_Z_W-1] ? {DSS_Z_W{1'b0}} - dss_z_q : dss_z_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [DSS_M_W-1:0] dss_abs_i;
  reg  [DSS_M_W-1:0] dss_abs_q;
  reg                dss_ok_s10;
  wire [DSS_M_W-1:0] dss_big = (dss_abs_i >= dss_abs_q) ? dss_abs_i : dss_abs_q;
  wire [DSS_M_W-1:0] dss_small = (dss_abs_i >= dss_abs_q) ? dss_abs_q : dss_abs_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_abs_i  <= {DSS_M_W{1'b0}};
      dss_abs_q  <= {DSS_M_W{1'b0}};
      dss_ok_s10 <= 1'b0;
      mag        <= {DSS_M_W{1'b0}};
      mag_ok     <= 1'b0;
    end else if (flush) begin
      dss_ok_s10 <= 1'b0;
      mag_ok    <= 1'b0;
    end else begin
      if (stage[10]) begin
        dss_abs_i  <= dss_abs_i_full[DSS_M_W-1:0];
        dss_abs_q  <= dss_abs_q_full[DSS_M_W-1:0];
        dss_ok_s10 <= dss_ok_s7;
      end
      if (stage[11]) begin
        mag    <= dss_big + (dss_small >> 1);
        mag_ok <= dss_ok_s10;
      end
    end
  end

endmodule
