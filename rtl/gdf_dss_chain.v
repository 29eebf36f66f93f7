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
        dss_flush_age <= 4'd0;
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

  // REFERRED SAMPLE LINE (cycle 3)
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
  reg [2*DSS_YT_W-1:0] dss_ac;
  reg [2*DSS_YT_W-1:0] dss_bc;
  reg dss_ok_s3;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= 16'd0;
        dss_x_q[k] <= 16'd0;
      end
      dss_ok_s3 <= 1'b0;
    end else if (stage[3]) begin
      dss_x_i[0] <= dss_scale(dss_ac, dss_shift_s1);
      dss_x_q[0] <= dss_scale(dss_bc, dss_shift_s1);
      for (k = 1; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= dss_x_i[k-1];
        dss_x_q[k] <= dss_x_q[k-1];
      end
      dss_ok_s3 <= dss_ok_s0;
    end
  end

  // BARKER TREE (cycles 4 to 6)
  // Tap j weights x[n-19+j], which sits at line index 19 - j.
  wire [DSS_Y_W-1:0] dss_term_i[0:DSS_TAPS-1];
  wire [DSS_Y_W-1:0] dss_term_q[0:DSS_TAPS-1];
  reg [DSS_Y_W-1:0] dss_part4_i[0:4];
  reg [DSS_Y_W-1:0] dss_part4_q[0:4];
  reg [DSS_Y_W-1:0] dss_part2_i[0:1];
  reg [DSS_Y_W-1:0] dss_part2_q[0:1];
  // The low bits of the filter output are truncated before the lag line.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DSS_Y_W-1:0] dss_y_i;
  reg [DSS_Y_W-1:0] dss_y_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar t;
  generate
    for (t = 0; t < DSS_TAPS; t = t + 1) begin : g_tap
      wire [DSS_Y_W-1:0] ext_i = {
        {(DSS_Y_W - 16) {dss_x_i[DSS_TAPS-1-t][15]}}, dss_x_i[DSS_TAPS-1-t]
      };
      wire [DSS_Y_W-1:0] ext_q = {
        {(DSS_Y_W - 16) {dss_x_q[DSS_TAPS-1-t][15]}}, dss_x_q[DSS_TAPS-1-t]
      };
      assign dss_term_i[t] = DSS_BARKER20[t] ? ext_i : {DSS_Y_W{1'b0}} - ext_i;
      assign dss_term_q[t] = DSS_BARKER20[t] ? ext_q : {DSS_Y_W{1'b0}} - ext_q;
    end
    for (t = 0; t < 5; t = t + 1) begin : g_part4
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dss_part4_i[t] <= {DSS_Y_W{1'b0}};
          dss_part4_q[t] <= {DSS_Y_W{1'b0}};
        end else if (stage[4]) begin
          dss_part4_i[t] <= (dss_term_i[4*t] + dss_term_i[4*t+1]) + (dss_term_i[4*t+2] + dss_term_i[4*t+3]);
          dss_part4_q[t] <= (dss_term_q[4*t] + dss_term_q[4*t+1]) + (dss_term_q[4*t+2] + dss_term_q[4*t+3]);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_part2_i[0] <= {DSS_Y_W{1'b0}};
      dss_part2_i[1] <= {DSS_Y_W{1'b0}};
      dss_part2_q[0] <= {DSS_Y_W{1'b0}};
      dss_part2_q[1] <= {DSS_Y_W{1'b0}};
      dss_y_i        <= {DSS_Y_W{1'b0}};
      dss_y_q        <= {DSS_Y_W{1'b0}};
    end else begin
      if (stage[5]) begin
        dss_part2_i[0] <= (dss_part4_i[0] + dss_part4_i[1]) + dss_part4_i[2];
        dss_part2_i[1] <= dss_part4_i[3] + dss_part4_i[4];
        dss_part2_q[0] <= (dss_part4_q[0] + dss_part4_q[1]) + dss_part4_q[2];
        dss_part2_q[1] <= dss_part4_q[3] + dss_part4_q[4];
      end
      if (stage[6]) begin
        dss_y_i <= dss_part2_i[0] + dss_part2_i[1];
        dss_y_q <= dss_part2_q[0] + dss_part2_q[1];
      end
    end
  end

  // LAG LINE (cycle 7)
  reg [DSS_YT_W-1:0] dss_yl_i  [0:DSS_LAG];
  reg [DSS_YT_W-1:0] dss_yl_q  [0:DSS_LAG];
  reg                dss_ok_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k <= DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= {DSS_YT_W{1'b0}};
        dss_yl_q[k] <= {DSS_YT_W{1'b0}};
      end
      dss_ok_s7 <= 1'b0;
    end else if (stage[7]) begin
      dss_yl_i[0] <= dss_y_i[DSS_Y_W-1:DSS_YT_SHIFT];
      dss_yl_q[0] <= dss_y_q[DSS_Y_W-1:DSS_YT_SHIFT];
      for (k = 1; k <= DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= dss_yl_i[k-1];
        dss_yl_q[k] <= dss_yl_q[k-1];
      end
      dss_ok_s7 <= dss_ok_s3;
    end
  end

  // COMPLEX MULTIPLIER (cycles 2 and 8)
  // Shared by the gain scaling of the new sample and the lag product.
  reg [DSS_YT_W-1:0] dss_mul_a;
  reg [DSS_YT_W-1:0] dss_mul_b;
  reg [DSS_YT_W-1:0] dss_mul_c;
  reg [DSS_YT_W-1:0] dss_mul_d;

  always @* begin
    dss_mul_a = dss_yl_i[0];
    dss_mul_b = dss_yl_q[0];
    dss_mul_c = dss_yl_i[DSS_LAG];
    dss_mul_d = dss_yl_q[DSS_LAG];
    if (stage[2]) begin
      dss_mul_a = {{(DSS_YT_W - 16) {dss_x_i_s0[15]}}, dss_x_i_s0};
      dss_mul_b = {{(DSS_YT_W - 16) {dss_x_q_s0[15]}}, dss_x_q_s0};
      dss_mul_c = {{(DSS_YT_W - 16) {1'b0}}, dss_mant_s1};
      dss_mul_d = {DSS_YT_W{1'b0}};
    end
  end

  wire signed [DSS_YT_W-1:0] dss_a = $signed(dss_mul_a);
  wire signed [DSS_YT_W-1:0] dss_b = $signed(dss_mul_b);
  wire signed [DSS_YT_W-1:0] dss_c = $signed(dss_mul_c);
  wire signed [DSS_YT_W-1:0] dss_d = $signed(dss_mul_d);
  wire signed [2*DSS_YT_W-1:0] dss_ac_full = dss_a * dss_c;
  wire signed [2*DSS_YT_W-1:0] dss_bd_full = dss_b * dss_d;
  wire signed [2*DSS_YT_W-1:0] dss_bc_full = dss_b * dss_c;
  wire signed [2*DSS_YT_W-1:0] dss_ad_full = dss_a * dss_d;
  reg [2*DSS_YT_W-1:0] dss_bd;
  reg [2*DSS_YT_W-1:0] dss_ad;
  reg [DSS_Z_W-1:0] dss_z_i;
  reg [DSS_Z_W-1:0] dss_z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_ac  <= {(2 * DSS_YT_W) {1'b0}};
      dss_bd  <= {(2 * DSS_YT_W) {1'b0}};
      dss_bc  <= {(2 * DSS_YT_W) {1'b0}};
      dss_ad  <= {(2 * DSS_YT_W) {1'b0}};
      dss_z_i <= {DSS_Z_W{1'b0}};
      dss_z_q <= {DSS_Z_W{1'b0}};
    end else begin
      if (stage[2] | stage[8]) begin
        dss_ac <= $unsigned(dss_ac_full);
        dss_bd <= $unsigned(dss_bd_full);
        dss_bc <= $unsigned(dss_bc_full);
        dss_ad <= $unsigned(dss_ad_full);
      end
      if (stage[9]) begin
        dss_z_i <= {dss_ac[2*DSS_YT_W-1], dss_ac} + {dss_bd[2*DSS_YT_W-1], dss_bd};
        dss_z_q <= {dss_bc[2*DSS_YT_W-1], dss_bc} - {dss_ad[2*DSS_YT_W-1], dss_ad};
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
