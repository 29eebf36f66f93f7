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
    output wire                       out_valid,
    output wire        [16*WORDS-1:0] out_i,
    output wire        [16*WORDS-1:0] out_q
);

  // ADDER TREE SHAPE
  // Leaf i of the tree is the product of pair i, and leaf K is the centre tap
  // with the rounding constant. Node j of level l adds nodes 4j to 4j + 3 of
  // level l - 1. The subtrees below the root are mapped as modules of their
  // own, each a part that is laid out alone.
  localparam integer LEAVES = K + 1;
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

  localparam integer LEVELS = levels(LEAVES);
  localparam integer SUBTREES = level_count(LEVELS - 1);
  localparam integer SPAN = 1 << (2 * (LEVELS - 1));  // leaves of a subtree
  localparam integer ROOT_W = {24'd0, NODE_W[8*(NODES-1)+:8]};
  localparam integer CENTRE_W = {24'd0, NODE_W[8*K+:8]};

  // DELAY LINES AND PRE-ADD
  wire                hb_capture;
  wire [ K*PRE_W-1:0] hb_pre_i;
  wire [ K*PRE_W-1:0] hb_pre_q;
  wire [CENTRE_W-1:0] hb_centre_i;
  wire [CENTRE_W-1:0] hb_centre_q;

  gdf_chz_hb_const_line #(
      .K        (K),
      .IN_W     (IN_W),
      .SHIFT    (SHIFT),
      .COEF_FRAC(COEF_FRAC),
      .CENTRE_W (CENTRE_W)
  ) u_line_i (
      .clk      (clk),
      .in_valid (in_valid),
      .in_centre(in_centre),
      .capture  (hb_capture),
      .in       (in_i),
      .pre      (hb_pre_i),
      .centre   (hb_centre_i)
  );

  gdf_chz_hb_const_line #(
      .K        (K),
      .IN_W     (IN_W),
      .SHIFT    (SHIFT),
      .COEF_FRAC(COEF_FRAC),
      .CENTRE_W (CENTRE_W)
  ) u_line_q (
      .clk      (clk),
      .in_valid (in_valid),
      .in_centre(in_centre),
      .capture  (hb_capture),
      .in       (in_q),
      .pre      (hb_pre_q),
      .centre   (hb_centre_q)
  );

  // PRODUCTS AND SUBTREES
  wire [SUBTREES*ROOT_W-1:0] hb_sum_i;
  wire [SUBTREES*ROOT_W-1:0] hb_sum_q;

  genvar t;
  generate
    for (t = 0; t < SUBTREES; t = t + 1) begin : g_subtree
      localparam integer FIRST = SPAN * t;
      localparam integer LAST = (SPAN * (t + 1) < K) ? SPAN * (t + 1) : K;
      // A subtree of the centre tap alone still takes one pair, which it does not read.
      localparam integer PAIRS = (LAST > FIRST) ? LAST - FIRST : 1;
      localparam integer SLICE = (LAST > FIRST) ? FIRST : 0;

      gdf_chz_hb_const_sum #(
          .K        (K),
          .IN_W     (IN_W),
          .COEF_W   (COEF_W),
          .COEF     (COEF),
          .NODES    (NODES),
          .NODE_W   (NODE_W),
          .TOP_LEVEL(LEVELS - 1),
          .TOP_NODE (t),
          .PAIRS    (PAIRS),
          .CENTRE_W (CENTRE_W),
          .ROOT_W   (ROOT_W)
      ) u_sum_i (
          .clk   (clk),
          .pre   (hb_pre_i[PRE_W*SLICE+:PRE_W*PAIRS]),
          .centre(hb_centre_i),
          .sum   (hb_sum_i[ROOT_W*t+:ROOT_W])
      );

      gdf_chz_hb_const_sum #(
          .K        (K),
          .IN_W     (IN_W),
          .COEF_W   (COEF_W),
          .COEF     (COEF),
          .NODES    (NODES),
          .NODE_W   (NODE_W),
          .TOP_LEVEL(LEVELS - 1),
          .TOP_NODE (t),
          .PAIRS    (PAIRS),
          .CENTRE_W (CENTRE_W),
          .ROOT_W   (ROOT_W)
      ) u_sum_q (
          .clk   (clk),
          .pre   (hb_pre_q[PRE_W*SLICE+:PRE_W*PAIRS]),
          .centre(hb_centre_q),
          .sum   (hb_sum_q[ROOT_W*t+:ROOT_W])
      );
    end
  endgenerate

  // ROOT AND OUTPUT WORDS
  gdf_chz_hb_const_out #(
      .LEVELS  (LEVELS),
      .SUBTREES(SUBTREES),
      .ROOT_W  (ROOT_W),
      .SHIFT   (SHIFT),
      .WORDS   (WORDS),
      .FINE    (FINE)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_centre(in_centre),
      .capture  (hb_capture),
      .sum_i    (hb_sum_i),
      .sum_q    (hb_sum_q),
      .out_valid(out_valid),
      .out_i    (out_i),
      .out_q    (out_q)
  );

endmodule
