// One segment of the measurement sample line, sixteen complex words in flops.
module gdf_chz_meas_seg #(
    parameter integer WORDS = 16,
    parameter integer WIDTH = 13
) (
    input  wire                    clk,
    input  wire                    clear,
    input  wire signed [WIDTH-1:0] in_i,
    input  wire signed [WIDTH-1:0] in_q,
    output wire signed [WIDTH-1:0] out_i,  // oldest word
    output wire signed [WIDTH-1:0] out_q
);

  integer n;

  reg signed [WIDTH-1:0] seg_i[0:WORDS-1];
  reg signed [WIDTH-1:0] seg_q[0:WORDS-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < WORDS; n = n + 1) begin
        seg_i[n] <= {WIDTH{1'b0}};
        seg_q[n] <= {WIDTH{1'b0}};
      end
    end else begin
      seg_i[0] <= in_i;
      seg_q[0] <= in_q;
      for (n = 1; n < WORDS; n = n + 1) begin
        seg_i[n] <= seg_i[n-1];
        seg_q[n] <= seg_q[n-1];
      end
    end
  end

  assign out_i = seg_i[WORDS-1];
  assign out_q = seg_q[WORDS-1];

endmodule
