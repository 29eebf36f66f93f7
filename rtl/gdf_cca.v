// Clear-channel assessment per 20 MHz subchannel.
module gdf_cca (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        clear,
    input  wire [ 1:0] cfg_bw,
    input  wire [ 2:0] cfg_primary,
    input  wire [11:0] cfg_ed_thresh,
    input  wire [ 7:0] cfg_cca_hyst,
    input  wire [11:0] cfg_s20_thresh,
    input  wire [11:0] cfg_s40_thresh,
    input  wire [11:0] cfg_s80_thresh,
    input  wire        long_valid,
    input  wire [95:0] ed_dbm,
    input  wire [11:0] s40_dbm,
    input  wire [11:0] s80_dbm,
    input  wire        long_full,
    input  wire        pd_busy,
    output wire        primary_busy,
    output wire [ 7:0] ed_bitmap,
    output wire        sec20_busy,
    output wire        sec40_busy,
    output wire        sec80_busy
);
endmodule
