// Layout unit: the products and first adder subtree of one stage A rail, as in the data tree.
module gdf_chz_a_sum0 (
    clk,
    pre,
    centre,
    sum
);

  // The ports are declared after the includes, so their widths come from the tables.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_a_width.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TOP_LEVEL = 3;
  localparam integer TOP_NODE = 0;
  localparam integer FIRST = TOP_NODE << (2 * TOP_LEVEL);
  localparam integer LAST = (FIRST + (1 << (2 * TOP_LEVEL)) < GDF_CHZ_A_K) ? FIRST + (1 << (2 * TOP_LEVEL)) : GDF_CHZ_A_K;
  localparam integer PAIRS = LAST - FIRST;
  localparam integer PRE_W = GDF_ADC_W + 1;
  localparam integer CENTRE_W = {24'd0, GDF_CHZ_A_NODE_W[8*GDF_CHZ_A_K+:8]};
  localparam integer ROOT_W = {24'd0, GDF_CHZ_A_NODE_W[8*(GDF_CHZ_A_NODES-1)+:8]};

  input wire clk;
  input wire [PAIRS*PRE_W-1:0] pre;
  input wire [CENTRE_W-1:0] centre;
  output wire [ROOT_W-1:0] sum;

  gdf_chz_hb_const_sum #(
      .K        (GDF_CHZ_A_K),
      .IN_W     (GDF_ADC_W),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF     (GDF_CHZ_A_COEF),
      .NODES    (GDF_CHZ_A_NODES),
      .NODE_W   (GDF_CHZ_A_NODE_W),
      .TOP_LEVEL(TOP_LEVEL),
      .TOP_NODE (TOP_NODE),
      .PAIRS    (PAIRS),
      .CENTRE_W (CENTRE_W),
      .ROOT_W   (ROOT_W)
  ) u_sum (
      .clk   (clk),
      .pre   (pre),
      .centre(centre),
      .sum   (sum)
  );

endmodule
