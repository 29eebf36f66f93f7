// Rounded and saturated output words of one rail of a half-band stage.
module gdf_chz_hb_round #(
    parameter integer ACC_W = 40,
    parameter integer SHIFT = 16,
    parameter integer WORDS = 1,   // output words, word 1 above word 0
    parameter integer FINE  = 0    // extra fraction bits of word 1
) (
    input  wire                       clk,
    input  wire                       clear,
    input  wire                       done,
    // The bits below the shift only carry the rounding of word 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [   ACC_W-1:0] acc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        [16*WORDS-1:0] out
);

  localparam signed [ACC_W-SHIFT-1:0] SAT_HI = {{(ACC_W - SHIFT - 16) {1'b0}}, 16'h7fff};
  localparam signed [ACC_W-SHIFT-1:0] SAT_LO = {{(ACC_W - SHIFT - 16) {1'b1}}, 16'h8001};

  // WORD 0
  wire signed [ACC_W-SHIFT-1:0] round_res = acc[ACC_W-1:SHIFT];
  reg signed  [           15:0] round_out;

  always @(posedge clk) begin
    if (clear) begin
      round_out <= 16'sd0;
    end else if (done) begin
      round_out <= (round_res > SAT_HI) ? 16'sd32767 : (round_res < SAT_LO) ? -16'sd32767 : round_res[15:0];
    end
  end

  // FINE WORD
  generate
    if (WORDS == 1) begin : g_one
      assign out = round_out;
    end else begin : g_fine
      // The sum was loaded with the rounding constant of word 0, so the
      // difference to the constant of word 1 is taken out before the shift.
      localparam integer FINE_SHIFT = SHIFT - FINE;
      localparam signed [ACC_W-1:0] ROUND = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
      localparam signed [ACC_W-1:0] FINE_ADJ = ROUND - ({{(ACC_W - 1) {1'b0}}, 1'b1} <<< (FINE_SHIFT - 1));
      localparam signed [ACC_W-FINE_SHIFT-1:0] FINE_HI = {
        {(ACC_W - FINE_SHIFT - 16) {1'b0}}, 16'h7fff
      };
      localparam signed [ACC_W-FINE_SHIFT-1:0] FINE_LO = {
        {(ACC_W - FINE_SHIFT - 16) {1'b1}}, 16'h8001
      };

      // The bits below the shift only carry the rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] fine_acc = acc - FINE_ADJ;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ACC_W-FINE_SHIFT-1:0] fine_res = fine_acc[ACC_W-1:FINE_SHIFT];
      reg signed [15:0] fine_out;

      always @(posedge clk) begin
        if (clear) begin
          fine_out <= 16'sd0;
        end else if (done) begin
          fine_out <= (fine_res > FINE_HI) ? 16'sd32767 : (fine_res < FINE_LO) ? -16'sd32767 : fine_res[15:0];
        end
      end

      assign out = {fine_out, round_out};
    end
  endgenerate

endmodule
