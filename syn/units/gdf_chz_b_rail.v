// Layout unit: one rail of stage B, as in the data tree.
module gdf_chz_b_rail (
    clk,
    in_valid,
    in_centre,
    in,
    slot,
    active,
    first,
    stage_active,
    acc_first,
    done,
    out
);

  // The ports are declared after the includes, so their widths come from the tables.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;  // log2 of GDF_CHZ_B_PERIOD
  localparam integer LEVELS = 2;  // adder levels of GDF_CHZ_B_MULS
  localparam integer MULS = GDF_CHZ_B_MULS;

  input wire clk;
  input wire in_valid;
  input wire in_centre;
  input wire [GDF_LEG_W-1:0] in;
  input wire [SLOT_W-1:0] slot;
  input wire active;
  input wire first;
  input wire [LEVELS+1:0] stage_active;
  input wire acc_first;
  input wire done;
  output wire [15:0] out;

  // The data tree never clears its stages.
  gdf_chz_hb_rail #(
      .K        (GDF_CHZ_B_K),
      .PERIOD   (GDF_CHZ_B_PERIOD),
      .MULS     (MULS),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_B_COEF)
  ) u_rail (
      .clk         (clk),
      .clear       (1'b0),
      .in_valid    (in_valid),
      .in_centre   (in_centre),
      .in          (in),
      .slot        (slot),
      .active      (active),
      .first       (first),
      .stage_active(stage_active),
      .acc_first   (acc_first),
      .done        (done),
      .out         (out)
  );

endmodule
