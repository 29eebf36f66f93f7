// Formal top of the loss bound: the state machine with free inputs and a constant decode limit.
module gdf_fsm_loss_formal (
    input wire        clk,
    input wire        enable,
    input wire [23:0] ts_now,
    input wire        cfg_band,
    input wire [ 1:0] cfg_bw,
    input wire        cfg_dsss_en,
    input wire        cfg_rifs_en,
    input wire        cfg_color_en,
    input wire        cfg_obss_en,
    input wire [ 5:0] cfg_bss_color,
    input wire [19:0] cfg_wdog,
    input wire [19:0] cfg_sig_to,
    input wire [19:0] cfg_sfd_to,
    input wire [19:0] cfg_hdr_to,
    input wire [23:0] cfg_ign_max,
    input wire [11:0] cfg_rifs_range,
    input wire [11:0] cfg_rifs_wait,
    input wire [15:0] cfg_flush,
    input wire [11:0] cfg_obss_thresh,
    input wire        evt_sat,
    input wire        evt_detect,
    input wire        evt_rise,
    input wire        evt_loss,
    input wire        evt_nbr_block,
    input wire        evt_nbr_quiet,
    input wire        ofd_detect,
    input wire        dss_detect,
    input wire        short_valid,
    input wire        short_full,
    input wire [11:0] p20_dbm,
    input wire [ 1:0] gcl_step,
    input wire        gcl_settle_busy,
    input wire        gcl_settle_done,
    input wire        gcl_settled,
    input wire        gcl_relock_done,
    input wire        gcl_relock_late,
    input wire        fb_valid,
    input wire [ 3:0] fb_rx_num,
    input wire [ 2:0] fb_kind,
    input wire        fb_ok,
    input wire [ 2:0] fb_format,
    input wire [ 1:0] fb_bw,
    input wire [ 5:0] fb_bss_color,
    input wire [23:0] fb_ppdu_end,
    input wire [23:0] fb_field_end,
    input wire        streams_idle,
    input wire        evq_room,
    input wire        commit_pending,
    input wire [15:0] cfg_decode_max
);
  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // decode limit held constant
  reg [15:0] decode_max_q;
  always @(posedge clk) begin
    decode_max_q <= cfg_decode_max;
    if (rst_n) assume (cfg_decode_max == decode_max_q);
  end

  `include "gdf_fsm_formal_inst.svh"

endmodule
