// Three-stage log-add of two Q.4 powers with zero-power flags.
module gdf_pwr_ladd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [17:0] a,
    input  wire        a_nz,
    input  wire [17:0] b,
    input  wire        b_nz,
    output reg  [17:0] sum,
    output reg         sum_nz
);

  // The table include holds every power table, not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_pwr_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STAGE 1: DIFFERENCE
  reg signed [18:0] ladd_diff_s1;
  reg        [17:0] ladd_a_s1;
  reg        [17:0] ladd_b_s1;
  reg               ladd_a_nz_s1;
  reg               ladd_b_nz_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ladd_diff_s1 <= 19'sd0;
      ladd_a_s1 <= 18'd0;
      ladd_b_s1 <= 18'd0;
      ladd_a_nz_s1 <= 1'b0;
      ladd_b_nz_s1 <= 1'b0;
    end else begin
      ladd_diff_s1 <= $signed({a[17], a}) - $signed({b[17], b});
      ladd_a_s1 <= a;
      ladd_b_s1 <= b;
      ladd_a_nz_s1 <= a_nz;
      ladd_b_nz_s1 <= b_nz;
    end
  end

  // STAGE 2: SELECT AND CORRECTION TABLE
  // The table steps in 1/16 dB, so the two lowest difference bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [18:0] ladd_abs = ladd_diff_s1[18] ? 19'd0 - ladd_diff_s1 : ladd_diff_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 8:0] ladd_index = (ladd_abs[18:2] > 17'd511) ? 9'd511 : ladd_abs[10:2];
  wire        ladd_both = ladd_a_nz_s1 && ladd_b_nz_s1;
  wire        ladd_take_a = ladd_both ? !ladd_diff_s1[18] : ladd_a_nz_s1;

  reg  [17:0] ladd_high_s2;
  reg  [ 7:0] ladd_corr_s2;
  reg         ladd_nz_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ladd_high_s2 <= 18'd0;
      ladd_corr_s2 <= 8'd0;
      ladd_nz_s2   <= 1'b0;
    end else begin
      ladd_high_s2 <= ladd_take_a ? ladd_a_s1 : ladd_b_s1;
      ladd_corr_s2 <= ladd_both ? pwr_tab_ladd(ladd_index) : 8'd0;
      ladd_nz_s2   <= ladd_a_nz_s1 || ladd_b_nz_s1;
    end
  end

  // STAGE 3: SUM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum <= 18'd0;
      sum_nz <= 1'b0;
    end else begin
      sum <= ladd_high_s2 + {10'd0, ladd_corr_s2};
      sum_nz <= ladd_nz_s2;
    end
  end

endmodule
