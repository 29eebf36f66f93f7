// Strobe of the measurement bank, checked at its ports with its own copy of the timestamp phase.
module gdf_chz_meas_sva (
    input wire clk,
    input wire rst_n,
    input wire valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ADC timestamp, modulo 32, of the sample on the bank input
  reg [4:0] phase;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= GDF_CHZ_PHASE_RESET;
    else phase <= phase + 5'd1;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] beat_ts = phase - GDF_MEAS_TREE_LAT[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // STROBE
  a_meas_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) valid |=> (!valid) [* 15] ##1 valid);
  a_meas_phase :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> beat_ts[3:0] == 4'b0000);

endmodule

bind gdf_chz_meas gdf_chz_meas_sva u_gdf_chz_meas_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid)
);
