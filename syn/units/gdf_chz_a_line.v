// Layout unit: the delay lines and pre-add of one stage A rail, as in the data tree.
module gdf_chz_a_line (
    clk,
    in_centre,
    capture,
    in,
    pre,
    centre
);

  // The ports are declared after the includes, so their widths come from the tables.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_a_width.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PRE_W = GDF_ADC_W + 1;
  localparam integer CENTRE_W = {24'd0, GDF_CHZ_A_NODE_W[8*GDF_CHZ_A_K+:8]};

  input wire clk;
  input wire in_centre;
  input wire capture;
  input wire [GDF_ADC_W-1:0] in;
  output wire [GDF_CHZ_A_K*PRE_W-1:0] pre;
  output wire [CENTRE_W-1:0] centre;

  // The data tree gives stage A a sample in every cycle.
  gdf_chz_hb_const_line #(
      .K        (GDF_CHZ_A_K),
      .IN_W     (GDF_ADC_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .CENTRE_W (CENTRE_W)
  ) u_line (
      .clk      (clk),
      .in_valid (1'b1),
      .in_centre(in_centre),
      .capture  (capture),
      .in       (in),
      .pre      (pre),
      .centre   (centre)
  );

endmodule
