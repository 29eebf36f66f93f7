// Half-band decimator by two with one constant multiplier per symmetric pair.
module gdf_chz_hb_const #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_W = 18,
    parameter integer COEF_FRAC = 17,
    parameter [2*K*COEF_W-1:0] COEF = {2 * K * COEF_W{1'b0}},
    parameter integer NODES = 1,  // adder tree nodes on every level, leaves included
    parameter [8*NODES-1:0] NODE_W = {8 * NODES{1'b0}},  // register width of each node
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

  // ADDER TREE SHAPE
  // Leaf i of the tree is the product of pair i, and leaf K is the centre tap
  // with the rounding constant. Node j of level l adds nodes 4j to 4j + 3 of
  // level l - 1. Nodes are numbered level by level from the leaves, and
  // NODE_W holds the width of each, from scripts/gen_chz_width.py.
  localparam integer LEAVES = K + 1;
  localparam integer CENTRE = K;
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
  localparam integer ROOT_W = {24'd0, NODE_W[8*(NODES-1)+:8]};
  localparam integer ACC_W = ((ROOT_W > SHIFT + 16) ? ROOT_W : SHIFT + 16) + 1;
  localparam integer CENTRE_W = {24'd0, NODE_W[8*CENTRE+:8]};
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
  // The sums are taken in the second cycle after the shift, so side samples
  // must be at least two cycles apart, as they are in stage A where side and
  // centre samples alternate. The line then needs no snapshot register.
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

  // MULTIPLY AND ADDER TREE
  // Level 0 holds the products, and every level above adds four nodes of
  // the level below, two adds deep. Each register is as wide as the largest
  // value it can hold.
  genvar l;
  genvar j;
  genvar c;

  generate
    for (l = 0; l <= LEVELS; l = l + 1) begin : g_level
      for (j = 0; j < level_count(l); j = j + 1) begin : g_node
        localparam integer W = {24'd0, NODE_W[8*node_index(l, j)+:8]};
        reg signed  [W-1:0] value_i;
        reg signed  [W-1:0] value_q;
        wire signed [W-1:0] sum_i;
        wire signed [W-1:0] sum_q;

        if (l == 0 && j == CENTRE) begin : g_centre
          assign sum_i = hb_ctr_i_s2;
          assign sum_q = hb_ctr_q_s2;
        end else if (l == 0) begin : g_product
          wire signed [W-1:0] factor;
          wire signed [W-1:0] pre_i = {{(W - PRE_W) {hb_pre_i_s1[j][PRE_W-1]}}, hb_pre_i_s1[j]};
          wire signed [W-1:0] pre_q = {{(W - PRE_W) {hb_pre_q_s1[j][PRE_W-1]}}, hb_pre_q_s1[j]};

          // A small coefficient is narrower than its field, and its upper
          // bits are only sign.
          if (W > COEF_W) begin : g_extend
            assign factor = {{(W - COEF_W) {COEF[j*COEF_W+COEF_W-1]}}, COEF[j*COEF_W+:COEF_W]};
          end else begin : g_cut
            assign factor = COEF[j*COEF_W+:W];
          end

          assign sum_i = pre_i * factor;
          assign sum_q = pre_q * factor;
        end else begin : g_sum
          wire signed [W-1:0] operand_i[0:3];
          wire signed [W-1:0] operand_q[0:3];

          for (c = 0; c < 4; c = c + 1) begin : g_operand
            if (4 * j + c < level_count(l - 1)) begin : g_child
              localparam integer CHILD_W = {24'd0, NODE_W[8*node_index(l-1, 4*j+c)+:8]};
              wire signed [CHILD_W-1:0] child_i = g_level[l-1].g_node[4*j+c].value_i;
              wire signed [CHILD_W-1:0] child_q = g_level[l-1].g_node[4*j+c].value_q;
              if (CHILD_W < W) begin : g_extend
                assign operand_i[c] = {{(W - CHILD_W) {child_i[CHILD_W-1]}}, child_i};
                assign operand_q[c] = {{(W - CHILD_W) {child_q[CHILD_W-1]}}, child_q};
              end else begin : g_same
                assign operand_i[c] = child_i;
                assign operand_q[c] = child_q;
              end
            end else begin : g_none
              assign operand_i[c] = {W{1'b0}};
              assign operand_q[c] = {W{1'b0}};
            end
          end

          assign sum_i = (operand_i[0] + operand_i[1]) + (operand_i[2] + operand_i[3]);
          assign sum_q = (operand_q[0] + operand_q[1]) + (operand_q[2] + operand_q[3]);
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
