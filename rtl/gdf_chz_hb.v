// Half-band decimator by two with pre-added symmetric pairs on time-shared multipliers.
module gdf_chz_hb #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer PERIOD = 2,  // cycles per output, a power of two
    parameter integer MULS = 1,  // multipliers per rail
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_W = 18,
    parameter integer COEF_FRAC = 17,
    parameter [2*K*COEF_W-1:0] COEF = {2 * K * COEF_W{1'b0}},
    parameter integer WORDS = 1,  // output words per rail, word 1 above word 0
    parameter integer FINE = 0  // extra fraction bits of word 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       in_valid,
    input  wire                       in_centre,
    input  wire signed [    IN_W-1:0] in_i,
    input  wire signed [    IN_W-1:0] in_q,
    output reg                        out_valid,
    output wire        [16*WORDS-1:0] out_i,
    output wire        [16*WORDS-1:0] out_q
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  function integer levels;
    input integer count;
    integer remaining;
    begin
      levels = 0;
      for (remaining = count; remaining > 1; remaining = (remaining + 3) / 4) levels = levels + 1;
    end
  endfunction

  localparam integer SLOTS = (K + MULS - 1) / MULS;
  localparam integer LEVELS = levels(MULS);
  localparam integer SLOT_W = clog2(PERIOD);
  localparam integer PRE_W = IN_W + 1;
  localparam integer PROD_W = PRE_W + COEF_W;
  localparam integer ACC_W = PROD_W + clog2(K) + 2;
  localparam integer TAPS = 2 * K;
  localparam integer N1 = (MULS + 3) / 4;
  localparam integer N2 = (N1 + 3) / 4;
  localparam integer N3 = (N2 + 3) / 4;
  localparam integer FLAG_DEPTH = 2 + LEVELS;
  localparam integer SLOT_LAST_I = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_I[SLOT_W-1:0];
  localparam signed [ACC_W-1:0] ROUND = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
  localparam signed [ACC_W-SHIFT-1:0] SAT_HI = {{(ACC_W - SHIFT - 16) {1'b0}}, 16'h7fff};
  localparam signed [ACC_W-SHIFT-1:0] SAT_LO = {{(ACC_W - SHIFT - 16) {1'b1}}, 16'h8001};

  integer n;

  // DELAY LINES
  reg signed [IN_W-1:0] hb_side_i[0:TAPS-1];
  reg signed [IN_W-1:0] hb_side_q[0:TAPS-1];
  reg signed [IN_W-1:0] hb_centre_i[0:K-1];
  reg signed [IN_W-1:0] hb_centre_q[0:K-1];

  wire hb_side_in = in_valid && !in_centre;
  wire hb_centre_in = in_valid && in_centre;

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < TAPS; n = n + 1) begin
        hb_side_i[n] <= {IN_W{1'b0}};
        hb_side_q[n] <= {IN_W{1'b0}};
      end
    end else if (hb_side_in) begin
      hb_side_i[0] <= in_i;
      hb_side_q[0] <= in_q;
      for (n = 1; n < TAPS; n = n + 1) begin
        hb_side_i[n] <= hb_side_i[n-1];
        hb_side_q[n] <= hb_side_q[n-1];
      end
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < K; n = n + 1) begin
        hb_centre_i[n] <= {IN_W{1'b0}};
        hb_centre_q[n] <= {IN_W{1'b0}};
      end
    end else if (hb_centre_in) begin
      hb_centre_i[0] <= in_i;
      hb_centre_q[0] <= in_q;
      for (n = 1; n < K; n = n + 1) begin
        hb_centre_i[n] <= hb_centre_i[n-1];
        hb_centre_q[n] <= hb_centre_q[n-1];
      end
    end
  end

  // SLOT SEQUENCE
  // The side line shifts once per output, and the slots of that output run
  // from the cycle after the shift while the line holds still.
  reg [SLOT_W-1:0] hb_slot;
  reg              hb_primed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_slot   <= {SLOT_W{1'b0}};
      hb_primed <= 1'b0;
    end else if (hb_side_in) begin
      hb_slot   <= {SLOT_W{1'b0}};
      hb_primed <= 1'b1;
    end else begin
      hb_slot <= hb_slot + 1'b1;
    end
  end

  wire hb_active;

  generate
    if (SLOTS == PERIOD) begin : g_busy
      assign hb_active = hb_primed;
    end else begin : g_idle
      assign hb_active = hb_primed && (hb_slot <= SLOT_LAST);
    end
  endgenerate
  wire hb_first = hb_active && (hb_slot == {SLOT_W{1'b0}});
  wire hb_last = hb_active && (hb_slot == SLOT_LAST);

  // {active, first, last} per pipeline stage, index 0 is stage 1
  reg [2:0] hb_flags[0:FLAG_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < FLAG_DEPTH; n = n + 1) hb_flags[n] <= 3'b000;
    end else begin
      hb_flags[0] <= {hb_active, hb_first, hb_last};
      for (n = 1; n < FLAG_DEPTH; n = n + 1) hb_flags[n] <= hb_flags[n-1];
    end
  end

  // PRE-ADD AND MULTIPLY
  reg signed  [ PRE_W-1:0] hb_pre_i_s1 [0:MULS-1];
  reg signed  [ PRE_W-1:0] hb_pre_q_s1 [0:MULS-1];
  reg signed  [COEF_W-1:0] hb_coef_s1  [0:MULS-1];
  reg signed  [PROD_W-1:0] hb_prod_i_s2[0:MULS-1];
  reg signed  [PROD_W-1:0] hb_prod_q_s2[0:MULS-1];
  wire signed [ ACC_W-1:0] hb_term_i   [0:4*N1-1];
  wire signed [ ACC_W-1:0] hb_term_q   [0:4*N1-1];

  genvar m;
  genvar s;
  generate
    for (m = 0; m < MULS; m = m + 1) begin : g_mul
      // Each slot reads two fixed taps, so the read is a PERIOD-way select of
      // named taps instead of an index into the whole line. Pairs past K carry
      // a zero coefficient and read a valid tap. Slots past SLOTS are idle.
      wire signed [  IN_W-1:0] tap_new_i[0:PERIOD-1];
      wire signed [  IN_W-1:0] tap_new_q[0:PERIOD-1];
      wire signed [  IN_W-1:0] tap_old_i[0:PERIOD-1];
      wire signed [  IN_W-1:0] tap_old_q[0:PERIOD-1];
      wire signed [COEF_W-1:0] slot_coef[0:PERIOD-1];

      for (s = 0; s < PERIOD; s = s + 1) begin : g_slot
        localparam integer PAIR = m * SLOTS + ((s < SLOTS) ? s : 0);
        localparam integer PAIR_USED = (PAIR > K - 1) ? K - 1 : PAIR;
        localparam integer TAP_NEW = K - 1 - PAIR_USED;
        localparam integer TAP_OLD = K + PAIR_USED;

        assign tap_new_i[s] = hb_side_i[TAP_NEW];
        assign tap_new_q[s] = hb_side_q[TAP_NEW];
        assign tap_old_i[s] = hb_side_i[TAP_OLD];
        assign tap_old_q[s] = hb_side_q[TAP_OLD];
        assign slot_coef[s] = (s < SLOTS) ? COEF[PAIR*COEF_W+:COEF_W] : {COEF_W{1'b0}};
      end

      always @(posedge clk) begin
        if (clear) begin
          hb_pre_i_s1[m] <= {PRE_W{1'b0}};
          hb_pre_q_s1[m] <= {PRE_W{1'b0}};
        end else if (hb_active) begin
          hb_pre_i_s1[m] <= tap_new_i[hb_slot] + tap_old_i[hb_slot];
          hb_pre_q_s1[m] <= tap_new_q[hb_slot] + tap_old_q[hb_slot];
        end
      end

      always @(posedge clk) begin
        if (hb_active) hb_coef_s1[m] <= slot_coef[hb_slot];
      end

      always @(posedge clk) begin
        if (clear) begin
          hb_prod_i_s2[m] <= {PROD_W{1'b0}};
          hb_prod_q_s2[m] <= {PROD_W{1'b0}};
        end else if (hb_flags[0][2]) begin
          hb_prod_i_s2[m] <= hb_pre_i_s1[m] * hb_coef_s1[m];
          hb_prod_q_s2[m] <= hb_pre_q_s1[m] * hb_coef_s1[m];
        end
      end
    end

    for (m = 0; m < 4 * N1; m = m + 1) begin : g_term
      if (m < MULS) begin : g_used
        assign hb_term_i[m] = {{(ACC_W - PROD_W) {hb_prod_i_s2[m][PROD_W-1]}}, hb_prod_i_s2[m]};
        assign hb_term_q[m] = {{(ACC_W - PROD_W) {hb_prod_q_s2[m][PROD_W-1]}}, hb_prod_q_s2[m]};
      end else begin : g_pad
        assign hb_term_i[m] = {ACC_W{1'b0}};
        assign hb_term_q[m] = {ACC_W{1'b0}};
      end
    end
  endgenerate

  // ADDER TREE
  // Four terms per level, two adds deep.
  wire signed [ACC_W-1:0] hb_tree_i;
  wire signed [ACC_W-1:0] hb_tree_q;

  generate
    if (LEVELS == 0) begin : g_tree0
      assign hb_tree_i = hb_term_i[0];
      assign hb_tree_q = hb_term_q[0];
    end else begin : g_tree
      reg signed [ACC_W-1:0] lvl1_i[0:N1-1];
      reg signed [ACC_W-1:0] lvl1_q[0:N1-1];

      always @(posedge clk) begin
        for (n = 0; n < N1; n = n + 1) begin
          if (clear) begin
            lvl1_i[n] <= {ACC_W{1'b0}};
            lvl1_q[n] <= {ACC_W{1'b0}};
          end else if (hb_flags[1][2]) begin
            lvl1_i[n] <= (hb_term_i[4*n] + hb_term_i[4*n+1]) + (hb_term_i[4*n+2] + hb_term_i[4*n+3]);
            lvl1_q[n] <= (hb_term_q[4*n] + hb_term_q[4*n+1]) + (hb_term_q[4*n+2] + hb_term_q[4*n+3]);
          end
        end
      end

      if (LEVELS == 1) begin : g_out1
        assign hb_tree_i = lvl1_i[0];
        assign hb_tree_q = lvl1_q[0];
      end else begin : g_up2
        wire signed [ACC_W-1:0] pad1_i[0:4*N2-1];
        wire signed [ACC_W-1:0] pad1_q[0:4*N2-1];
        reg signed  [ACC_W-1:0] lvl2_i[  0:N2-1];
        reg signed  [ACC_W-1:0] lvl2_q[  0:N2-1];

        for (m = 0; m < 4 * N2; m = m + 1) begin : g_pad1
          if (m < N1) begin : g_used
            assign pad1_i[m] = lvl1_i[m];
            assign pad1_q[m] = lvl1_q[m];
          end else begin : g_zero
            assign pad1_i[m] = {ACC_W{1'b0}};
            assign pad1_q[m] = {ACC_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          for (n = 0; n < N2; n = n + 1) begin
            if (clear) begin
              lvl2_i[n] <= {ACC_W{1'b0}};
              lvl2_q[n] <= {ACC_W{1'b0}};
            end else if (hb_flags[2][2]) begin
              lvl2_i[n] <= (pad1_i[4*n] + pad1_i[4*n+1]) + (pad1_i[4*n+2] + pad1_i[4*n+3]);
              lvl2_q[n] <= (pad1_q[4*n] + pad1_q[4*n+1]) + (pad1_q[4*n+2] + pad1_q[4*n+3]);
            end
          end
        end

        if (LEVELS == 2) begin : g_out2
          assign hb_tree_i = lvl2_i[0];
          assign hb_tree_q = lvl2_q[0];
        end else begin : g_up3
          // Three levels cover up to 64 multipliers.
          wire signed [ACC_W-1:0] pad2_i [0:4*N3-1];
          wire signed [ACC_W-1:0] pad2_q [0:4*N3-1];
          reg signed  [ACC_W-1:0] lvl3_i;
          reg signed  [ACC_W-1:0] lvl3_q;

          for (m = 0; m < 4 * N3; m = m + 1) begin : g_pad2
            if (m < N2) begin : g_used
              assign pad2_i[m] = lvl2_i[m];
              assign pad2_q[m] = lvl2_q[m];
            end else begin : g_zero
              assign pad2_i[m] = {ACC_W{1'b0}};
              assign pad2_q[m] = {ACC_W{1'b0}};
            end
          end

          always @(posedge clk) begin
            if (clear) begin
              lvl3_i <= {ACC_W{1'b0}};
              lvl3_q <= {ACC_W{1'b0}};
            end else if (hb_flags[3][2]) begin
              lvl3_i <= (pad2_i[0] + pad2_i[1]) + (pad2_i[2] + pad2_i[3]);
              lvl3_q <= (pad2_q[0] + pad2_q[1]) + (pad2_q[2] + pad2_q[3]);
            end
          end

          assign hb_tree_i = lvl3_i;
          assign hb_tree_q = lvl3_q;
        end
      end
    end
  endgenerate

  // CENTRE TAP
  // The centre sample is taken in slot 0, before the next centre sample can
  // shift the line, and travels beside the products to the accumulator.
  reg signed [IN_W-1:0] hb_ctr_i[0:FLAG_DEPTH-1];
  reg signed [IN_W-1:0] hb_ctr_q[0:FLAG_DEPTH-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < FLAG_DEPTH; n = n + 1) begin
        hb_ctr_i[n] <= {IN_W{1'b0}};
        hb_ctr_q[n] <= {IN_W{1'b0}};
      end
    end else begin
      if (hb_first) begin
        hb_ctr_i[0] <= hb_centre_i[K-1];
        hb_ctr_q[0] <= hb_centre_q[K-1];
      end
      for (n = 1; n < FLAG_DEPTH; n = n + 1) begin
        hb_ctr_i[n] <= hb_ctr_i[n-1];
        hb_ctr_q[n] <= hb_ctr_q[n-1];
      end
    end
  end

  wire signed [ACC_W-1:0] hb_ctr_term_i = {
    {(ACC_W - IN_W) {hb_ctr_i[FLAG_DEPTH-1][IN_W-1]}}, hb_ctr_i[FLAG_DEPTH-1]
  } <<< (COEF_FRAC - 1);
  wire signed [ACC_W-1:0] hb_ctr_term_q = {
    {(ACC_W - IN_W) {hb_ctr_q[FLAG_DEPTH-1][IN_W-1]}}, hb_ctr_q[FLAG_DEPTH-1]
  } <<< (COEF_FRAC - 1);

  // ACCUMULATE
  wire [2:0] hb_flags_acc = hb_flags[FLAG_DEPTH-1];
  reg signed [ACC_W-1:0] hb_acc_i;
  reg signed [ACC_W-1:0] hb_acc_q;
  reg hb_done;

  always @(posedge clk) begin
    if (clear) begin
      hb_acc_i <= {ACC_W{1'b0}};
      hb_acc_q <= {ACC_W{1'b0}};
    end else if (hb_flags_acc[1]) begin
      hb_acc_i <= hb_tree_i + (hb_ctr_term_i + ROUND);
      hb_acc_q <= hb_tree_q + (hb_ctr_term_q + ROUND);
    end else if (hb_flags_acc[2]) begin
      hb_acc_i <= hb_acc_i + hb_tree_i;
      hb_acc_q <= hb_acc_q + hb_tree_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_done   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      hb_done   <= hb_flags_acc[0];
      out_valid <= hb_done;
    end
  end

  // ROUND AND SATURATE
  wire signed [ACC_W-SHIFT-1:0] hb_res_i = hb_acc_i[ACC_W-1:SHIFT];
  wire signed [ACC_W-SHIFT-1:0] hb_res_q = hb_acc_q[ACC_W-1:SHIFT];
  reg signed  [           15:0] hb_out_i;
  reg signed  [           15:0] hb_out_q;

  always @(posedge clk) begin
    if (clear) begin
      hb_out_i <= 16'sd0;
      hb_out_q <= 16'sd0;
    end else if (hb_done) begin
      hb_out_i <= (hb_res_i > SAT_HI) ? 16'sd32767 : (hb_res_i < SAT_LO) ? -16'sd32767 : hb_res_i[15:0];
      hb_out_q <= (hb_res_q > SAT_HI) ? 16'sd32767 : (hb_res_q < SAT_LO) ? -16'sd32767 : hb_res_q[15:0];
    end
  end

  // FINE WORD
  generate
    if (WORDS == 1) begin : g_one
      assign out_i = hb_out_i;
      assign out_q = hb_out_q;
    end else begin : g_fine
      // The accumulator was loaded with the rounding constant of word 0, so
      // the difference to the constant of word 1 is taken out before the shift.
      localparam integer FINE_SHIFT = SHIFT - FINE;
      localparam signed [ACC_W-1:0] FINE_ADJ = ROUND - ({{(ACC_W - 1) {1'b0}}, 1'b1} <<< (FINE_SHIFT - 1));
      localparam signed [ACC_W-FINE_SHIFT-1:0] FINE_HI = {
        {(ACC_W - FINE_SHIFT - 16) {1'b0}}, 16'h7fff
      };
      localparam signed [ACC_W-FINE_SHIFT-1:0] FINE_LO = {
        {(ACC_W - FINE_SHIFT - 16) {1'b1}}, 16'h8001
      };

      // The bits below the shift only carry the rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] fine_acc_i = hb_acc_i - FINE_ADJ;
      wire signed [ACC_W-1:0] fine_acc_q = hb_acc_q - FINE_ADJ;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ACC_W-FINE_SHIFT-1:0] fine_res_i = fine_acc_i[ACC_W-1:FINE_SHIFT];
      wire signed [ACC_W-FINE_SHIFT-1:0] fine_res_q = fine_acc_q[ACC_W-1:FINE_SHIFT];
      reg signed [15:0] fine_out_i;
      reg signed [15:0] fine_out_q;

      always @(posedge clk) begin
        if (clear) begin
          fine_out_i <= 16'sd0;
          fine_out_q <= 16'sd0;
        end else if (hb_done) begin
          fine_out_i <= (fine_res_i > FINE_HI) ? 16'sd32767 : (fine_res_i < FINE_LO) ? -16'sd32767 : fine_res_i[15:0];
          fine_out_q <= (fine_res_q > FINE_HI) ? 16'sd32767 : (fine_res_q < FINE_LO) ? -16'sd32767 : fine_res_q[15:0];
        end
      end

      assign out_i = {fine_out_i, hb_out_i};
      assign out_q = {fine_out_q, hb_out_q};
    end
  endgenerate

endmodule
