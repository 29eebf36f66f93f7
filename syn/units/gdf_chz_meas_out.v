// Layout unit: the DFT, leg mapping and primary leg of one measurement bank, as in the channelizer.
module gdf_chz_meas_out (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  1:0] cfg_bw,
    input  wire [  2:0] cfg_primary,
    input  wire [  3:0] slot,
    input  wire [ 16:0] in_i,
    input  wire [ 16:0] in_q,
    output wire         out_valid,
    output wire [127:0] leg_i,
    output wire [127:0] leg_q,
    output wire [ 15:0] p20_i,
    output wire [ 15:0] p20_q
);

  // The leg mapping and the primary leg are combinational, so they are laid
  // out with the DFT that drives them.
  wire [127:0] out_bin_i;
  wire [127:0] out_bin_q;

  gdf_chz_meas_dft u_dft (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .slot     (slot),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(out_valid),
      .bin_i    (out_bin_i),
      .bin_q    (out_bin_q)
  );

  gdf_chz_meas_legs u_legs (
      .cfg_bw(cfg_bw),
      .bin_i (out_bin_i),
      .bin_q (out_bin_q),
      .leg_i (leg_i),
      .leg_q (leg_q)
  );

  gdf_chz_meas_p20 u_p20 (
      .cfg_primary(cfg_primary),
      .leg_i      (leg_i),
      .leg_q      (leg_q),
      .p20_i      (p20_i),
      .p20_q      (p20_q)
  );

endmodule
