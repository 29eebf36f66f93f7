// Layout unit: the strobes, adder tree root and output words of stage A, as in the data tree.
module gdf_chz_a_out (
    clk,
    rst_n,
    in_centre,
    capture,
    sum_i,
    sum_q,
    out_valid,
    out_i,
    out_q
);

  // The ports are declared after the includes, so their widths come from the tables.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_chz_a_width.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEVELS = 4;
  localparam integer SUBTREES = 2;
  localparam integer ROOT_W = {24'd0, GDF_CHZ_A_NODE_W[8*(GDF_CHZ_A_NODES-1)+:8]};

  input wire clk;
  input wire rst_n;
  input wire in_centre;
  output wire capture;
  input wire [SUBTREES*ROOT_W-1:0] sum_i;
  input wire [SUBTREES*ROOT_W-1:0] sum_q;
  output wire out_valid;
  output wire [31:0] out_i;
  output wire [31:0] out_q;

  // The data tree gives stage A a sample in every cycle.
  gdf_chz_hb_const_out #(
      .LEVELS  (LEVELS),
      .SUBTREES(SUBTREES),
      .ROOT_W  (ROOT_W),
      .SHIFT   (GDF_CHZ_COEF_FRAC),
      .WORDS   (2),
      .FINE    (GDF_CHZ_A_FINE)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_centre(in_centre),
      .capture  (capture),
      .sum_i    (sum_i),
      .sum_q    (sum_q),
      .out_valid(out_valid),
      .out_i    (out_i),
      .out_q    (out_q)
  );

endmodule
