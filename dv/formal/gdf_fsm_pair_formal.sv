// Formal top of reception pairing: the state machine with free inputs.
module gdf_fsm_pair_formal (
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

  `include "gdf_fsm_formal_inst.svh"

  // STREAM RECEPTIONS
  reg stream_open;
  always @(posedge clk) begin
    if (!rst_n) stream_open <= 1'b0;
    else if (rx_lock) stream_open <= 1'b1;
    else if (rx_close) stream_open <= 1'b0;
  end

  // MAC RECEPTIONS
  reg mac_open;
  always @(posedge clk) begin
    if (!rst_n) mac_open <= 1'b0;
    else if (rx_start) mac_open <= 1'b1;
    else if (rx_end) mac_open <= 1'b0;
  end

  // ENABLE LOW ENDS AN OPEN RECEPTION
  reg disable_mac_q;
  reg disable_stream_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      disable_mac_q    <= 1'b0;
      disable_stream_q <= 1'b0;
    end else begin
      disable_mac_q    <= !enable && (mac_open || rx_start) && !rx_end;
      disable_stream_q <= !enable && (stream_open || rx_lock) && !rx_close;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_disable_ends : assert (!disable_mac_q || (rx_end && (rx_end_reason == 3'd5)));
      p_disable_closes : assert (!disable_stream_q || rx_close);
      p_lock_closed : assert (!rx_lock || !stream_open || rx_close);
      p_close_open : assert (!rx_close || stream_open);
      p_start_closed : assert (!rx_start || !mac_open);
      p_end_open : assert (!rx_end || mac_open);
      p_start_in_stream : assert (!rx_start || stream_open);
      p_end_with_close : assert (!(rx_close && mac_open) || rx_end);
      p_mac_in_stream : assert (!mac_open || stream_open || rx_end);
    end
  end

endmodule
