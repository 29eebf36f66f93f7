// Delay lines, pre-added pairs and centre tap of one rail of the constant-multiplier half-band stage.
module gdf_chz_hb_const_line #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_FRAC = 17,
    parameter integer CENTRE_W = 34  // width of the centre-tap leaf
) (
    input  wire                         clk,
    input  wire                         in_valid,
    input  wire                         in_centre,
    input  wire                         capture,    // the cycle after the side line shifts
    input  wire signed [      IN_W-1:0] in,
    output wire        [K*(IN_W+1)-1:0] pre,        // pair n at bits [(IN_W+1)n+IN_W:(IN_W+1)n]
    output reg signed  [  CENTRE_W-1:0] centre
);

  localparam integer PRE_W = IN_W + 1;
  localparam signed [CENTRE_W-1:0] ROUND = {{(CENTRE_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);

  integer n;

  // DELAY LINES
  reg signed [IN_W-1:0] line_side[0:2*K-1];
  reg signed [IN_W-1:0] line_centre[0:K-1];

  wire line_side_in = in_valid && !in_centre;
  wire line_centre_in = in_valid && in_centre;

  always @(posedge clk) begin
    if (line_side_in) begin
      line_side[0] <= in;
      for (n = 1; n < 2 * K; n = n + 1) line_side[n] <= line_side[n-1];
    end
  end

  always @(posedge clk) begin
    if (line_centre_in) begin
      line_centre[0] <= in;
      for (n = 1; n < K; n = n + 1) line_centre[n] <= line_centre[n-1];
    end
  end

  // PRE-ADD
  // The sums are taken in the second cycle after the shift, so side samples
  // must be at least two cycles apart, as they are in stage A where side and
  // centre samples alternate. The line then needs no snapshot register.
  reg signed [PRE_W-1:0] line_pre_s1[0:K-1];

  always @(posedge clk) begin
    for (n = 0; n < K; n = n + 1) line_pre_s1[n] <= line_side[K-1-n] + line_side[K+n];
  end

  genvar pair;
  generate
    for (pair = 0; pair < K; pair = pair + 1) begin : g_pre
      assign pre[PRE_W*pair+:PRE_W] = line_pre_s1[pair];
    end
  endgenerate

  // CENTRE TAP
  // The centre sample is taken in the cycle after the shift, before the next
  // centre sample moves the line, and the rounding constant is added to it.
  reg signed [IN_W-1:0] line_ctr_s1;

  always @(posedge clk) begin
    if (capture) line_ctr_s1 <= line_centre[K-1];
  end

  always @(posedge clk) begin
    centre <= ({{(CENTRE_W - IN_W) {line_ctr_s1[IN_W-1]}}, line_ctr_s1} <<< (COEF_FRAC - 1)) + ROUND;
  end

endmodule
