// Strobes, adder tree root and output words of the constant-multiplier half-band stage.
module gdf_chz_hb_const_out #(
    parameter integer LEVELS = 1,  // registered adder levels above the products
    parameter integer SUBTREES = 1,  // subtrees below the root, at most four
    parameter integer ROOT_W = 40,
    parameter integer SHIFT = 16,
    parameter integer WORDS = 1,  // output words per rail, word 1 above word 0
    parameter integer FINE = 0  // extra fraction bits of word 1
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_centre,
    output wire capture,  // the cycle after the side line shifts
    input wire [SUBTREES*ROOT_W-1:0] sum_i,  // subtree t at bits [ROOT_W t + ROOT_W - 1:ROOT_W t]
    input wire [SUBTREES*ROOT_W-1:0] sum_q,
    output reg out_valid,
    output wire [16*WORDS-1:0] out_i,
    output wire [16*WORDS-1:0] out_q
);

  localparam integer FLAG_DEPTH = 4 + LEVELS;
  localparam integer ACC_W = ((ROOT_W > SHIFT + 16) ? ROOT_W : SHIFT + 16) + 1;

  // STROBES
  // Bit 0 is set in the cycle after the side line shifts, and the root of
  // the adder tree holds the output sum while the last bit is set.
  reg [FLAG_DEPTH-1:0] out_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_flags <= {FLAG_DEPTH{1'b0}};
      out_valid <= 1'b0;
    end else begin
      out_flags <= {out_flags[FLAG_DEPTH-2:0], in_valid && !in_centre};
      out_valid <= out_flags[FLAG_DEPTH-1];
    end
  end

  assign capture = out_flags[0];

  // ROOT
  // The root adds the subtree roots two adds deep, as every node below it.
  wire signed [ROOT_W-1:0] out_operand_i[0:3];
  wire signed [ROOT_W-1:0] out_operand_q[0:3];
  reg signed  [ROOT_W-1:0] out_root_i;
  reg signed  [ROOT_W-1:0] out_root_q;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_operand
      if (t < SUBTREES) begin : g_subtree
        assign out_operand_i[t] = sum_i[ROOT_W*t+:ROOT_W];
        assign out_operand_q[t] = sum_q[ROOT_W*t+:ROOT_W];
      end else begin : g_none
        assign out_operand_i[t] = {ROOT_W{1'b0}};
        assign out_operand_q[t] = {ROOT_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_root_i <= (out_operand_i[0] + out_operand_i[1]) + (out_operand_i[2] + out_operand_i[3]);
    out_root_q <= (out_operand_q[0] + out_operand_q[1]) + (out_operand_q[2] + out_operand_q[3]);
  end

  // ROUND AND SATURATE
  wire signed [ACC_W-1:0] out_acc_i = {{(ACC_W - ROOT_W) {out_root_i[ROOT_W-1]}}, out_root_i};
  wire signed [ACC_W-1:0] out_acc_q = {{(ACC_W - ROOT_W) {out_root_q[ROOT_W-1]}}, out_root_q};

  gdf_chz_hb_round #(
      .ACC_W(ACC_W),
      .SHIFT(SHIFT),
      .WORDS(WORDS),
      .FINE (FINE)
  ) u_round_i (
      .clk  (clk),
      .clear(1'b0),
      .done (out_flags[FLAG_DEPTH-1]),
      .acc  (out_acc_i),
      .out  (out_i)
  );

  gdf_chz_hb_round #(
      .ACC_W(ACC_W),
      .SHIFT(SHIFT),
      .WORDS(WORDS),
      .FINE (FINE)
  ) u_round_q (
      .clk  (clk),
      .clear(1'b0),
      .done (out_flags[FLAG_DEPTH-1]),
      .acc  (out_acc_q),
      .out  (out_q)
  );

endmodule
