// Per-chain engine of the DSSS detector: Barker matched filter and symbol-lag product magnitude.
module gdf_dss_chain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire [ 8:0] stage,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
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
  // Same clusters as the OFDM detector, with settling as the only event.
  reg [DET_SPAN_W-1:0] dss_lead_cnt;
  reg [DET_SPAN_W-1:0] dss_tail_cnt;
  reg [3:0] dss_flush_age;  // cycles since the last flush, saturating
  reg dss_fresh;
  wire dss_start = settling & (dss_tail_cnt == 0);
  wire dss_flush_near = dss_flush_age != DET_FRESH[3:0];
  wire dss_fresh_set = (dss_start & (flush | dss_flush_near)) | (flush & (dss_lead_cnt != 0));
  wire dss_taint = ((dss_tail_cnt != 0) & (dss_lead_cnt == 0)) | dss_fresh | (dss_start & dss_flush_near);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_lead_cnt  <= {DET_SPAN_W{1'b0}};
      dss_tail_cnt  <= {DET_SPAN_W{1'b0}};
      dss_flush_age <= DET_FRESH[3:0];
      dss_fresh     <= 1'b0;
    end else begin
      if (settling) begin
        dss_tail_cnt <= DET_TAIL[DET_SPAN_W-1:0];
      end else if (dss_tail_cnt != 0) begin
        dss_tail_cnt <= dss_tail_cnt - 1'b1;
      end

      if (dss_start) begin
        dss_lead_cnt <= DET_LEAD[DET_SPAN_W-1:0] - 1'b1;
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

  // CLEAN RUN (cycle 0)
  reg [DET_RUN_W-1:0] dss_run;
  wire [DET_RUN_W-1:0] dss_run_next = dss_taint ? {DET_RUN_W{1'b0}} :
      (dss_run == DET_RUN_MAX) ? DET_RUN_MAX : dss_run + 1'b1;
  reg dss_ok_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_run   <= {DET_RUN_W{1'b0}};
      dss_ok_s0 <= 1'b0;
    end else if (flush) begin
      dss_run   <= {DET_RUN_W{1'b0}};
      dss_ok_s0 <= 1'b0;
    end else if (stage[0]) begin
      dss_run   <= dss_run_next;
      dss_ok_s0 <= dss_run_next >= DSS_VALID_FROM[DET_RUN_W-1:0];
    end
  end

  // SAMPLE LINE
  reg [15:0] dss_x_i[0:DSS_TAPS-1];
  reg [15:0] dss_x_q[0:DSS_TAPS-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= 16'd0;
        dss_x_q[k] <= 16'd0;
      end
    end else if (stage[0]) begin
      dss_x_i[0] <= in_i;
      dss_x_q[0] <= in_q;
      for (k = 1; k < DSS_TAPS; k = k + 1) begin
        dss_x_i[k] <= dss_x_i[k-1];
        dss_x_q[k] <= dss_x_q[k-1];
      end
    end
  end

  // BARKER TREE (cycles 1 to 3)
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
        end else if (stage[1]) begin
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
      if (stage[2]) begin
        dss_part2_i[0] <= (dss_part4_i[0] + dss_part4_i[1]) + dss_part4_i[2];
        dss_part2_i[1] <= dss_part4_i[3] + dss_part4_i[4];
        dss_part2_q[0] <= (dss_part4_q[0] + dss_part4_q[1]) + dss_part4_q[2];
        dss_part2_q[1] <= dss_part4_q[3] + dss_part4_q[4];
      end
      if (stage[3]) begin
        dss_y_i <= dss_part2_i[0] + dss_part2_i[1];
        dss_y_q <= dss_part2_q[0] + dss_part2_q[1];
      end
    end
  end

  // LAG LINE (cycle 4)
  reg [DSS_YT_W-1:0] dss_yl_i  [0:DSS_LAG];
  reg [DSS_YT_W-1:0] dss_yl_q  [0:DSS_LAG];
  reg                dss_ok_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k <= DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= {DSS_YT_W{1'b0}};
        dss_yl_q[k] <= {DSS_YT_W{1'b0}};
      end
      dss_ok_s4 <= 1'b0;
    end else if (stage[4]) begin
      dss_yl_i[0] <= dss_y_i[DSS_Y_W-1:DSS_YT_SHIFT];
      dss_yl_q[0] <= dss_y_q[DSS_Y_W-1:DSS_YT_SHIFT];
      for (k = 1; k <= DSS_LAG; k = k + 1) begin
        dss_yl_i[k] <= dss_yl_i[k-1];
        dss_yl_q[k] <= dss_yl_q[k-1];
      end
      dss_ok_s4 <= dss_ok_s0;
    end
  end

  // LAG PRODUCT (cycles 5 and 6)
  wire signed [DSS_YT_W-1:0] dss_a = $signed(dss_yl_i[0]);
  wire signed [DSS_YT_W-1:0] dss_b = $signed(dss_yl_q[0]);
  wire signed [DSS_YT_W-1:0] dss_c = $signed(dss_yl_i[DSS_LAG]);
  wire signed [DSS_YT_W-1:0] dss_d = $signed(dss_yl_q[DSS_LAG]);
  wire signed [2*DSS_YT_W-1:0] dss_ac_full = dss_a * dss_c;
  wire signed [2*DSS_YT_W-1:0] dss_bd_full = dss_b * dss_d;
  wire signed [2*DSS_YT_W-1:0] dss_bc_full = dss_b * dss_c;
  wire signed [2*DSS_YT_W-1:0] dss_ad_full = dss_a * dss_d;
  reg [2*DSS_YT_W-1:0] dss_ac;
  reg [2*DSS_YT_W-1:0] dss_bd;
  reg [2*DSS_YT_W-1:0] dss_bc;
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
      if (stage[5]) begin
        dss_ac <= $unsigned(dss_ac_full);
        dss_bd <= $unsigned(dss_bd_full);
        dss_bc <= $unsigned(dss_bc_full);
        dss_ad <= $unsigned(dss_ad_full);
      end
      if (stage[6]) begin
        dss_z_i <= {dss_ac[2*DSS_YT_W-1], dss_ac} + {dss_bd[2*DSS_YT_W-1], dss_bd};
        dss_z_q <= {dss_bc[2*DSS_YT_W-1], dss_bc} - {dss_ad[2*DSS_YT_W-1], dss_ad};
      end
    end
  end

  // MAGNITUDE (cycles 7 and 8)
  // Both parts are below 2^35 in size, so the absolute values fit 36 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DSS_Z_W-1:0] dss_abs_i_full = dss_z_i[DSS_Z_W-1] ? {DSS_Z_W{1'b0}} - dss_z_i : dss_z_i;
  wire [DSS_Z_W-1:0] dss_abs_q_full = dss_z_q[DSS_Z_W-1] ? {DSS_Z_W{1'b0}} - dss_z_q : dss_z_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [DSS_M_W-1:0] dss_abs_i;
  reg  [DSS_M_W-1:0] dss_abs_q;
  reg                dss_ok_s7;
  wire [DSS_M_W-1:0] dss_big = (dss_abs_i >= dss_abs_q) ? dss_abs_i : dss_abs_q;
  wire [DSS_M_W-1:0] dss_small = (dss_abs_i >= dss_abs_q) ? dss_abs_q : dss_abs_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_abs_i <= {DSS_M_W{1'b0}};
      dss_abs_q <= {DSS_M_W{1'b0}};
      dss_ok_s7 <= 1'b0;
      mag       <= {DSS_M_W{1'b0}};
      mag_ok    <= 1'b0;
    end else if (flush) begin
      dss_ok_s7 <= 1'b0;
      mag_ok    <= 1'b0;
    end else begin
      if (stage[7]) begin
        dss_abs_i <= dss_abs_i_full[DSS_M_W-1:0];
        dss_abs_q <= dss_abs_q_full[DSS_M_W-1:0];
        dss_ok_s7 <= dss_ok_s4;
      end
      if (stage[8]) begin
        mag    <= dss_big + (dss_small >> 1);
        mag_ok <= dss_ok_s7;
      end
    end
  end

endmodule
