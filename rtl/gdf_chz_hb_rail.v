// One rail of the time-shared half-band stage: delay lines, pre-add, multipliers, adder tree and accumulator.
module gdf_chz_hb_rail #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer PERIOD = 2,  // cycles per output, a power of two
    parameter integer MULS = 1,  // multipliers per rail
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_W = 18,
    parameter integer COEF_FRAC = 17,
    parameter [2*K*COEF_W-1:0] COEF = {2 * K * COEF_W{1'b0}},
    parameter integer WORDS = 1,  // output words, word 1 above word 0
    parameter integer FINE = 0  // extra fraction bits of word 1
) (
    input  wire                            clk,
    input  wire                            clear,
    input  wire                            in_valid,
    input  wire                            in_centre,
    input  wire signed [         IN_W-1:0] in,
    input  wire        [clog2(PERIOD)-1:0] slot,
    input  wire                            active,
    input  wire                            first,
    input  wire        [ levels(MULS)+1:0] stage_active,  // bit n for pipeline stage n + 1
    input  wire                            acc_first,
    input  wire                            done,
    output wire        [     16*WORDS-1:0] out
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
  localparam integer PRE_W = IN_W + 1;
  localparam integer PROD_W = PRE_W + COEF_W;
  localparam integer ACC_W = PROD_W + clog2(K) + 2;
  localparam integer TAPS = 2 * K;
  localparam integer N1 = (MULS + 3) / 4;
  localparam integer N2 = (N1 + 3) / 4;
  localparam integer N3 = (N2 + 3) / 4;
  localparam integer FLAG_DEPTH = 2 + LEVELS;
  localparam signed [ACC_W-1:0] ROUND = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);

  integer n;

  // DELAY LINES
  reg signed [IN_W-1:0] hb_side  [0:TAPS-1];
  reg signed [IN_W-1:0] hb_centre[   0:K-1];

  wire hb_side_in = in_valid && !in_centre;
  wire hb_centre_in = in_valid && in_centre;

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < TAPS; n = n + 1) hb_side[n] <= {IN_W{1'b0}};
    end else if (hb_side_in) begin
      hb_side[0] <= in;
      for (n = 1; n < TAPS; n = n + 1) hb_side[n] <= hb_side[n-1];
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < K; n = n + 1) hb_centre[n] <= {IN_W{1'b0}};
    end else if (hb_centre_in) begin
      hb_centre[0] <= in;
      for (n = 1; n < K; n = n + 1) hb_centre[n] <= hb_centre[n-1];
    end
  end

  // PRE-ADD AND MULTIPLY
  reg signed  [ PRE_W-1:0] hb_pre_s1 [0:MULS-1];
  reg signed  [PROD_W-1:0] hb_prod_s2[0:MULS-1];
  wire signed [ ACC_W-1:0] hb_term   [0:4*N1-1];

  genvar m;
  genvar s;
  generate
    for (m = 0; m < MULS; m = m + 1) begin : g_mul
      // Each slot reads two fixed taps, so the read is a PERIOD-way select of
      // named taps instead of an index into the whole line. Pairs past K carry
      // a zero coefficient and read a valid tap. Slots past SLOTS are idle.
      // The coefficient schedule stays beside the multiplier, so that the
      // register bits that every slot of a multiplier holds alike map to constants.
      wire signed [  IN_W-1:0] tap_new  [0:PERIOD-1];
      wire signed [  IN_W-1:0] tap_old  [0:PERIOD-1];
      wire signed [COEF_W-1:0] slot_coef[0:PERIOD-1];
      reg signed  [COEF_W-1:0] factor;

      for (s = 0; s < PERIOD; s = s + 1) begin : g_slot
        localparam integer PAIR = m * SLOTS + ((s < SLOTS) ? s : 0);
        localparam integer PAIR_USED = (PAIR > K - 1) ? K - 1 : PAIR;
        localparam integer TAP_NEW = K - 1 - PAIR_USED;
        localparam integer TAP_OLD = K + PAIR_USED;

        assign tap_new[s]   = hb_side[TAP_NEW];
        assign tap_old[s]   = hb_side[TAP_OLD];
        assign slot_coef[s] = (s < SLOTS) ? COEF[PAIR*COEF_W+:COEF_W] : {COEF_W{1'b0}};
      end

      always @(posedge clk) begin
        if (clear) begin
          hb_pre_s1[m] <= {PRE_W{1'b0}};
        end else if (active) begin
          hb_pre_s1[m] <= tap_new[slot] + tap_old[slot];
        end
      end

      always @(posedge clk) begin
        if (active) factor <= slot_coef[slot];
      end

      always @(posedge clk) begin
        if (clear) begin
          hb_prod_s2[m] <= {PROD_W{1'b0}};
        end else if (stage_active[0]) begin
          hb_prod_s2[m] <= hb_pre_s1[m] * factor;
        end
      end
    end

    for (m = 0; m < 4 * N1; m = m + 1) begin : g_term
      if (m < MULS) begin : g_used
        assign hb_term[m] = {{(ACC_W - PROD_W) {hb_prod_s2[m][PROD_W-1]}}, hb_prod_s2[m]};
      end else begin : g_pad
        assign hb_term[m] = {ACC_W{1'b0}};
      end
    end
  endgenerate

  // ADDER TREE
  // Four terms per level, two adds deep.
  wire signed [ACC_W-1:0] hb_tree;

  generate
    if (LEVELS == 0) begin : g_tree0
      assign hb_tree = hb_term[0];
    end else begin : g_tree
      reg signed [ACC_W-1:0] lvl1[0:N1-1];

      always @(posedge clk) begin
        for (n = 0; n < N1; n = n + 1) begin
          if (clear) begin
            lvl1[n] <= {ACC_W{1'b0}};
          end else if (stage_active[1]) begin
            lvl1[n] <= (hb_term[4*n] + hb_term[4*n+1]) + (hb_term[4*n+2] + hb_term[4*n+3]);
          end
        end
      end

      if (LEVELS == 1) begin : g_out1
        assign hb_tree = lvl1[0];
      end else begin : g_up2
        wire signed [ACC_W-1:0] pad1[0:4*N2-1];
        reg signed  [ACC_W-1:0] lvl2[  0:N2-1];

        for (m = 0; m < 4 * N2; m = m + 1) begin : g_pad1
          if (m < N1) begin : g_used
            assign pad1[m] = lvl1[m];
          end else begin : g_zero
            assign pad1[m] = {ACC_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          for (n = 0; n < N2; n = n + 1) begin
            if (clear) begin
              lvl2[n] <= {ACC_W{1'b0}};
            end else if (stage_active[2]) begin
              lvl2[n] <= (pad1[4*n] + pad1[4*n+1]) + (pad1[4*n+2] + pad1[4*n+3]);
            end
          end
        end

        if (LEVELS == 2) begin : g_out2
          assign hb_tree = lvl2[0];
        end else begin : g_up3
          // Three levels cover up to 64 multipliers.
          wire signed [ACC_W-1:0] pad2 [0:4*N3-1];
          reg signed  [ACC_W-1:0] lvl3;

          for (m = 0; m < 4 * N3; m = m + 1) begin : g_pad2
            if (m < N2) begin : g_used
              assign pad2[m] = lvl2[m];
            end else begin : g_zero
              assign pad2[m] = {ACC_W{1'b0}};
            end
          end

          always @(posedge clk) begin
            if (clear) begin
              lvl3 <= {ACC_W{1'b0}};
            end else if (stage_active[3]) begin
              lvl3 <= (pad2[0] + pad2[1]) + (pad2[2] + pad2[3]);
            end
          end

          assign hb_tree = lvl3;
        end
      end
    end
  endgenerate

  // CENTRE TAP
  // The centre sample is taken in slot 0, before the next centre sample can
  // shift the line, and travels beside the products to the accumulator.
  reg signed [IN_W-1:0] hb_ctr[0:FLAG_DEPTH-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < FLAG_DEPTH; n = n + 1) hb_ctr[n] <= {IN_W{1'b0}};
    end else begin
      if (first) hb_ctr[0] <= hb_centre[K-1];
      for (n = 1; n < FLAG_DEPTH; n = n + 1) hb_ctr[n] <= hb_ctr[n-1];
    end
  end

  wire signed [ACC_W-1:0] hb_ctr_term = {
    {(ACC_W - IN_W) {hb_ctr[FLAG_DEPTH-1][IN_W-1]}}, hb_ctr[FLAG_DEPTH-1]
  } <<< (COEF_FRAC - 1);

  // ACCUMULATE
  reg signed [ACC_W-1:0] hb_acc;

  always @(posedge clk) begin
    if (clear) begin
      hb_acc <= {ACC_W{1'b0}};
    end else if (acc_first) begin
      hb_acc <= hb_tree + (hb_ctr_term + ROUND);
    end else if (stage_active[FLAG_DEPTH-1]) begin
      hb_acc <= hb_acc + hb_tree;
    end
  end

  // ROUND AND SATURATE
  gdf_chz_hb_round #(
      .ACC_W(ACC_W),
      .SHIFT(SHIFT),
      .WORDS(WORDS),
      .FINE (FINE)
  ) u_round (
      .clk  (clk),
      .clear(clear),
      .done (done),
      .acc  (hb_acc),
      .out  (out)
  );

endmodule
