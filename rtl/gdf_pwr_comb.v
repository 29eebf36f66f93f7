// Linear mean over chains of per-chain powers, as a log-add tree.
module gdf_pwr_comb #(
    parameter integer SIDE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire [      71:0] in_term,
    input  wire [       3:0] in_nz,
    input  wire [       3:0] in_include,
    input  wire [SIDE_W-1:0] in_side,
    output reg               out_valid,
    output reg  [      11:0] out_db,
    output reg  [SIDE_W-1:0] out_side
);

  // The table include holds every power table, not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_pwr_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COMB_LAT = 6;  // two log-adds

  wire [3:0] comb_nz = in_nz & in_include;
  wire [2:0] comb_count = {2'd0, in_include[0]} + {2'd0, in_include[1]} +
      {2'd0, in_include[2]} + {2'd0, in_include[3]};

  // TREE
  wire [17:0] comb_pair_lo;
  wire [17:0] comb_pair_hi;
  wire comb_pair_lo_nz;
  wire comb_pair_hi_nz;
  wire [17:0] comb_total;
  wire comb_total_nz;

  gdf_pwr_ladd u_ladd_lo (
      .clk   (clk),
      .rst_n (rst_n),
      .a     (in_term[17:0]),
      .a_nz  (comb_nz[0]),
      .b     (in_term[35:18]),
      .b_nz  (comb_nz[1]),
      .sum   (comb_pair_lo),
      .sum_nz(comb_pair_lo_nz)
  );

  gdf_pwr_ladd u_ladd_hi (
      .clk   (clk),
      .rst_n (rst_n),
      .a     (in_term[53:36]),
      .a_nz  (comb_nz[2]),
      .b     (in_term[71:54]),
      .b_nz  (comb_nz[3]),
      .sum   (comb_pair_hi),
      .sum_nz(comb_pair_hi_nz)
  );

  gdf_pwr_ladd u_ladd_top (
      .clk   (clk),
      .rst_n (rst_n),
      .a     (comb_pair_lo),
      .a_nz  (comb_pair_lo_nz),
      .b     (comb_pair_hi),
      .b_nz  (comb_pair_hi_nz),
      .sum   (comb_total),
      .sum_nz(comb_total_nz)
  );

  // ALIGNMENT
  reg     [COMB_LAT-1:0] comb_valid_d;
  reg     [         2:0] comb_count_d [0:COMB_LAT-1];
  reg     [  SIDE_W-1:0] comb_side_d  [0:COMB_LAT-1];
  integer                stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_valid_d <= {COMB_LAT{1'b0}};
      for (stage = 0; stage < COMB_LAT; stage = stage + 1) begin
        comb_count_d[stage] <= 3'd0;
        comb_side_d[stage]  <= {SIDE_W{1'b0}};
      end
    end else begin
      comb_valid_d <= {comb_valid_d[COMB_LAT-2:0], in_valid};
      comb_count_d[0] <= comb_count;
      comb_side_d[0] <= in_side;
      for (stage = 1; stage < COMB_LAT; stage = stage + 1) begin
        comb_count_d[stage] <= comb_count_d[stage-1];
        comb_side_d[stage]  <= comb_side_d[stage-1];
      end
    end
  end

  // MEAN AND ROUND
  wire signed [18:0] comb_mean = $signed(
      {comb_total[17], comb_total}
  ) - $signed(
      {10'd0, pwr_tab_mean(comb_count_d[COMB_LAT-1])}
  ) + 19'sd8;
  wire signed [18:0] comb_round = comb_mean >>> 4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_db <= 12'd0;
      out_side <= {SIDE_W{1'b0}};
    end else begin
      out_valid <= comb_valid_d[COMB_LAT-1];
      out_side  <= comb_side_d[COMB_LAT-1];
      if (!comb_total_nz || (comb_count_d[COMB_LAT-1] == 3'd0) || (comb_round < -19'sd2048)) begin
        out_db <= 12'h800;
      end else if (comb_round > 19'sd2047) begin
        out_db <= 12'h7ff;
      end else begin
        out_db <= comb_round[11:0];
      end
    end
  end

endmodule
