// Primary 20 MHz measurement leg of one chain.
module gdf_chz_meas_p20 (
    input  wire [  2:0] cfg_primary,
    input  wire [127:0] leg_i,
    input  wire [127:0] leg_q,
    output wire [ 15:0] p20_i,
    output wire [ 15:0] p20_q
);

  assign p20_i = leg_i[cfg_primary*16+:16];
  assign p20_q = leg_q[cfg_primary*16+:16];

endmodule
