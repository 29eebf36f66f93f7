// OFDM short-training detector: delay-and-correlate and template cross-correlation.
module gdf_ofd #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire                     clear,
    input  wire                     restart,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [              5:0] cfg_ofd_win,
    input  wire [              5:0] cfg_ofd_plateau,
    input  wire [              3:0] cfg_ofd_peaks,
    input  wire [              7:0] cfg_ofd_thresh,
    input  wire [              7:0] cfg_ofd_xthresh,
    input  wire [            127:0] cfg_ofd_tmpl,
    input  wire                     meas_valid,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_i,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_q,
    input  wire [ NUM_CHAINS*8-1:0] rho,
    input  wire [   NUM_CHAINS-1:0] settling,
    output wire                     detect
);
endmodule
