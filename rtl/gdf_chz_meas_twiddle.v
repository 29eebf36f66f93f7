// Rounded twiddle multiply of the measurement DFT, one complex product a cycle.
module gdf_chz_meas_twiddle (
    input  wire               clk,
    input  wire               clear,
    input  wire        [ 3:0] index,  // twiddle exponent e
    input  wire signed [18:0] in_i,
    input  wire signed [18:0] in_q,
    output reg signed  [19:0] out_i,  // three cycles after the input
    output reg signed  [19:0] out_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_chz_meas_coef.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IN_W = 19;
  localparam integer TW_W = GDF_MEAS_TWIDDLE_W;
  localparam integer PROD_W = IN_W + TW_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer OUT_W = 20;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (GDF_MEAS_TWIDDLE_FRAC - 1);

  // TABLE
  wire signed [TW_W-1:0] tw_cos = GDF_MEAS_TWIDDLE_COS[TW_W*index+:TW_W];
  wire signed [TW_W-1:0] tw_sin = GDF_MEAS_TWIDDLE_SIN[TW_W*index+:TW_W];

  // INPUT REGISTER
  reg signed  [IN_W-1:0] tw_i_s1;
  reg signed  [IN_W-1:0] tw_q_s1;
  reg signed  [TW_W-1:0] tw_cos_s1;
  reg signed  [TW_W-1:0] tw_sin_s1;

  always @(posedge clk) begin
    if (clear) begin
      tw_i_s1   <= {IN_W{1'b0}};
      tw_q_s1   <= {IN_W{1'b0}};
      tw_cos_s1 <= {TW_W{1'b0}};
      tw_sin_s1 <= {TW_W{1'b0}};
    end else begin
      tw_i_s1   <= in_i;
      tw_q_s1   <= in_q;
      tw_cos_s1 <= tw_cos;
      tw_sin_s1 <= tw_sin;
    end
  end

  // PRODUCTS
  reg signed [PROD_W-1:0] tw_ic_s2;
  reg signed [PROD_W-1:0] tw_qs_s2;
  reg signed [PROD_W-1:0] tw_is_s2;
  reg signed [PROD_W-1:0] tw_qc_s2;

  always @(posedge clk) begin
    if (clear) begin
      tw_ic_s2 <= {PROD_W{1'b0}};
      tw_qs_s2 <= {PROD_W{1'b0}};
      tw_is_s2 <= {PROD_W{1'b0}};
      tw_qc_s2 <= {PROD_W{1'b0}};
    end else begin
      tw_ic_s2 <= tw_i_s1 * tw_cos_s1;
      tw_qs_s2 <= tw_q_s1 * tw_sin_s1;
      tw_is_s2 <= tw_i_s1 * tw_sin_s1;
      tw_qc_s2 <= tw_q_s1 * tw_cos_s1;
    end
  end

  // ROUND
  // A twiddle has unit magnitude, so the result keeps the 19-bit input range
  // plus one bit and the bits above are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] tw_sum_i = (tw_ic_s2 - tw_qs_s2) + ROUND;
  wire signed [SUM_W-1:0] tw_sum_q = (tw_is_s2 + tw_qc_s2) + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (clear) begin
      out_i <= {OUT_W{1'b0}};
      out_q <= {OUT_W{1'b0}};
    end else begin
      out_i <= tw_sum_i[GDF_MEAS_TWIDDLE_FRAC+:OUT_W];
      out_q <= tw_sum_q[GDF_MEAS_TWIDDLE_FRAC+:OUT_W];
    end
  end

endmodule
