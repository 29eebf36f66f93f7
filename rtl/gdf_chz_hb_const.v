// Half-band decimator by two with one shift-and-add constant multiplier per symmetric pair.
module gdf_chz_hb_const #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_FRAC = 17,
    parameter integer LEAVES = 2,  // terms and the centre tap
    parameter integer NODES = 3,  // tree nodes on every level, leaves included
    parameter [40*(LEAVES-1)-1:0] TERM = {40 * (LEAVES - 1) {1'b0}},
    parameter [32*NODES-1:0] NODE = {32 * NODES{1'b0}},
    parameter integer WORDS = 1,  // output words per rail, word 1 above word 0
    parameter integer FINE = 0  // extra fraction bits of word 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire                       in_centre,
    input  wire signed [    IN_W-1:0] in_i,
    input  wire signed [    IN_W-1:0] in_q,
    output reg                        out_valid,
    output wire        [16*WORDS-1:0] out_i,
    output wire        [16*WORDS-1:0] out_q
);

  // TABLE
  // Leaf t of the adder tree is term t, a part of one coefficient of at most
  // four canonical signed digits, and the last leaf is the centre tap with
  // the rounding constant. Term field t holds the pair in bits 7:0 and digit
  // d in bits 8d+15:8d+8 as {present, negative, 0, position}. Nodes are
  // numbered level by level from the leaves, and node field n holds:
  //   7:0    width
  //   8      stored negated, because every operand is negative
  //   9      first sum subtracts its second operand
  //   10     second sum subtracts its second operand
  //   11     the second sum is subtracted
  //   4k+14:4k+12  operand in place k (a digit or a child), 4 for none
  localparam integer CENTRE = LEAVES - 1;
  localparam integer PRE_W = IN_W + 1;

  function integer level_count;
    input integer level;
    integer below;
    begin
      level_count = LEAVES;
      for (below = 0; below < level; below = below + 1) level_count = (level_count + 3) / 4;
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

  function integer node_index;
    input integer level;
    input integer node;
    integer below;
    begin
      node_index = node;
      for (below = 0; below < level; below = below + 1)
      node_index = node_index + level_count(below);
    end
  endfunction

  localparam integer LEVELS = levels(LEAVES);
  localparam integer FLAG_DEPTH = 4 + LEVELS;
  localparam integer ROOT_W = {24'd0, NODE[32*(NODES-1)+:8]};
  localparam integer ACC_W = ((ROOT_W > SHIFT + 16) ? ROOT_W : SHIFT + 16) + 1;
  localparam integer CENTRE_W = {24'd0, NODE[32*CENTRE+:8]};
  localparam signed [ACC_W-1:0] ROUND = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
  localparam signed [ACC_W-SHIFT-1:0] SAT_HI = {{(ACC_W - SHIFT - 16) {1'b0}}, 16'h7fff};
  localparam signed [ACC_W-SHIFT-1:0] SAT_LO = {{(ACC_W - SHIFT - 16) {1'b1}}, 16'h8001};

  integer n;

  // DELAY LINES
  reg signed [IN_W-1:0] hb_side_i[0:2*K-1];
  reg signed [IN_W-1:0] hb_side_q[0:2*K-1];
  reg signed [IN_W-1:0] hb_centre_i[0:K-1];
  reg signed [IN_W-1:0] hb_centre_q[0:K-1];

  wire hb_side_in = in_valid && !in_centre;
  wire hb_centre_in = in_valid && in_centre;

  always @(posedge clk) begin
    if (hb_side_in) begin
      hb_side_i[0] <= in_i;
      hb_side_q[0] <= in_q;
      for (n = 1; n < 2 * K; n = n + 1) begin
        hb_side_i[n] <= hb_side_i[n-1];
        hb_side_q[n] <= hb_side_q[n-1];
      end
    end
  end

  always @(posedge clk) begin
    if (hb_centre_in) begin
      hb_centre_i[0] <= in_i;
      hb_centre_q[0] <= in_q;
      for (n = 1; n < K; n = n + 1) begin
        hb_centre_i[n] <= hb_centre_i[n-1];
        hb_centre_q[n] <= hb_centre_q[n-1];
      end
    end
  end

  // STROBES
  // Bit 0 is set in the cycle after the side line shifts, and the root of
  // the adder tree holds the output sum while the last bit is set.
  reg [FLAG_DEPTH-1:0] hb_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_flags  <= {FLAG_DEPTH{1'b0}};
      out_valid <= 1'b0;
    end else begin
      hb_flags  <= {hb_flags[FLAG_DEPTH-2:0], hb_side_in};
      out_valid <= hb_flags[FLAG_DEPTH-1];
    end
  end

  // PRE-ADD
  // The sums are taken in the second cycle after the shift, which is still
  // before the next side sample can arrive, so the line needs no snapshot.
  reg signed [PRE_W-1:0] hb_pre_i_s1[0:K-1];
  reg signed [PRE_W-1:0] hb_pre_q_s1[0:K-1];

  always @(posedge clk) begin
    for (n = 0; n < K; n = n + 1) begin
      hb_pre_i_s1[n] <= hb_side_i[K-1-n] + hb_side_i[K+n];
      hb_pre_q_s1[n] <= hb_side_q[K-1-n] + hb_side_q[K+n];
    end
  end

  // CENTRE TAP
  // The centre sample is taken in the cycle after the shift, before the next
  // centre sample moves the line, and the rounding constant is added to it.
  reg signed [    IN_W-1:0] hb_ctr_i_s1;
  reg signed [    IN_W-1:0] hb_ctr_q_s1;
  reg signed [CENTRE_W-1:0] hb_ctr_i_s2;
  reg signed [CENTRE_W-1:0] hb_ctr_q_s2;

  always @(posedge clk) begin
    if (hb_flags[0]) begin
      hb_ctr_i_s1 <= hb_centre_i[K-1];
      hb_ctr_q_s1 <= hb_centre_q[K-1];
    end
  end

  always @(posedge clk) begin
    hb_ctr_i_s2 <= ({{(CENTRE_W - IN_W) {hb_ctr_i_s1[IN_W-1]}}, hb_ctr_i_s1} <<< (COEF_FRAC - 1)) +
        ROUND[CENTRE_W-1:0];
    hb_ctr_q_s2 <= ({{(CENTRE_W - IN_W) {hb_ctr_q_s1[IN_W-1]}}, hb_ctr_q_s1} <<< (COEF_FRAC - 1)) +
        ROUND[CENTRE_W-1:0];
  end

  // CONSTANT MULTIPLY AND ADDER TREE
  // Level 0 holds the registered terms, and every level above adds four
  // nodes of the level below, two adds deep. Operands are ordered so that a
  // sum never starts with a negated operand, and a node whose leaves are all
  // negative is stored negated instead.
  genvar l;
  genvar j;
  genvar d;

  generate
    for (l = 0; l <= LEVELS; l = l + 1) begin : g_level
      for (j = 0; j < level_count(l); j = j + 1) begin : g_node
        localparam integer INDEX = node_index(l, j);
        localparam [31:0] FIELD = NODE[32*INDEX+:32];
        localparam integer W = {24'd0, FIELD[7:0]};
        reg signed  [W-1:0] value_i;
        reg signed  [W-1:0] value_q;
        wire signed [W-1:0] sum_i;
        wire signed [W-1:0] sum_q;

        if (l == 0 && j == CENTRE) begin : g_centre
          assign sum_i = hb_ctr_i_s2;
          assign sum_q = hb_ctr_q_s2;
        end else begin : g_add
          localparam [39:0] DIGITS = (l == 0) ? TERM[40*j+:40] : 40'd0;
          localparam integer PAIR = {24'd0, DIGITS[7:0]};
          localparam integer A = {29'd0, FIELD[14:12]};
          localparam integer B = {29'd0, FIELD[18:16]};
          localparam integer C = {29'd0, FIELD[22:20]};
          localparam integer D = {29'd0, FIELD[26:24]};
          wire signed [W-1:0] operand_i[0:4];
          wire signed [W-1:0] operand_q[0:4];
          wire signed [W-1:0] low_i;
          wire signed [W-1:0] low_q;
          wire signed [W-1:0] high_i;
          wire signed [W-1:0] high_q;

          assign operand_i[4] = {W{1'b0}};
          assign operand_q[4] = {W{1'b0}};

          for (d = 0; d < 4; d = d + 1) begin : g_operand
            if (l == 0) begin : g_digit
              // the pre-added pair shifted to digit d of the term
              localparam integer POSITION = {27'd0, DIGITS[8*d+8+:5]};
              if (!DIGITS[8*d+15]) begin : g_skip
                assign operand_i[d] = {W{1'b0}};
                assign operand_q[d] = {W{1'b0}};
              end else begin : g_shift
                assign operand_i[d] = {{(W - PRE_W) {hb_pre_i_s1[PAIR][PRE_W-1]}}, hb_pre_i_s1[PAIR]} <<< POSITION;
                assign operand_q[d] = {{(W - PRE_W) {hb_pre_q_s1[PAIR][PRE_W-1]}}, hb_pre_q_s1[PAIR]} <<< POSITION;
              end
            end else if (4 * j + d < level_count(l - 1)) begin : g_child
              localparam integer CHILD_W = {24'd0, NODE[32*node_index(l-1, 4*j+d)+:8]};
              wire signed [CHILD_W-1:0] child_i = g_level[l-1].g_node[4*j+d].value_i;
              wire signed [CHILD_W-1:0] child_q = g_level[l-1].g_node[4*j+d].value_q;
              if (CHILD_W < W) begin : g_extend
                assign operand_i[d] = {{(W - CHILD_W) {child_i[CHILD_W-1]}}, child_i};
                assign operand_q[d] = {{(W - CHILD_W) {child_q[CHILD_W-1]}}, child_q};
              end else begin : g_same
                assign operand_i[d] = child_i;
                assign operand_q[d] = child_q;
              end
            end else begin : g_none
              assign operand_i[d] = {W{1'b0}};
              assign operand_q[d] = {W{1'b0}};
            end
          end

          if (FIELD[9]) begin : g_low_sub
            assign low_i = operand_i[A] - operand_i[B];
            assign low_q = operand_q[A] - operand_q[B];
          end else begin : g_low_add
            assign low_i = operand_i[A] + operand_i[B];
            assign low_q = operand_q[A] + operand_q[B];
          end

          if (FIELD[10]) begin : g_high_sub
            assign high_i = operand_i[C] - operand_i[D];
            assign high_q = operand_q[C] - operand_q[D];
          end else begin : g_high_add
            assign high_i = operand_i[C] + operand_i[D];
            assign high_q = operand_q[C] + operand_q[D];
          end

          if (FIELD[11]) begin : g_top_sub
            assign sum_i = low_i - high_i;
            assign sum_q = low_q - high_q;
          end else begin : g_top_add
            assign sum_i = low_i + high_i;
            assign sum_q = low_q + high_q;
          end
        end

        always @(posedge clk) begin
          value_i <= sum_i;
          value_q <= sum_q;
        end
      end
    end
  endgenerate

  // ROUND AND SATURATE
  wire signed [ACC_W-1:0] hb_acc_i = {
    {(ACC_W - ROOT_W) {g_level[LEVELS].g_node[0].value_i[ROOT_W-1]}},
    g_level[LEVELS].g_node[0].value_i
  };
  wire signed [ACC_W-1:0] hb_acc_q = {
    {(ACC_W - ROOT_W) {g_level[LEVELS].g_node[0].value_q[ROOT_W-1]}},
    g_level[LEVELS].g_node[0].value_q
  };
  wire signed [ACC_W-SHIFT-1:0] hb_res_i = hb_acc_i[ACC_W-1:SHIFT];
  wire signed [ACC_W-SHIFT-1:0] hb_res_q = hb_acc_q[ACC_W-1:SHIFT];
  wire hb_done = hb_flags[FLAG_DEPTH-1];
  reg signed [15:0] hb_out_i;
  reg signed [15:0] hb_out_q;

  always @(posedge clk) begin
    if (hb_done) begin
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
      // The root was loaded with the rounding constant of word 0, so the
      // difference to the constant of word 1 is taken out before the shift.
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
        if (hb_done) begin
          fine_out_i <= (fine_res_i > FINE_HI) ? 16'sd32767 : (fine_res_i < FINE_LO) ? -16'sd32767 : fine_res_i[15:0];
          fine_out_q <= (fine_res_q > FINE_HI) ? 16'sd32767 : (fine_res_q < FINE_LO) ? -16'sd32767 : fine_res_q[15:0];
        end
      end

      assign out_i = {fine_out_i, hb_out_i};
      assign out_q = {fine_out_q, hb_out_q};
    end
  endgenerate

endmodule
