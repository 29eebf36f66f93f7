// Constant products and one subtree of the adder tree of the constant-multiplier half-band stage, one rail.
module gdf_chz_hb_const_sum #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer IN_W = 16,
    parameter integer COEF_W = 18,
    parameter [2*K*COEF_W-1:0] COEF = {2 * K * COEF_W{1'b0}},
    parameter integer NODES = 1,  // adder tree nodes on every level, leaves included
    parameter [8*NODES-1:0] NODE_W = {8 * NODES{1'b0}},  // register width of each node
    parameter integer TOP_LEVEL = 0,  // level of the subtree root
    parameter integer TOP_NODE = 0,  // node of the subtree root on its level
    parameter integer PAIRS = 1,  // pairs among the leaves of the subtree, at least one
    parameter integer CENTRE_W = 34,  // width of the centre-tap leaf
    parameter integer ROOT_W = 40  // width of the root of the whole tree
) (
    input wire clk,
    input wire [PAIRS*(IN_W+1)-1:0] pre,  // pre-added pairs of the subtree, first pair lowest
    // Only the last subtree holds the centre-tap leaf.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire signed [CENTRE_W-1:0] centre,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire signed [ROOT_W-1:0] sum  // subtree root, extended to the root width
);

  // ADDER TREE SHAPE
  // Leaf i of the whole tree is the product of pair i, and leaf K is the
  // centre tap with the rounding constant. Node j of level l adds nodes 4j to
  // 4j + 3 of level l - 1. Nodes are numbered level by level from the leaves,
  // and NODE_W holds the width of each, from scripts/gen_chz_width.py. This
  // module holds the nodes below node TOP_NODE of level TOP_LEVEL.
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

  // First node of the subtree on a level, and its count of nodes there
  function integer first_node;
    input integer level;
    begin
      first_node = TOP_NODE << (2 * (TOP_LEVEL - level));
    end
  endfunction

  function integer node_count;
    input integer level;
    integer last;
    begin
      last = (TOP_NODE + 1) << (2 * (TOP_LEVEL - level));
      if (last > level_count(level)) last = level_count(level);
      node_count = last - first_node(level);
    end
  endfunction

  localparam integer FIRST_PAIR = first_node(0);
  localparam integer TOP_W = {24'd0, NODE_W[8*node_index(TOP_LEVEL, TOP_NODE)+:8]};

  // MULTIPLY AND ADDER TREE
  // Level 0 holds the products, and every level above adds four nodes of
  // the level below, two adds deep. Each register is as wide as the largest
  // value it can hold.
  genvar l;
  genvar j;
  genvar c;

  generate
    for (l = 0; l <= TOP_LEVEL; l = l + 1) begin : g_level
      for (j = 0; j < node_count(l); j = j + 1) begin : g_node
        localparam integer NODE = first_node(l) + j;
        localparam integer W = {24'd0, NODE_W[8*node_index(l, NODE)+:8]};
        reg signed  [W-1:0] value;
        wire signed [W-1:0] total;

        if (l == 0 && NODE == CENTRE) begin : g_centre
          assign total = centre;
        end else if (l == 0) begin : g_product
          wire signed [PRE_W-1:0] pair = pre[PRE_W*(NODE-FIRST_PAIR)+:PRE_W];
          wire signed [W-1:0] factor;
          wire signed [W-1:0] term = {{(W - PRE_W) {pair[PRE_W-1]}}, pair};

          // A small coefficient is narrower than its field, and its upper
          // bits are only sign.
          if (W > COEF_W) begin : g_extend
            assign factor = {
              {(W - COEF_W) {COEF[NODE*COEF_W+COEF_W-1]}}, COEF[NODE*COEF_W+:COEF_W]
            };
          end else begin : g_cut
            assign factor = COEF[NODE*COEF_W+:W];
          end

          assign total = term * factor;
        end else begin : g_sum
          wire signed [W-1:0] operand[0:3];

          for (c = 0; c < 4; c = c + 1) begin : g_operand
            if (4 * j + c < node_count(l - 1)) begin : g_child
              localparam integer CHILD_W = {24'd0, NODE_W[8*node_index(l-1, 4*NODE+c)+:8]};
              wire signed [CHILD_W-1:0] child = g_level[l-1].g_node[4*j+c].value;
              if (CHILD_W < W) begin : g_extend
                assign operand[c] = {{(W - CHILD_W) {child[CHILD_W-1]}}, child};
              end else begin : g_same
                assign operand[c] = child;
              end
            end else begin : g_none
              assign operand[c] = {W{1'b0}};
            end
          end

          assign total = (operand[0] + operand[1]) + (operand[2] + operand[3]);
        end

        always @(posedge clk) value <= total;
      end
    end
  endgenerate

  wire signed [TOP_W-1:0] sum_top = g_level[TOP_LEVEL].g_node[0].value;

  assign sum = {{(ROOT_W - TOP_W) {sum_top[TOP_W-1]}}, sum_top};

endmodule
