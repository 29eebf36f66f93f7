// Layout unit: the slot sequence and strobes of stage B, as in the data tree.
module gdf_chz_b_seq (
    clk,
    rst_n,
    in_valid,
    in_centre,
    slot,
    active,
    first,
    stage_active,
    acc_first,
    done,
    out_valid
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
  input wire rst_n;
  input wire in_valid;
  input wire in_centre;
  output wire [SLOT_W-1:0] slot;
  output wire active;
  output wire first;
  output wire [LEVELS+1:0] stage_active;
  output wire acc_first;
  output wire done;
  output wire out_valid;

  gdf_chz_hb_seq #(
      .K     (GDF_CHZ_B_K),
      .PERIOD(GDF_CHZ_B_PERIOD),
      .MULS  (MULS)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_centre   (in_centre),
      .slot        (slot),
      .active      (active),
      .first       (first),
      .stage_active(stage_active),
      .acc_first   (acc_first),
      .done        (done),
      .out_valid   (out_valid)
  );

endmodule
