// Exact rotation by a power of j for a quarter-rate frequency shift.
module gdf_chz_rot (
    input  wire        [ 1:0] shift,  // none, up or down by a quarter of the rate
    input  wire        [ 1:0] index,  // sample index modulo 4
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    output reg signed  [15:0] out_i,
    output reg signed  [15:0] out_q
);

  // Only the rotation codes of the shared include are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Inputs stay within +/-32767, so every negation is exact.
  reg [1:0] rot_turn;

  always @(*) begin
    case (shift)
      GDF_CHZ_ROT_UP: rot_turn = index;
      GDF_CHZ_ROT_DOWN: rot_turn = -index;
      default: rot_turn = 2'd0;
    endcase
  end

  always @(*) begin
    case (rot_turn)
      2'd1: begin
        out_i = -in_q;
        out_q = in_i;
      end
      2'd2: begin
        out_i = -in_i;
        out_q = -in_q;
      end
      2'd3: begin
        out_i = in_q;
        out_q = -in_i;
      end
      default: begin
        out_i = in_i;
        out_q = in_q;
      end
    endcase
  end

endmodule
