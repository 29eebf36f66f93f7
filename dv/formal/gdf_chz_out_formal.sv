// Formal top of one output stream: every written beat leaves in order with its own fields and the tags the stream rules give it.
module gdf_chz_out_formal (
    input wire        clk,
    input wire [ 3:0] cfg_chain_mask,
    input wire        beat_valid,
    input wire [31:0] beat_data,
    input wire [23:0] cursor_ts,
    input wire [ 3:0] cursor_rx_num,
    input wire        cursor_start,
    input wire        cursor_last,
    input wire        cursor_abort,
    input wire        cursor_relock,
    input wire        cursor_ofdm,
    input wire        cursor_dsss,
    input wire        cursor_enable,
    input wire        cursor_fall,
    input wire        tready,
    input wire        watch
);
  localparam integer DEPTH = 16;
  localparam integer START = 28;
  localparam integer RELOCK = 29;
  localparam integer GAP = 30;
  localparam integer ABORT = 31;
  localparam integer OFDM = 32;
  localparam integer DSSS = 33;

  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  wire         tvalid;
  wire [127:0] tdata;
  wire [ 33:0] tuser;
  wire         tlast;
  wire         close_wait;
  wire         ovf_inc;

  gdf_chz_out #(
      .NUM_CHAINS(1)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_chain_mask(cfg_chain_mask),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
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
      .close_wait    (close_wait),
      .tvalid        (tvalid),
      .tready        (tready),
      .tdata         (tdata),
      .tuser         (tuser),
      .tlast         (tlast),
      .ovf_inc       (ovf_inc)
  );

  // TAG WINDOW
  // Tag order: start, last, abort, relock, ofdm, dsss.
  wire [5:0] cursor_tags = {
    cursor_dsss, cursor_ofdm, cursor_relock, cursor_abort, cursor_last, cursor_start
  };
  reg [5:0] seen_tags;
  reg seen_fall;
  always @(posedge clk) begin
    if (!rst_n || beat_valid) begin
      seen_tags <= 6'd0;
      seen_fall <= 1'b0;
    end else begin
      seen_tags <= seen_tags | cursor_tags;
      seen_fall <= seen_fall | cursor_fall;
    end
  end

  // OFFERED BEAT
  reg        offer;
  reg [ 5:0] offer_tags;
  reg [23:0] offer_ts;
  reg [ 3:0] offer_num;
  reg [31:0] offer_data;
  always @(posedge clk) begin
    if (!rst_n) begin
      offer      <= 1'b0;
      offer_tags <= 6'd0;
    end else begin
      offer      <= beat_valid && (cursor_enable || cursor_fall || seen_fall);
      offer_tags <= seen_tags | cursor_tags;
      offer_ts   <= cursor_ts;
      offer_num  <= cursor_rx_num;
      offer_data <= beat_data;
    end
  end

  // FIFO MODEL
  wire pop = tvalid && tready;
  reg [4:0] held;
  wire room = (held != DEPTH[4:0]) || pop;
  wire written = offer && room;
  wire dropped = offer && !room;
  reg [5:0] pend_tags;
  reg pend_gap;
  wire [6:0] word_tags = {pend_gap, offer_tags | pend_tags};
  wire [31:0] word_data = cfg_chain_mask[0] ? offer_data : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held      <= 5'd0;
      pend_tags <= 6'd0;
      pend_gap  <= 1'b0;
    end else begin
      held <= held + {4'd0, written} - {4'd0, pop};
      if (dropped) begin
        pend_tags <= pend_tags | offer_tags;
        pend_gap  <= 1'b1;
      end else if (written) begin
        pend_tags <= 6'd0;
        pend_gap  <= 1'b0;
      end
    end
  end

  // TRACKED WORD
  reg armed;
  reg [6:0] token;
  reg [23:0] token_ts;
  reg [3:0] token_num;
  reg [31:0] token_data;
  reg [4:0] ahead;
  wire take = written && watch && !armed;
  wire token_out = armed && pop && (ahead == 5'd0);
  wire [6:0] out_tags = {
    tuser[GAP], tuser[DSSS], tuser[OFDM], tuser[RELOCK], tuser[ABORT], tlast, tuser[START]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      ahead <= 5'd0;
      token <= 7'd0;
    end else if (take) begin
      armed <= 1'b1;
      token <= word_tags;
      token_ts <= offer_ts;
      token_num <= offer_num;
      token_data <= word_data;
      ahead <= held - {4'd0, pop};
    end else if (token_out) begin
      armed <= 1'b0;
    end else if (armed && pop) begin
      ahead <= ahead - 5'd1;
    end
  end

  wire [66:0] slot_word = u_out.u_fifo.mem[u_out.u_fifo.rd_ptr+ahead[3:0]];
  wire [6:0] slot_tags = {
    slot_word[62],
    slot_word[65],
    slot_word[64],
    slot_word[61],
    slot_word[63],
    slot_word[66],
    slot_word[60]
  };

  always @(posedge clk) begin
    if (rst_n) begin
      p_valid : assert (tvalid == (held != 5'd0));
      p_drop_counted : assert (ovf_inc == $past(dropped));
      p_token_tags : assert (!token_out || (out_tags == token));
      p_token_fields :
      assert (!token_out || ((tuser[23:0] == token_ts) && (tuser[27:24] == token_num) &&
          (tdata == {96'd0, token_data})));
      h_token_held : assert (!armed || (ahead < held));
      h_held : assert (held <= DEPTH[4:0]);
      // induction helpers on the stage registers
      h_count : assert (u_out.u_fifo.count == held);
      h_pointers : assert (u_out.u_fifo.wr_ptr == u_out.u_fifo.rd_ptr + held[3:0]);
      h_slot :
      assert (!armed || ((slot_tags == token) && (slot_word[31:0] == token_data) &&
          (slot_word[55:32] == token_ts) && (slot_word[59:56] == token_num)));
      h_window : assert ((u_out.window_acc == seen_tags) && (u_out.fall_acc == seen_fall));
      h_offer : assert ((u_out.tag_valid == offer) && (!offer || (u_out.tag_flags == offer_tags)));
      h_offer_fields :
      assert (!offer || ((u_out.tag_ts == offer_ts) && (u_out.tag_rx_num == offer_num) &&
          (u_out.tag_data == offer_data)));
      h_pending : assert ((u_out.pend_flags == pend_tags) && (u_out.pend_gap == pend_gap));
    end
  end

endmodule
