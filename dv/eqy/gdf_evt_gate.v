// Old port list of the events unit around the new one, fed the window gdf_pwr hands on.
module gdf_evt_eqy #(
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
    input  wire [             4:0] cfg_nbr_hold,
    input  wire [             4:0] cfg_nbr_quiet,
    input  wire [             6:0] cfg_rise_wait,
    input  wire [             7:0] cfg_onset_drop,
    input  wire [             2:0] cfg_onset_wait,
    input  wire [             5:0] cfg_short_win,
    input  wire                    ign_loss_en,
    input  wire [            11:0] ign_loss_dbm,
    input  wire [NUM_CHAINS*8-1:0] clip_count,
    input  wire                    gain_write,
    input  wire                    settling,
    input  wire                    dc_load,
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
    output wire                    nbr_quiet,
    output wire                    nbr_seen,
    output wire [             3:0] cnt_inc
);

  wire [5:0] eqy_short_win = (cfg_short_win < 6'd4) ? 6'd4 :
      (cfg_short_win > 6'd32) ? 6'd32 : cfg_short_win;

  gdf_evt #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .clear(clear),
      .cfg_chain_mask(cfg_chain_mask),
      .cfg_bw(cfg_bw),
      .cfg_primary(cfg_primary),
      .cfg_sat_thresh(cfg_sat_thresh),
      .cfg_clip_win(cfg_clip_win),
      .cfg_det_thresh(cfg_det_thresh),
      .cfg_rise_thresh(cfg_rise_thresh),
      .cfg_rise_one(4'd0),  // one-chain margin off, as at the base
      .cfg_loss_thresh(cfg_loss_thresh),
      .cfg_loss_hold(cfg_loss_hold),
      .cfg_nbr_margin(cfg_nbr_margin),
      .cfg_nbr_hold(cfg_nbr_hold),
      .cfg_nbr_quiet(cfg_nbr_quiet),
      .cfg_rise_wait(cfg_rise_wait),
      .cfg_onset_drop(cfg_onset_drop),
      .cfg_onset_wait(cfg_onset_wait),
      .ign_loss_en(ign_loss_en),
      .ign_loss_dbm(ign_loss_dbm),
      .clip_count(clip_count),
      .gain_write(gain_write),
      .settling(settling),
      .dc_load(dc_load),
      .short_valid(short_valid),
      .short_win(eqy_short_win),
      .p20_dbm(p20_dbm),
      .p20_old_dbm(p20_old_dbm),
      .sub_dbm(sub_dbm),
      .short_full(short_full),
      .sat(sat),
      .detect(detect),
      .rise(rise),
      .loss(loss),
      .nbr_block(nbr_block),
      .nbr_quiet(nbr_quiet),
      .nbr_seen(nbr_seen),
      .cnt_inc(cnt_inc)
  );

endmodule
