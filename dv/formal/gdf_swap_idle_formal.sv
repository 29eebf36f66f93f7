// Formal top of the swap gate: state machine, event queue and five streams, with a free commit request.
module gdf_swap_idle_formal (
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
    input wire        commit_pending,
    input wire [15:0] cfg_decode_max,
    input wire        cursor_enable,
    input wire        cursor_relock,
    input wire [ 4:0] beat_valid,
    input wire [ 4:0] tready
);
  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  wire        streams_idle;
  wire        evq_room;

  `include "gdf_fsm_formal_inst.svh"

  // EVENT QUEUE AND ONE STREAM
  wire [23:0] cursor_ts;
  wire        cursor_start;
  wire        cursor_last;
  wire        cursor_abort;
  wire        cursor_ofdm;
  wire        cursor_dsss;
  wire [ 3:0] cursor_rx_num;
  wire        queue_empty;
  wire        queue_lost;
  wire        cursor_open;
  wire [ 4:0] close_wait;
  reg         cursor_enable_q;
  wire        cursor_fall = cursor_enable_q && !cursor_enable;

  always @(posedge clk) begin
    if (!rst_n) cursor_enable_q <= 1'b0;
    else cursor_enable_q <= cursor_enable;
  end

  gdf_chz_evq u_evq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ts_now        (ts_now),
      .rx_lock       (rx_lock),
      .rx_lock_kind  (rx_lock_kind),
      .rx_lock_ts    (rx_lock_ts),
      .rx_lock_num   (rx_lock_num),
      .rx_close      (rx_close),
      .rx_close_abort(rx_close_abort),
      .rx_close_ts   (rx_close_ts),
      .cursor_ts     (cursor_ts),
      .cursor_start  (cursor_start),
      .cursor_last   (cursor_last),
      .cursor_abort  (cursor_abort),
      .cursor_ofdm   (cursor_ofdm),
      .cursor_dsss   (cursor_dsss),
      .cursor_rx_num (cursor_rx_num),
      .queue_empty   (queue_empty),
      .queue_lost    (queue_lost),
      .queue_room    (evq_room),
      .rx_open       (cursor_open),
      .ofdm_en       (),
      .dsss_en       ()
  );

  genvar stream;
  generate
    for (stream = 0; stream < 5; stream = stream + 1) begin : g_out
      gdf_chz_out #(
          .NUM_CHAINS(1)
      ) u_out (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_chain_mask(4'b0001),
          .beat_valid    (beat_valid[stream]),
          .beat_data     (32'd0),
          .cursor_ts     (cursor_ts),
          .cursor_rx_num (cursor_rx_num),
          .cursor_start  (cursor_start),
          .cursor_last   (cursor_last),
          .cursor_abort  (cursor_abort),
          .cursor_relock (cursor_relock),
          .cursor_ofdm   (cursor_ofdm),
          .cursor_dsss   (cursor_dsss),
          .cursor_enable (cursor_enable),
          .cursor_fall   (cursor_fall),
          .close_wait    (close_wait[stream]),
          .tvalid        (),
          .tready        (tready[stream]),
          .tdata         (),
          .tuser         (),
          .tlast         (),
          .ovf_inc       ()
      );
    end
  endgenerate

  // The idle term restated as gdf_chz forms it.
  assign streams_idle = queue_empty && !cursor_open && !(|close_wait) && !rx_lock && !rx_close;

  // A push into a full queue is lost by design and flagged, so the proof
  // covers the traffic that never fills it.
  always @(*) begin
    if (rst_n) assume (!queue_lost);
  end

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

  // QUEUED ENTRIES
  reg [3:0] held;
  always @(posedge clk) begin
    if (!rst_n) held <= 4'd0;
    else held <= held + {3'd0, rx_lock} + {3'd0, rx_close} - {3'd0, cursor_start || cursor_last};
  end

  // RECEPTION AT THE CURSOR
  reg applied_open;
  always @(posedge clk) begin
    if (!rst_n) applied_open <= 1'b0;
    else if (cursor_start) applied_open <= 1'b1;
    else if (cursor_last) applied_open <= 1'b0;
  end

  // CLOSE NOT YET WRITTEN TO THE FIFO
  // An applied close waits in the window of the next beat, then one cycle in
  // the tag register, and behind dropped beats until a beat is written. A
  // beat whose window holds a close is always admitted. Which beats are
  // dropped is taken from each stream, whose drop rule chz_out proves.
  reg [4:0] last_window;
  reg [4:0] last_offer;
  reg [4:0] last_pending;
  wire [4:0] stream_drop = {
    g_out[4].u_out.drop,
    g_out[3].u_out.drop,
    g_out[2].u_out.drop,
    g_out[1].u_out.drop,
    g_out[0].u_out.drop
  };
  wire [4:0] stream_write = {
    g_out[4].u_out.write,
    g_out[3].u_out.write,
    g_out[2].u_out.write,
    g_out[1].u_out.write,
    g_out[0].u_out.write
  };
  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 5; index = index + 1) begin
      if (!rst_n || beat_valid[index]) last_window[index] <= 1'b0;
      else last_window[index] <= last_window[index] || cursor_last;
      if (!rst_n) begin
        last_offer[index]   <= 1'b0;
        last_pending[index] <= 1'b0;
      end else begin
        last_offer[index] <= beat_valid[index] && (last_window[index] || cursor_last);
        if (stream_drop[index]) last_pending[index] <= last_pending[index] || last_offer[index];
        else if (stream_write[index]) last_pending[index] <= 1'b0;
      end
    end
  end

  wire last_waiting = (|last_window) || (|last_offer) || (|last_pending) || cursor_last;

  always @(posedge clk) begin
    if (rst_n) begin
      p_swap_pending : assert (!swap || commit_pending);
      p_swap_enable : assert (!swap || enable);
      p_swap_state : assert (!swap || (state == 4'd2) || (state == 4'd11));
      p_swap_closed : assert (!swap || (!stream_open && !mac_open && !rx_lock && !rx_close));
      p_swap_queue : assert (!swap || (held == 4'd0));
      p_swap_cursor : assert (!swap || !applied_open);
      p_swap_drained : assert (!swap || !last_waiting);
      p_swap_taken :
      assert (!(enable && commit_pending && ((state == 4'd2) || (state == 4'd11)) && streams_idle &&
          !stream_open) || swap);
    end
  end

endmodule
