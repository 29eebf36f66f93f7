// Saturation, absolute detect, relative rise and loss events.
module gdf_evt #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    clear,
    input  wire [             3:0] cfg_chain_mask,
    input  wire [             1:0] cfg_bw,
    input  wire [             2:0] cfg_primary,
    input  wire [             7:0] cfg_sat_thresh,
    input  wire [             7:0] cfg_clip_win,
    input  wire [            11:0] cfg_det_thresh,
    input  wire [            11:0] cfg_rise_thresh,
    input  wire [            11:0] cfg_loss_thresh,
    input  wire [            15:0] cfg_loss_hold,
    input  wire [            11:0] cfg_nbr_margin,
    input  wire [NUM_CHAINS*8-1:0] clip_count,
    input  wire                    gain_write,
    input  wire                    settling,
    input  wire                    short_valid,
    input  wire [            11:0] p20_dbm,
    input  wire [            11:0] p20_old_dbm,
    input  wire [            95:0] sub_dbm,
    input  wire                    short_full,
    output wire                    sat,
    output wire                    detect,
    output wire                    rise,
    output wire                    loss,
    output wire                    nbr_block,
    output wire [             3:0] cnt_inc
);
endmodule
