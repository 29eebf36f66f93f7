// Leg mapping of the measurement bank: the eight 20 MHz legs from the DFT bins.
module gdf_chz_meas_legs (
    input  wire [  1:0] cfg_bw,
    input  wire [127:0] bin_i,   // bins d = 0 to 7
    input  wire [127:0] bin_q,
    output wire [127:0] leg_i,
    output wire [127:0] leg_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEGS = 8;

  // LEGS
  // Leg l takes bin d = l - offset modulo 8, with the offset in subchannels
  // of the lowest subchannel of the width below the centre.
  reg [2:0] legs_offset;

  always @(*) begin
    case (cfg_bw)
      GDF_BW_40: legs_offset = 3'd1;
      GDF_BW_80: legs_offset = 3'd2;
      GDF_BW_160: legs_offset = 3'd4;
      default: legs_offset = 3'd0;
    endcase
  end

  genvar g;
  generate
    for (g = 0; g < LEGS; g = g + 1) begin : g_leg
      localparam [2:0] LEG = g;
      wire [2:0] bin = LEG - legs_offset;

      assign leg_i[GDF_LEG_W*g+:GDF_LEG_W] = bin_i[GDF_LEG_W*bin+:GDF_LEG_W];
      assign leg_q[GDF_LEG_W*g+:GDF_LEG_W] = bin_q[GDF_LEG_W*bin+:GDF_LEG_W];
    end
  endgenerate

endmodule
