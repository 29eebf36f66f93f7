// Half-subchannel rotation of the measurement bank, one complex multiply a cycle.
module gdf_chz_meas_rot (
    input  wire               clk,
    input  wire               clear,
    input  wire        [ 4:0] index,  // sample timestamp modulo 32, zero at 20 MHz
    input  wire signed [11:0] in_i,
    input  wire signed [11:0] in_q,
    output wire signed [12:0] out_i,  // rounded, registered by the first line segment
    output wire signed [12:0] out_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_chz_meas_coef.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IN_W = 12;
  localparam integer PROD_W = IN_W + GDF_MEAS_ROT_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (GDF_MEAS_ROT_FRAC - 1);

  // TABLE
  wire signed [GDF_MEAS_ROT_W-1:0] rot_cos = GDF_MEAS_ROT_COS[GDF_MEAS_ROT_W*index+:GDF_MEAS_ROT_W];
  wire signed [GDF_MEAS_ROT_W-1:0] rot_sin = GDF_MEAS_ROT_SIN[GDF_MEAS_ROT_W*index+:GDF_MEAS_ROT_W];

  // INPUT REGISTER
  reg signed [IN_W-1:0] rot_i_s1;
  reg signed [IN_W-1:0] rot_q_s1;
  reg signed [GDF_MEAS_ROT_W-1:0] rot_cos_s1;
  reg signed [GDF_MEAS_ROT_W-1:0] rot_sin_s1;

  always @(posedge clk) begin
    if (clear) begin
      rot_i_s1   <= {IN_W{1'b0}};
      rot_q_s1   <= {IN_W{1'b0}};
      rot_cos_s1 <= {GDF_MEAS_ROT_W{1'b0}};
      rot_sin_s1 <= {GDF_MEAS_ROT_W{1'b0}};
    end else begin
      rot_i_s1   <= in_i;
      rot_q_s1   <= in_q;
      rot_cos_s1 <= rot_cos;
      rot_sin_s1 <= rot_sin;
    end
  end

  // PRODUCTS
  reg signed [PROD_W-1:0] rot_ic_s2;
  reg signed [PROD_W-1:0] rot_qs_s2;
  reg signed [PROD_W-1:0] rot_qc_s2;
  reg signed [PROD_W-1:0] rot_is_s2;

  always @(posedge clk) begin
    if (clear) begin
      rot_ic_s2 <= {PROD_W{1'b0}};
      rot_qs_s2 <= {PROD_W{1'b0}};
      rot_qc_s2 <= {PROD_W{1'b0}};
      rot_is_s2 <= {PROD_W{1'b0}};
    end else begin
      rot_ic_s2 <= rot_i_s1 * rot_cos_s1;
      rot_qs_s2 <= rot_q_s1 * rot_sin_s1;
      rot_qc_s2 <= rot_q_s1 * rot_cos_s1;
      rot_is_s2 <= rot_i_s1 * rot_sin_s1;
    end
  end

  // ROUND
  // The rotated word of a 12-bit sample stays within 13 bits, so the bits
  // above are sign copies and the bits below only carry the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rot_sum_i = (rot_ic_s2 + rot_qs_s2) + ROUND;
  wire signed [SUM_W-1:0] rot_sum_q = (rot_qc_s2 - rot_is_s2) + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_i = rot_sum_i[GDF_MEAS_ROT_FRAC+:GDF_MEAS_ROTATED_W];
  assign out_q = rot_sum_q[GDF_MEAS_ROT_FRAC+:GDF_MEAS_ROTATED_W];

endmodule
