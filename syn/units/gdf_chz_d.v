// Layout unit: stage D of the data tree, both rails and their sequence.
module gdf_chz_d (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire        in_centre,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    output wire        out_valid,
    output wire [15:0] out_i,
    output wire [15:0] out_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The data tree never clears its stages.
  gdf_chz_hb #(
      .K        (GDF_CHZ_D_K),
      .PERIOD   (GDF_CHZ_D_PERIOD),
      .MULS     (GDF_CHZ_D_MULS),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_D_COEF)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (in_valid),
      .in_centre(in_centre),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(out_valid),
      .out_i    (out_i),
      .out_q    (out_q)
  );

endmodule
