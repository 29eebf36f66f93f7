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

  // EVENTS SINCE THE LAST WRITTEN BEAT
  // Followed in cursor order: whether any came, whether the first was a close
  // and an abort, the kind held up to the first event, whether the latest was
  // a lock and its kind, and whether any was a close. A close and a lock of
  // one cursor time count as the close first.
  reg win_any;
  reg win_close;
  reg win_abort;
  reg win_relock;
  reg [1:0] win_open;
  reg win_lock;
  reg [1:0] win_lock_kind;
  reg win_closed;
  reg seen_fall;
  wire [1:0] cursor_kind = {cursor_dsss, cursor_ofdm};
  wire now_any = win_any || cursor_start || cursor_last;
  wire now_close = win_any ? win_close : cursor_last;
  wire now_abort = win_any ? win_abort : (cursor_last && cursor_abort);
  wire now_relock = win_relock || cursor_relock;
  wire [1:0] now_open = (win_any || (cursor_start && !cursor_last)) ? win_open :
      (win_open | cursor_kind);
  wire now_lock = cursor_start || (!cursor_last && win_lock);
  wire [1:0] now_lock_kind = cursor_start ? cursor_kind : win_lock_kind;
  wire now_closed = win_closed || cursor_last;

  always @(posedge clk) begin
    if (!rst_n || beat_valid) begin
      win_any       <= 1'b0;
      win_close     <= 1'b0;
      win_abort     <= 1'b0;
      win_relock    <= 1'b0;
      win_open      <= 2'b00;
      win_lock      <= 1'b0;
      win_lock_kind <= 2'b00;
      win_closed    <= 1'b0;
      seen_fall     <= 1'b0;
    end else begin
      win_any       <= now_any;
      win_close     <= now_close;
      win_abort     <= now_abort;
      win_relock    <= now_relock;
      win_open      <= now_open;
      win_lock      <= now_lock;
      win_lock_kind <= now_lock_kind;
      win_closed    <= now_closed;
      seen_fall     <= seen_fall | cursor_fall;
    end
  end

  // OFFERED BEAT
  // A beat is admitted with ENABLE high at its timestamp, or with a fall or a
  // close in its window.
  reg        offer;
  reg        offer_any;
  reg        offer_close;
  reg        offer_abort;
  reg        offer_relock;
  reg [ 1:0] offer_open;
  reg        offer_lock;
  reg [ 1:0] offer_lock_kind;
  reg [23:0] offer_ts;
  reg [ 3:0] offer_num;
  reg [31:0] offer_data;
  always @(posedge clk) begin
    if (!rst_n) begin
      offer           <= 1'b0;
      offer_any       <= 1'b0;
      offer_close     <= 1'b0;
      offer_abort     <= 1'b0;
      offer_relock    <= 1'b0;
      offer_open      <= 2'b00;
      offer_lock      <= 1'b0;
      offer_lock_kind <= 2'b00;
    end else begin
      offer           <= beat_valid && (cursor_enable || cursor_fall || seen_fall || now_closed);
      offer_any       <= beat_valid && now_any;
      offer_close     <= beat_valid && now_close;
      offer_abort     <= beat_valid && now_abort;
      offer_relock    <= beat_valid && now_relock;
      offer_open      <= beat_valid ? now_open : 2'b00;
      offer_lock      <= beat_valid && now_lock;
      offer_lock_kind <= beat_valid ? now_lock_kind : 2'b00;
      offer_ts        <= cursor_ts;
      offer_num       <= cursor_rx_num;
      offer_data      <= beat_data;
    end
  end

  // FIFO MODEL
  // The events of dropped beats run ahead of those of the next written beat.
  wire        pop = tvalid && tready;
  reg  [ 4:0] held;
  wire        room = (held != DEPTH[4:0]) || pop;
  wire        written = offer && room;
  wire        dropped = offer && !room;
  reg         pend_any;
  reg         pend_close;
  reg         pend_abort;
  reg         pend_relock;
  reg  [ 1:0] pend_open;
  reg         pend_lock;
  reg  [ 1:0] pend_lock_kind;
  reg         pend_gap;
  wire        word_any = pend_any || offer_any;
  wire        word_close = pend_any ? pend_close : offer_close;
  wire        word_abort = pend_any ? pend_abort : offer_abort;
  wire        word_relock = pend_relock || offer_relock;
  wire [ 1:0] word_open = pend_any ? pend_open : (pend_open | offer_open);
  wire        word_lock = offer_any ? offer_lock : pend_lock;
  wire [ 1:0] word_lock_kind = offer_any ? offer_lock_kind : pend_lock_kind;
  // a START beat carries the kind of the reception it starts
  wire [ 1:0] word_kind = word_lock ? word_lock_kind : word_open;
  // tag order: start, last, abort, relock, ofdm, dsss, gap
  wire [ 6:0] word_tags = {pend_gap, word_kind, word_relock, word_abort, word_close, word_lock};
  wire [31:0] word_data = cfg_chain_mask[0] ? offer_data : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held           <= 5'd0;
      pend_any       <= 1'b0;
      pend_close     <= 1'b0;
      pend_abort     <= 1'b0;
      pend_relock    <= 1'b0;
      pend_open      <= 2'b00;
      pend_lock      <= 1'b0;
      pend_lock_kind <= 2'b00;
      pend_gap       <= 1'b0;
    end else begin
      held <= held + {4'd0, written} - {4'd0, pop};
      if (dropped) begin
        pend_any       <= word_any;
        pend_close     <= word_close;
        pend_abort     <= word_abort;
        pend_relock    <= word_relock;
        pend_open      <= word_open;
        pend_lock      <= word_lock;
        pend_lock_kind <= word_lock_kind;
        pend_gap       <= 1'b1;
      end else if (written) begin
        pend_any       <= 1'b0;
        pend_close     <= 1'b0;
        pend_abort     <= 1'b0;
        pend_relock    <= 1'b0;
        pend_open      <= 2'b00;
        pend_lock      <= 1'b0;
        pend_lock_kind <= 2'b00;
        pend_gap       <= 1'b0;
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
      h_window :
      assert ((u_out.window_acc == {win_closed, win_any, win_lock ? win_lock_kind : 2'b00, win_open,
                                     win_relock, win_abort, win_close, win_lock}) &&
          (u_out.fall_acc == seen_fall));
      h_offer :
      assert ((u_out.tag_valid == offer) && (u_out.tag_flags[8:0] == {offer_any, offer_lock ?
          offer_lock_kind : 2'b00, offer_open, offer_relock, offer_abort, offer_close, offer_lock}));
      h_offer_fields :
      assert (!offer || ((u_out.tag_ts == offer_ts) && (u_out.tag_rx_num == offer_num) &&
          (u_out.tag_data == offer_data)));
      h_pending :
      assert ((u_out.pend_flags[8:0] == {pend_any, pend_lock ? pend_lock_kind : 2'b00, pend_open,
                                          pend_relock, pend_abort, pend_close, pend_lock}) &&
          (u_out.pend_gap == pend_gap));
    end
  end

endmodule
