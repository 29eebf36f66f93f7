// DSSS detector: Barker-11 matched filter and 1 us peak tracking.
module gdf_dss #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire                     clear,
    input  wire                     restart,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [              7:0] cfg_dss_thresh,
    input  wire [              3:0] cfg_dss_syms,
    input  wire                     meas_valid,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_i,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_q,
    input  wire [   NUM_CHAINS-1:0] settling,
    output wire                     detect
);
endmodule
