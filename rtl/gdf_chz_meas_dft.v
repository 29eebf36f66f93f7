// Sixteen-point DFT of the measurement branch sums, 4 x 4 with one twiddle step, eight bins.
module gdf_chz_meas_dft (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire        [  3:0] slot,       // slot of the branch sum on the input
    input  wire signed [ 16:0] in_i,
    input  wire signed [ 16:0] in_q,
    output reg                 out_valid,
    output wire        [127:0] bin_i,      // bins 0 to 3 and 12 to 15 as d = 0 to 7
    output wire        [127:0] bin_q
);

  localparam integer V_W = 17;
  localparam integer U_W = V_W + 2;
  localparam integer Z_W = U_W + 1;
  localparam integer HALF_W = Z_W + 1;
  localparam integer Y_W = Z_W + 2;
  localparam integer OUT_SHIFT = 3;
  localparam integer PRE_W = Y_W - OUT_SHIFT;
  localparam integer BINS = 8;
  localparam integer V_WORDS = 12;
  localparam integer Z_WORDS = 7;
  localparam signed [Y_W-1:0] ROUND = 1 <<< (OUT_SHIFT - 1);
  localparam signed [PRE_W-1:0] SAT_HI = 32767;
  localparam signed [PRE_W-1:0] SAT_LO = -32767;

  // SCHEDULE, in slots of the branch sum on the input
  // Branches leave the filter from 15 down to 0, so group n3 (branches n3,
  // n3 + 4, n3 + 8, n3 + 12) is complete in slot 15 - n3. The eight twiddle
  // products are taken in slots 13 to 4 and return three slots later, the last
  // in slot 7.
  localparam [3:0] SLOT_GROUP_FIRST = 4'd12;
  localparam [3:0] SLOT_OUT = 4'd9;

  integer n;

  // BRANCH SUM LINE
  // Word k holds the branch one above the input plus k, so the other three
  // members of a group sit at fixed words when its smallest branch arrives.
  reg signed [V_W-1:0] dft_v_i[0:V_WORDS-1];
  reg signed [V_W-1:0] dft_v_q[0:V_WORDS-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < V_WORDS; n = n + 1) begin
        dft_v_i[n] <= {V_W{1'b0}};
        dft_v_q[n] <= {V_W{1'b0}};
      end
    end else begin
      dft_v_i[0] <= in_i;
      dft_v_q[0] <= in_q;
      for (n = 1; n < V_WORDS; n = n + 1) begin
        dft_v_i[n] <= dft_v_i[n-1];
        dft_v_q[n] <= dft_v_q[n-1];
      end
    end
  end

  // FIRST STEP
  wire signed [U_W-1:0] dft_a0_i = {{2{in_i[V_W-1]}}, in_i};
  wire signed [U_W-1:0] dft_a0_q = {{2{in_q[V_W-1]}}, in_q};
  wire signed [U_W-1:0] dft_a1_i = {{2{dft_v_i[3][V_W-1]}}, dft_v_i[3]};
  wire signed [U_W-1:0] dft_a1_q = {{2{dft_v_q[3][V_W-1]}}, dft_v_q[3]};
  wire signed [U_W-1:0] dft_a2_i = {{2{dft_v_i[7][V_W-1]}}, dft_v_i[7]};
  wire signed [U_W-1:0] dft_a2_q = {{2{dft_v_q[7][V_W-1]}}, dft_v_q[7]};
  wire signed [U_W-1:0] dft_a3_i = {{2{dft_v_i[11][V_W-1]}}, dft_v_i[11]};
  wire signed [U_W-1:0] dft_a3_q = {{2{dft_v_q[11][V_W-1]}}, dft_v_q[11]};

  wire signed [U_W-1:0] dft_s02_i = dft_a0_i + dft_a2_i;
  wire signed [U_W-1:0] dft_s02_q = dft_a0_q + dft_a2_q;
  wire signed [U_W-1:0] dft_d02_i = dft_a0_i - dft_a2_i;
  wire signed [U_W-1:0] dft_d02_q = dft_a0_q - dft_a2_q;
  wire signed [U_W-1:0] dft_s13_i = dft_a1_i + dft_a3_i;
  wire signed [U_W-1:0] dft_s13_q = dft_a1_q + dft_a3_q;
  wire signed [U_W-1:0] dft_d13_i = dft_a1_i - dft_a3_i;
  wire signed [U_W-1:0] dft_d13_q = dft_a1_q - dft_a3_q;

  // Word 4 n3 + k' of the group store holds u[n3][k'].
  reg signed [U_W-1:0] dft_u_i[0:15];
  reg signed [U_W-1:0] dft_u_q[0:15];

  wire dft_group_load = (slot >= SLOT_GROUP_FIRST);
  wire [1:0] dft_group = ~slot[1:0];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < 16; n = n + 1) begin
        dft_u_i[n] <= {U_W{1'b0}};
        dft_u_q[n] <= {U_W{1'b0}};
      end
    end else if (dft_group_load) begin
      dft_u_i[4*dft_group]   <= dft_s02_i + dft_s13_i;
      dft_u_q[4*dft_group]   <= dft_s02_q + dft_s13_q;
      dft_u_i[4*dft_group+1] <= dft_d02_i - dft_d13_q;
      dft_u_q[4*dft_group+1] <= dft_d02_q + dft_d13_i;
      dft_u_i[4*dft_group+2] <= dft_s02_i - dft_s13_i;
      dft_u_q[4*dft_group+2] <= dft_s02_q - dft_s13_q;
      dft_u_i[4*dft_group+3] <= dft_d02_i + dft_d13_q;
      dft_u_q[4*dft_group+3] <= dft_d02_q - dft_d13_i;
    end
  end

  // TWIDDLE SELECTION
  // Pairs (n3, k') in order (3,1) (3,2) (3,3) (2,1) (2,3) (1,1) (1,2) (1,3).
  reg [3:0] dft_tw_word;
  reg [3:0] dft_tw_index;

  always @(*) begin
    case (slot)
      4'd13: begin
        dft_tw_word  = 4'd13;
        dft_tw_index = 4'd3;
      end
      4'd14: begin
        dft_tw_word  = 4'd14;
        dft_tw_index = 4'd6;
      end
      4'd15: begin
        dft_tw_word  = 4'd15;
        dft_tw_index = 4'd9;
      end
      4'd0: begin
        dft_tw_word  = 4'd9;
        dft_tw_index = 4'd2;
      end
      4'd1: begin
        dft_tw_word  = 4'd11;
        dft_tw_index = 4'd6;
      end
      4'd2: begin
        dft_tw_word  = 4'd5;
        dft_tw_index = 4'd1;
      end
      4'd3: begin
        dft_tw_word  = 4'd6;
        dft_tw_index = 4'd2;
      end
      // Slot 4 takes (1,3), and slots 5 to 12 repeat it into products nobody reads.
      default: begin
        dft_tw_word  = 4'd7;
        dft_tw_index = 4'd3;
      end
    endcase
  end

  wire signed [Z_W-1:0] dft_tw_i;
  wire signed [Z_W-1:0] dft_tw_q;

  gdf_chz_meas_twiddle u_twiddle (
      .clk  (clk),
      .clear(clear),
      .index(dft_tw_index),
      .in_i (dft_u_i[dft_tw_word]),
      .in_q (dft_u_q[dft_tw_word]),
      .out_i(dft_tw_i),
      .out_q(dft_tw_q)
  );

  // TWIDDLE PRODUCT LINE
  // In slot 7, word k holds the product of pair 6 - k of the
  // order above and the twiddle output holds pair 7.
  reg signed [Z_W-1:0] dft_z_line_i[0:Z_WORDS-1];
  reg signed [Z_W-1:0] dft_z_line_q[0:Z_WORDS-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < Z_WORDS; n = n + 1) begin
        dft_z_line_i[n] <= {Z_W{1'b0}};
        dft_z_line_q[n] <= {Z_W{1'b0}};
      end
    end else begin
      dft_z_line_i[0] <= dft_tw_i;
      dft_z_line_q[0] <= dft_tw_q;
      for (n = 1; n < Z_WORDS; n = n + 1) begin
        dft_z_line_i[n] <= dft_z_line_i[n-1];
        dft_z_line_q[n] <= dft_z_line_q[n-1];
      end
    end
  end

  // Word 4 n3 + k' is z[n3][k'], read in slot 7. Entries with n3 = 0 or k' = 0
  // have twiddle 1 and are the group words themselves.
  wire signed [Z_W-1:0] dft_z_i[0:15];
  wire signed [Z_W-1:0] dft_z_q[0:15];

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_first
      assign dft_z_i[k] = {dft_u_i[k][U_W-1], dft_u_i[k]};
      assign dft_z_q[k] = {dft_u_q[k][U_W-1], dft_u_q[k]};
    end

    for (k = 1; k < 4; k = k + 1) begin : g_zero
      assign dft_z_i[4*k] = {dft_u_i[4*k][U_W-1], dft_u_i[4*k]};
      assign dft_z_q[4*k] = {dft_u_q[4*k][U_W-1], dft_u_q[4*k]};
    end
  endgenerate

  // Twiddle e = 4 is j, an exact swap.
  assign dft_z_i[10] = -{dft_u_q[10][U_W-1], dft_u_q[10]};
  assign dft_z_q[10] = {dft_u_i[10][U_W-1], dft_u_i[10]};

  assign dft_z_i[13] = dft_z_line_i[6];
  assign dft_z_q[13] = dft_z_line_q[6];
  assign dft_z_i[14] = dft_z_line_i[5];
  assign dft_z_q[14] = dft_z_line_q[5];
  assign dft_z_i[15] = dft_z_line_i[4];
  assign dft_z_q[15] = dft_z_line_q[4];
  assign dft_z_i[9]  = dft_z_line_i[3];
  assign dft_z_q[9]  = dft_z_line_q[3];
  assign dft_z_i[11] = dft_z_line_i[2];
  assign dft_z_q[11] = dft_z_line_q[2];
  assign dft_z_i[5]  = dft_z_line_i[1];
  assign dft_z_q[5]  = dft_z_line_q[1];
  assign dft_z_i[6]  = dft_z_line_i[0];
  assign dft_z_q[6]  = dft_z_line_q[0];
  assign dft_z_i[7]  = dft_tw_i;
  assign dft_z_q[7]  = dft_tw_q;

  // SECOND STEP
  // Bin k' (k3 = 0) is the sum over n3 and bin k' + 12 (k3 = 3) the sum with
  // weights (-j)^n3, in two stages of adds. The rounding constant enters in
  // the second stage, so a cleared first stage is the zero-input state.
  reg signed [HALF_W-1:0] dft_s02_i_s1[0:3];
  reg signed [HALF_W-1:0] dft_s02_q_s1[0:3];
  reg signed [HALF_W-1:0] dft_d02_i_s1[0:3];
  reg signed [HALF_W-1:0] dft_d02_q_s1[0:3];
  reg signed [HALF_W-1:0] dft_s13_i_s1[0:3];
  reg signed [HALF_W-1:0] dft_s13_q_s1[0:3];
  reg signed [HALF_W-1:0] dft_d13_i_s1[0:3];
  reg signed [HALF_W-1:0] dft_d13_q_s1[0:3];

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      if (clear) begin
        dft_s02_i_s1[n] <= {HALF_W{1'b0}};
        dft_s02_q_s1[n] <= {HALF_W{1'b0}};
        dft_d02_i_s1[n] <= {HALF_W{1'b0}};
        dft_d02_q_s1[n] <= {HALF_W{1'b0}};
        dft_s13_i_s1[n] <= {HALF_W{1'b0}};
        dft_s13_q_s1[n] <= {HALF_W{1'b0}};
        dft_d13_i_s1[n] <= {HALF_W{1'b0}};
        dft_d13_q_s1[n] <= {HALF_W{1'b0}};
      end else begin
        dft_s02_i_s1[n] <= dft_z_i[n] + dft_z_i[8+n];
        dft_s02_q_s1[n] <= dft_z_q[n] + dft_z_q[8+n];
        dft_d02_i_s1[n] <= dft_z_i[n] - dft_z_i[8+n];
        dft_d02_q_s1[n] <= dft_z_q[n] - dft_z_q[8+n];
        dft_s13_i_s1[n] <= dft_z_i[4+n] + dft_z_i[12+n];
        dft_s13_q_s1[n] <= dft_z_q[4+n] + dft_z_q[12+n];
        dft_d13_i_s1[n] <= dft_z_i[4+n] - dft_z_i[12+n];
        dft_d13_q_s1[n] <= dft_z_q[4+n] - dft_z_q[12+n];
      end
    end
  end

  // Bin d = k' for k3 = 0 and d = 4 + k' for k3 = 3, shifted and not yet saturated.
  reg signed [PRE_W-1:0] dft_pre_i_s2[0:BINS-1];
  reg signed [PRE_W-1:0] dft_pre_q_s2[0:BINS-1];

  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the shift only carry the rounding.
  reg signed [Y_W-1:0] dft_y_i[0:BINS-1];
  reg signed [Y_W-1:0] dft_y_q[0:BINS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (n = 0; n < 4; n = n + 1) begin
      dft_y_i[n]   = (dft_s02_i_s1[n] + dft_s13_i_s1[n]) + ROUND;
      dft_y_q[n]   = (dft_s02_q_s1[n] + dft_s13_q_s1[n]) + ROUND;
      dft_y_i[4+n] = (dft_d02_i_s1[n] + dft_d13_q_s1[n]) + ROUND;
      dft_y_q[4+n] = (dft_d02_q_s1[n] - dft_d13_i_s1[n]) + ROUND;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < BINS; n = n + 1) begin
      if (clear) begin
        dft_pre_i_s2[n] <= {PRE_W{1'b0}};
        dft_pre_q_s2[n] <= {PRE_W{1'b0}};
      end else begin
        dft_pre_i_s2[n] <= dft_y_i[n][Y_W-1:OUT_SHIFT];
        dft_pre_q_s2[n] <= dft_y_q[n][Y_W-1:OUT_SHIFT];
      end
    end
  end

  // SATURATE
  reg signed [15:0] dft_bin_i[0:BINS-1];
  reg signed [15:0] dft_bin_q[0:BINS-1];

  always @(posedge clk) begin
    for (n = 0; n < BINS; n = n + 1) begin
      if (clear) begin
        dft_bin_i[n] <= 16'sd0;
        dft_bin_q[n] <= 16'sd0;
      end else if (slot == SLOT_OUT) begin
        dft_bin_i[n] <= (dft_pre_i_s2[n] > SAT_HI) ? 16'sd32767 :
            (dft_pre_i_s2[n] < SAT_LO) ? -16'sd32767 : dft_pre_i_s2[n][15:0];
        dft_bin_q[n] <= (dft_pre_q_s2[n] > SAT_HI) ? 16'sd32767 :
            (dft_pre_q_s2[n] < SAT_LO) ? -16'sd32767 : dft_pre_q_s2[n][15:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= (slot == SLOT_OUT);
    end
  end

  generate
    for (k = 0; k < BINS; k = k + 1) begin : g_bin
      assign bin_i[16*k+:16] = dft_bin_i[k];
      assign bin_q[16*k+:16] = dft_bin_q[k];
    end
  endgenerate

endmodule
