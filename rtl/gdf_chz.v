// Channelizer: data trees and measurement banks of every chain, and the output stage.
module gdf_chz #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      enable,
    input  wire                      clear,
    input  wire [               3:0] cfg_chain_mask,
    input  wire [               1:0] cfg_bw,
    input  wire [               2:0] cfg_primary,
    input  wire [              23:0] ts_now,
    input  wire [ NUM_CHAINS*12-1:0] adc_i,
    input  wire [ NUM_CHAINS*12-1:0] adc_q,
    output wire                      meas_valid,
    output wire [NUM_CHAINS*128-1:0] meas_i,
    output wire [NUM_CHAINS*128-1:0] meas_q,
    output wire [ NUM_CHAINS*16-1:0] meas_p20_i,
    output wire [ NUM_CHAINS*16-1:0] meas_p20_q,
    input  wire [ NUM_CHAINS*10-1:0] theta,
    input  wire                      relock_valid,
    input  wire [              23:0] relock_ts,
    input  wire                      rx_lock,
    input  wire                      rx_lock_kind,
    input  wire [              23:0] rx_lock_ts,
    input  wire [               3:0] rx_lock_num,
    input  wire                      rx_close,
    input  wire                      rx_close_abort,
    input  wire [              23:0] rx_close_ts,
    output wire                      streams_idle,
    output wire                      evq_room,
    output wire                      p20_tvalid,
    input  wire                      p20_tready,
    output wire [             127:0] p20_tdata,
    output wire [              33:0] p20_tuser,
    output wire                      p20_tlast,
    output wire                      s20_tvalid,
    input  wire                      s20_tready,
    output wire [             127:0] s20_tdata,
    output wire [              33:0] s20_tuser,
    output wire                      s20_tlast,
    output wire                      p40_tvalid,
    input  wire                      p40_tready,
    output wire [             127:0] p40_tdata,
    output wire [              33:0] p40_tuser,
    output wire                      p40_tlast,
    output wire                      p80_tvalid,
    input  wire                      p80_tready,
    output wire [             127:0] p80_tdata,
    output wire [              33:0] p80_tuser,
    output wire                      p80_tlast,
    output wire                      w160_tvalid,
    input  wire                      w160_tready,
    output wire [             127:0] w160_tdata,
    output wire [              33:0] w160_tuser,
    output wire                      w160_tlast,
    output wire                      ofdm_en,
    output wire                      dsss_en,
    output wire [               4:0] ovf_inc
);


  // The shared includes hold constants for every unit and for the whole tree.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NC = NUM_CHAINS;
  localparam integer LEG_DATA_W = NC * GDF_LANE_W;
  localparam integer MEAS_W = GDF_LEGS * GDF_LEG_W;

  // TREES
  wire [          NC-1:0] meas_chain_valid;
  wire [          NC-1:0] w160_valid;
  wire [          NC-1:0] p80_valid;
  wire [          NC-1:0] p40_valid;
  wire [          NC-1:0] p20_valid;
  wire [NC*GDF_LEG_W-1:0] w160_i;
  wire [NC*GDF_LEG_W-1:0] w160_q;
  wire [NC*GDF_LEG_W-1:0] p80_i;
  wire [NC*GDF_LEG_W-1:0] p80_q;
  wire [NC*GDF_LEG_W-1:0] p40_i;
  wire [NC*GDF_LEG_W-1:0] p40_q;
  wire [NC*GDF_LEG_W-1:0] p20_i;
  wire [NC*GDF_LEG_W-1:0] p20_q;
  wire [NC*GDF_LEG_W-1:0] s20_i;
  wire [NC*GDF_LEG_W-1:0] s20_q;
  wire [  LEG_DATA_W-1:0] w160_word;
  wire [  LEG_DATA_W-1:0] p80_word;
  wire [  LEG_DATA_W-1:0] p40_word;
  wire [  LEG_DATA_W-1:0] p20_word;
  wire [  LEG_DATA_W-1:0] s20_word;

  genvar chain;
  generate
    for (chain = 0; chain < NC; chain = chain + 1) begin : g_tree
      gdf_chz_tree u_tree (
          .clk        (clk),
          .rst_n      (rst_n),
          .cfg_bw     (cfg_bw),
          .cfg_primary(cfg_primary),
          .in_i       (adc_i[chain*GDF_ADC_W+:GDF_ADC_W]),
          .in_q       (adc_q[chain*GDF_ADC_W+:GDF_ADC_W]),
          .w160_valid (w160_valid[chain]),
          .w160_i     (w160_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .w160_q     (w160_q[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p80_valid  (p80_valid[chain]),
          .p80_i      (p80_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p80_q      (p80_q[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p40_valid  (p40_valid[chain]),
          .p40_i      (p40_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p40_q      (p40_q[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p20_valid  (p20_valid[chain]),
          .p20_i      (p20_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p20_q      (p20_q[chain*GDF_LEG_W+:GDF_LEG_W]),
          .s20_i      (s20_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .s20_q      (s20_q[chain*GDF_LEG_W+:GDF_LEG_W])
      );

      gdf_chz_meas u_meas (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (clear),
          .cfg_bw(cfg_bw),
          .in_i  (adc_i[chain*GDF_ADC_W+:GDF_ADC_W]),
          .in_q  (adc_q[chain*GDF_ADC_W+:GDF_ADC_W]),
          .valid (meas_chain_valid[chain]),
          .leg_i (meas_i[chain*MEAS_W+:MEAS_W]),
          .leg_q (meas_q[chain*MEAS_W+:MEAS_W])
      );

      gdf_chz_meas_p20 u_meas_p20 (
          .cfg_primary(cfg_primary),
          .leg_i      (meas_i[chain*MEAS_W+:MEAS_W]),
          .leg_q      (meas_q[chain*MEAS_W+:MEAS_W]),
          .p20_i      (meas_p20_i[chain*GDF_LEG_W+:GDF_LEG_W]),
          .p20_q      (meas_p20_q[chain*GDF_LEG_W+:GDF_LEG_W])
      );

      assign w160_word[chain*GDF_LANE_W+:GDF_LANE_W] = {
        w160_q[chain*GDF_LEG_W+:GDF_LEG_W], w160_i[chain*GDF_LEG_W+:GDF_LEG_W]
      };
      assign p80_word[chain*GDF_LANE_W+:GDF_LANE_W] = {
        p80_q[chain*GDF_LEG_W+:GDF_LEG_W], p80_i[chain*GDF_LEG_W+:GDF_LEG_W]
      };
      assign p40_word[chain*GDF_LANE_W+:GDF_LANE_W] = {
        p40_q[chain*GDF_LEG_W+:GDF_LEG_W], p40_i[chain*GDF_LEG_W+:GDF_LEG_W]
      };
      assign p20_word[chain*GDF_LANE_W+:GDF_LANE_W] = {
        p20_q[chain*GDF_LEG_W+:GDF_LEG_W], p20_i[chain*GDF_LEG_W+:GDF_LEG_W]
      };
      assign s20_word[chain*GDF_LANE_W+:GDF_LANE_W] = {
        s20_q[chain*GDF_LEG_W+:GDF_LEG_W], s20_i[chain*GDF_LEG_W+:GDF_LEG_W]
      };
    end
  endgenerate

  // STREAMS
  gdf_chz_streams #(
      .NUM_CHAINS(NC)
  ) u_streams (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .cfg_chain_mask  (cfg_chain_mask),
      .ts_now          (ts_now),
      .theta           (theta),
      .relock_valid    (relock_valid),
      .relock_ts       (relock_ts),
      .rx_lock         (rx_lock),
      .rx_lock_kind    (rx_lock_kind),
      .rx_lock_ts      (rx_lock_ts),
      .rx_lock_num     (rx_lock_num),
      .rx_close        (rx_close),
      .rx_close_abort  (rx_close_abort),
      .rx_close_ts     (rx_close_ts),
      .meas_chain_valid(meas_chain_valid),
      .w160_valid      (w160_valid),
      .p80_valid       (p80_valid),
      .p40_valid       (p40_valid),
      .p20_valid       (p20_valid),
      .w160_word       (w160_word),
      .p80_word        (p80_word),
      .p40_word        (p40_word),
      .p20_word        (p20_word),
      .s20_word        (s20_word),
      .meas_valid      (meas_valid),
      .streams_idle    (streams_idle),
      .evq_room        (evq_room),
      .p20_tvalid      (p20_tvalid),
      .p20_tready      (p20_tready),
      .p20_tdata       (p20_tdata),
      .p20_tuser       (p20_tuser),
      .p20_tlast       (p20_tlast),
      .s20_tvalid      (s20_tvalid),
      .s20_tready      (s20_tready),
      .s20_tdata       (s20_tdata),
      .s20_tuser       (s20_tuser),
      .s20_tlast       (s20_tlast),
      .p40_tvalid      (p40_tvalid),
      .p40_tready      (p40_tready),
      .p40_tdata       (p40_tdata),
      .p40_tuser       (p40_tuser),
      .p40_tlast       (p40_tlast),
      .p80_tvalid      (p80_tvalid),
      .p80_tready      (p80_tready),
      .p80_tdata       (p80_tdata),
      .p80_tuser       (p80_tuser),
      .p80_tlast       (p80_tlast),
      .w160_tvalid     (w160_tvalid),
      .w160_tready     (w160_tready),
      .w160_tdata      (w160_tdata),
      .w160_tuser      (w160_tuser),
      .w160_tlast      (w160_tlast),
      .ofdm_en         (ofdm_en),
      .dsss_en         (dsss_en),
      .ovf_inc         (ovf_inc)
  );

endmodule
