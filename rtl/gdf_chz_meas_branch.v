// Polyphase branch sums of the measurement bank, one branch a cycle on both rails.
module gdf_chz_meas_branch (
    input  wire               clk,
    input  wire               clear,
    input  wire       [  3:0] slot,   // slot t forms branch 15 - t
    input  wire       [155:0] tap_i,  // oldest word of segment u at bits [13u+12:13u]
    input  wire       [155:0] tap_q,
    output reg signed [ 16:0] out_i,
    output reg signed [ 16:0] out_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_chz_meas_coef.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MULS = GDF_MEAS_BRANCH_TAPS;
  localparam integer SLOTS = GDF_MEAS_BRANCHES;
  localparam integer IN_W = GDF_MEAS_ROTATED_W;
  localparam integer COEF_W = GDF_MEAS_COEF_W;
  localparam integer PROD_W = IN_W + COEF_W;
  localparam integer PART_W = PROD_W + 2;
  localparam integer SUM_W = PROD_W + 4;
  localparam integer OUT_W = 17;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (GDF_MEAS_BRANCH_SHIFT - 1);

  integer n;

  // MULTIPLY
  reg signed [PROD_W-1:0] branch_prod_i_s1[0:MULS-1];
  reg signed [PROD_W-1:0] branch_prod_q_s1[0:MULS-1];

  genvar u;
  genvar s;
  generate
    for (u = 0; u < MULS; u = u + 1) begin : g_mul
      // Multiplier u always reads the oldest word of segment u, so only the
      // coefficient changes from slot to slot.
      wire signed [COEF_W-1:0] slot_coef[0:SLOTS-1];

      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        assign slot_coef[s] = GDF_MEAS_COEF[COEF_W*(SLOTS*u+SLOTS-1-s)+:COEF_W];
      end

      wire signed [  IN_W-1:0] sample_i = tap_i[IN_W*u+:IN_W];
      wire signed [  IN_W-1:0] sample_q = tap_q[IN_W*u+:IN_W];
      wire signed [COEF_W-1:0] coef = slot_coef[slot];

      always @(posedge clk) begin
        if (clear) begin
          branch_prod_i_s1[u] <= {PROD_W{1'b0}};
          branch_prod_q_s1[u] <= {PROD_W{1'b0}};
        end else begin
          branch_prod_i_s1[u] <= sample_i * coef;
          branch_prod_q_s1[u] <= sample_q * coef;
        end
      end
    end
  endgenerate

  // ADDER TREE
  wire signed [PART_W-1:0] branch_term_i[0:MULS-1];
  wire signed [PART_W-1:0] branch_term_q[0:MULS-1];

  generate
    for (u = 0; u < MULS; u = u + 1) begin : g_term
      assign branch_term_i[u] = {{2{branch_prod_i_s1[u][PROD_W-1]}}, branch_prod_i_s1[u]};
      assign branch_term_q[u] = {{2{branch_prod_q_s1[u][PROD_W-1]}}, branch_prod_q_s1[u]};
    end
  endgenerate

  reg signed [PART_W-1:0] branch_part_i_s2[0:MULS/4-1];
  reg signed [PART_W-1:0] branch_part_q_s2[0:MULS/4-1];
  wire signed [SUM_W-1:0] branch_part_i[0:MULS/4-1];
  wire signed [SUM_W-1:0] branch_part_q[0:MULS/4-1];

  always @(posedge clk) begin
    for (n = 0; n < MULS / 4; n = n + 1) begin
      if (clear) begin
        branch_part_i_s2[n] <= {PART_W{1'b0}};
        branch_part_q_s2[n] <= {PART_W{1'b0}};
      end else begin
        branch_part_i_s2[n] <= (branch_term_i[4*n] + branch_term_i[4*n+1])
            + (branch_term_i[4*n+2] + branch_term_i[4*n+3]);
        branch_part_q_s2[n] <= (branch_term_q[4*n] + branch_term_q[4*n+1])
            + (branch_term_q[4*n+2] + branch_term_q[4*n+3]);
      end
    end
  end

  generate
    for (u = 0; u < MULS / 4; u = u + 1) begin : g_part
      assign branch_part_i[u] = {{2{branch_part_i_s2[u][PART_W-1]}}, branch_part_i_s2[u]};
      assign branch_part_q[u] = {{2{branch_part_q_s2[u][PART_W-1]}}, branch_part_q_s2[u]};
    end
  endgenerate

  // ROUND
  // The prototype bounds every branch sum to 17 bits after the shift, so the
  // bits above are sign copies and the bits below only carry the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] branch_sum_i = (branch_part_i[0] + branch_part_i[1])
      + (branch_part_i[2] + ROUND);
  wire signed [SUM_W-1:0] branch_sum_q = (branch_part_q[0] + branch_part_q[1])
      + (branch_part_q[2] + ROUND);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (clear) begin
      out_i <= {OUT_W{1'b0}};
      out_q <= {OUT_W{1'b0}};
    end else begin
      out_i <= branch_sum_i[GDF_MEAS_BRANCH_SHIFT+:OUT_W];
      out_q <= branch_sum_q[GDF_MEAS_BRANCH_SHIFT+:OUT_W];
    end
  end

endmodule
