// Bound checks of the channelizer output stage: stream handshake, FIFOs, tag order, stream idle and relock spacing.

// TOP
module gdf_chz_sva #(
    parameter integer NC         = 4,
    parameter integer MIN_DELAY  = 2,
    parameter integer DELAY_P20  = 2,
    parameter integer DELAY_S20  = 2,
    parameter integer DELAY_P40  = 2,
    parameter integer DELAY_P80  = 2,
    parameter integer DELAY_W160 = 2,
    parameter integer DATA_LAT   = 1216
) (
    input wire          clk,
    input wire          rst_n,
    input wire          streams_idle,
    input wire          queue_empty,
    input wire          queue_lost,
    input wire          rx_open,
    input wire [   4:0] line_valid,
    input wire [NC-1:0] w160_valid,
    input wire [NC-1:0] p80_valid,
    input wire [NC-1:0] p40_valid,
    input wire [NC-1:0] p20_valid,
    input wire [NC-1:0] meas_chain_valid,
    input wire          rx_lock,
    input wire          rx_close,
    input wire          relock_valid,
    input wire          cursor_start,
    input wire          cursor_last,
    input wire [   4:0] beat_valid,
    input wire [   4:0] stream_drop,
    input wire [   4:0] stream_write
);

  // DELAY BUDGET
  // Each leg needs a delay line of at least two cycles to reach L.
  initial begin
    a_delay_budget :
    assert (DELAY_P20 >= MIN_DELAY && DELAY_S20 >= MIN_DELAY && DELAY_P40 >= MIN_DELAY &&
        DELAY_P80 >= MIN_DELAY && DELAY_W160 >= MIN_DELAY)
    else $fatal(1, "gdf_chz: tree latency leaves no room for L");
  end

  // LEG SLOTS
  a_one_leg_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_valid));

  // CHAINS IN LOCKSTEP
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w160_valid == {NC{w160_valid[0]}}) && (p80_valid == {NC{p80_valid[0]}}) &&
      (p40_valid == {NC{p40_valid[0]}}) && (p20_valid == {NC{p20_valid[0]}}) &&
      (meas_chain_valid == {NC{meas_chain_valid[0]}}));

  // EVENT QUEUE AND IDLE
  a_queue_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_lost);

  a_idle_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) streams_idle |-> queue_empty && !rx_open);

  // DRAINED AT IDLE
  // Entries are counted from the queue ports, and an applied close is followed
  // through the window of the next beat, the tag register and the dropped
  // beats of every stream until a beat is written. A beat whose window holds
  // a close is always admitted.
  reg [3:0] entries;
  reg applied_open;
  reg [4:0] last_window;
  reg [4:0] last_offer;
  reg [4:0] last_pending;
  wire [3:0] entries_next = entries + {3'd0, rx_lock} + {3'd0, rx_close} -
      {3'd0, cursor_start || cursor_last};
  integer stream;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries      <= 4'd0;
      applied_open <= 1'b0;
      last_window  <= 5'd0;
      last_offer   <= 5'd0;
      last_pending <= 5'd0;
    end else begin
      entries <= (entries_next > 4'd11) ? 4'd11 : entries_next;
      if (cursor_start) applied_open <= 1'b1;
      else if (cursor_last) applied_open <= 1'b0;
      for (stream = 0; stream < 5; stream = stream + 1) begin
        if (stream_drop[stream]) last_pending[stream] <= last_pending[stream] || last_offer[stream];
        else if (stream_write[stream]) last_pending[stream] <= 1'b0;
        last_offer[stream] <= beat_valid[stream] && (last_window[stream] || cursor_last);
        if (beat_valid[stream]) last_window[stream] <= 1'b0;
        else last_window[stream] <= last_window[stream] || cursor_last;
      end
    end
  end

  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      streams_idle |-> (entries == 4'd0) && !applied_open && (last_window == 5'd0) &&
      (last_offer == 5'd0) && (last_pending == 5'd0) && !cursor_last && !rx_lock && !rx_close);

  // RELOCK SPACING
  // A relock pulse replaces the window of the pulse before it, so two pulses
  // must be at least L apart.
  reg [10:0] since_relock;
  reg        relock_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_relock <= 11'd0;
      relock_seen  <= 1'b0;
    end else if (relock_valid) begin
      since_relock <= 11'd1;
      relock_seen  <= 1'b1;
    end else if (since_relock < DATA_LAT[10:0]) begin
      since_relock <= since_relock + 11'd1;
    end
  end

  a_relock_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   relock_valid && relock_seen |-> since_relock >= DATA_LAT[10:0]);

endmodule

bind gdf_chz_streams gdf_chz_sva #(
    .NC        (NC),
    .DELAY_P20 (DELAY_P20),
    .DELAY_S20 (DELAY_S20),
    .DELAY_P40 (DELAY_P40),
    .DELAY_P80 (DELAY_P80),
    .DELAY_W160(DELAY_W160),
    .DATA_LAT  (GDF_DATA_LAT)
) u_chz_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .streams_idle(streams_idle),
    .queue_empty(queue_empty),
    .queue_lost(queue_lost),
    .rx_open(rx_open),
    .line_valid(line_valid),
    .w160_valid(w160_valid),
    .p80_valid(p80_valid),
    .p40_valid(p40_valid),
    .p20_valid(p20_valid),
    .meas_chain_valid(meas_chain_valid),
    .rx_lock(rx_lock),
    .rx_close(rx_close),
    .relock_valid(relock_valid),
    .cursor_start(cursor_start),
    .cursor_last(cursor_last),
    .beat_valid(beat_valid),
    .stream_drop({
      g_out[4].u_out.drop,
      g_out[3].u_out.drop,
      g_out[2].u_out.drop,
      g_out[1].u_out.drop,
      g_out[0].u_out.drop
    }),
    .stream_write({
      g_out[4].u_out.write,
      g_out[3].u_out.write,
      g_out[2].u_out.write,
      g_out[1].u_out.write,
      g_out[0].u_out.write
    })
);

// STREAM
// The stream and FIFO checkers share this file with the unit checker.
/* verilator lint_off DECLFILENAME */
module gdf_chz_out_sva #(
    parameter integer WORD_W = 163
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tvalid,
    input wire              tready,
    input wire [     127:0] tdata,
    input wire [      33:0] tuser,
    input wire              tlast,
    input wire              write,
    input wire              drop,
    input wire              ovf_inc,
    input wire [WORD_W-1:0] word_in,
    input wire              beat_valid,
    input wire [       5:0] cursor_tags,
    input wire              cursor_enable,
    input wire              cursor_fall,
    input wire              tag_valid
);

  localparam integer START = 28;
  localparam integer RELOCK = 29;
  localparam integer GAP = 30;
  localparam integer ABORT = 31;
  localparam integer OFDM = 32;
  localparam integer DSSS = 33;
  localparam integer LAST = WORD_W - 1;
  localparam integer TUSER_LSB = WORD_W - 35;

  // AXI4-STREAM
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> ovf_inc);

  a_no_write_and_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && drop));

  // RECEPTION ORDER
  // Read in cursor order, tlast closes the reception open on the stream and
  // START opens the next one, so a START alone finds the stream closed, a
  // tlast finds it open, and a beat without START carries the kind of the
  // reception open before it.
  reg        open_written;
  reg  [1:0] open_kind;
  wire       word_start;
  wire       word_last;
  wire       word_abort;
  wire [1:0] word_kind;

  assign word_start = word_in[TUSER_LSB+START];
  assign word_last  = word_in[LAST];
  assign word_abort = word_in[TUSER_LSB+ABORT];
  assign word_kind  = {word_in[TUSER_LSB+DSSS], word_in[TUSER_LSB+OFDM]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_written <= 1'b0;
      open_kind    <= 2'b00;
    end else if (write) begin
      if (word_start) begin
        open_written <= 1'b1;
        open_kind    <= word_kind;
      end else if (word_last) begin
        open_written <= 1'b0;
      end
    end
  end

  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && word_start && !word_last |-> !open_written);

  a_last_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n) write && word_last |-> open_written);

  a_abort_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) write && word_abort |-> word_last);

  a_start_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && word_start |-> (word_kind == 2'b01) || (word_kind == 2'b10));

  a_open_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && !word_start |-> word_kind == (open_written ? open_kind : 2'b00));

  // TAGS OF EVERY BEAT
  // A model of the window, admission, drop and pending rules gives the tags of
  // each written beat, kept in order of writing. The events since the last
  // written beat are followed in cursor order: whether any came, whether the
  // first was a close and an abort, the kind held up to the first event,
  // whether the latest was a lock and its kind.
  localparam integer DEPTH = 16;
  // cursor tags: start, last, abort, relock, ofdm, dsss
  wire at_start = cursor_tags[0];
  wire at_last = cursor_tags[1];
  wire at_abort = cursor_tags[2];
  wire at_relock = cursor_tags[3];
  wire [1:0] at_kind = cursor_tags[5:4];
  // span state: any, first close, its abort, relock, open kind, latest lock, its kind, any close
  reg win_any;
  reg win_close;
  reg win_abort;
  reg win_relock;
  reg [1:0] win_open;
  reg win_lock;
  reg [1:0] win_lock_kind;
  reg win_closed;
  reg seen_fall;
  reg offer;
  reg offer_any;
  reg offer_close;
  reg offer_abort;
  reg offer_relock;
  reg [1:0] offer_open;
  reg offer_lock;
  reg [1:0] offer_lock_kind;
  reg pend_any;
  reg pend_close;
  reg pend_abort;
  reg pend_relock;
  reg [1:0] pend_open;
  reg pend_lock;
  reg [1:0] pend_lock_kind;
  reg [4:0] held;
  reg pend_gap;
  reg dropped_q;
  reg [6:0] model_tags[0:DEPTH-1];

  // window with this cursor time
  wire now_any = win_any || at_start || at_last;
  wire now_close = win_any ? win_close : at_last;
  wire now_abort = win_any ? win_abort : (at_last && at_abort);
  wire now_relock = win_relock || at_relock;
  wire [1:0] now_open = (win_any || (at_start && !at_last)) ? win_open : (win_open | at_kind);
  wire now_lock = at_start || (!at_last && win_lock);
  wire [1:0] now_lock_kind = at_start ? at_kind : win_lock_kind;
  wire now_closed = win_closed || at_last;

  // pending runs ahead of the offered beat
  wire word_any = pend_any || offer_any;
  wire word_close = pend_any ? pend_close : offer_close;
  wire word_abort_m = pend_any ? pend_abort : offer_abort;
  wire word_relock = pend_relock || offer_relock;
  wire [1:0] word_open = pend_any ? pend_open : (pend_open | offer_open);
  wire word_lock = offer_any ? offer_lock : pend_lock;
  wire [1:0] word_lock_kind = offer_any ? offer_lock_kind : pend_lock_kind;
  wire [1:0] word_kind_m = word_lock ? word_lock_kind : word_open;

  wire pop = tvalid && tready;
  wire room = (held != DEPTH[4:0]) || pop;
  wire offer_written = offer && room;
  wire offer_dropped = offer && !room;
  wire [6:0] word_tags = {
    pend_gap, word_kind_m[1], word_kind_m[0], word_relock, word_abort_m, word_close, word_lock
  };
  wire [4:0] write_slot = held - {4'd0, pop};
  wire [6:0] out_tags = {
    tuser[GAP], tuser[DSSS], tuser[OFDM], tuser[RELOCK], tuser[ABORT], tlast, tuser[START]
  };
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_any         <= 1'b0;
      win_close       <= 1'b0;
      win_abort       <= 1'b0;
      win_relock      <= 1'b0;
      win_open        <= 2'b00;
      win_lock        <= 1'b0;
      win_lock_kind   <= 2'b00;
      win_closed      <= 1'b0;
      seen_fall       <= 1'b0;
      offer           <= 1'b0;
      offer_any       <= 1'b0;
      offer_close     <= 1'b0;
      offer_abort     <= 1'b0;
      offer_relock    <= 1'b0;
      offer_open      <= 2'b00;
      offer_lock      <= 1'b0;
      offer_lock_kind <= 2'b00;
      pend_any        <= 1'b0;
      pend_close      <= 1'b0;
      pend_abort      <= 1'b0;
      pend_relock     <= 1'b0;
      pend_open       <= 2'b00;
      pend_lock       <= 1'b0;
      pend_lock_kind  <= 2'b00;
      held            <= 5'd0;
      pend_gap        <= 1'b0;
      dropped_q       <= 1'b0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) model_tags[slot] <= 7'd0;
    end else begin
      if (beat_valid) begin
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
      offer           <= beat_valid && (cursor_enable || cursor_fall || seen_fall || now_closed);
      offer_any       <= beat_valid && now_any;
      offer_close     <= beat_valid && now_close;
      offer_abort     <= beat_valid && now_abort;
      offer_relock    <= beat_valid && now_relock;
      offer_open      <= beat_valid ? now_open : 2'b00;
      offer_lock      <= beat_valid && now_lock;
      offer_lock_kind <= beat_valid ? now_lock_kind : 2'b00;
      held            <= held + {4'd0, offer_written} - {4'd0, pop};
      dropped_q       <= offer_dropped;
      if (offer_dropped) begin
        pend_any       <= word_any;
        pend_close     <= word_close;
        pend_abort     <= word_abort_m;
        pend_relock    <= word_relock;
        pend_open      <= word_open;
        pend_lock      <= word_lock;
        pend_lock_kind <= word_lock_kind;
        pend_gap       <= 1'b1;
      end else if (offer_written) begin
        pend_any       <= 1'b0;
        pend_close     <= 1'b0;
        pend_abort     <= 1'b0;
        pend_relock    <= 1'b0;
        pend_open      <= 2'b00;
        pend_lock      <= 1'b0;
        pend_lock_kind <= 2'b00;
        pend_gap       <= 1'b0;
      end
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (offer_written && (slot[4:0] == write_slot)) model_tags[slot] <= word_tags;
        else if (pop && (slot < DEPTH - 1)) model_tags[slot] <= model_tags[slot+1];
      end
    end
  end

  a_valid_held_beats :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (held != 5'd0));

  a_beat_tags :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_tags == model_tags[0]);

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_inc == dropped_q);

  // No close is discarded, with ENABLE low or high.
  a_close_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && now_closed |=> tag_valid);

endmodule

bind gdf_chz_out gdf_chz_out_sva #(
    .WORD_W(WORD_W)
) u_chz_out_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(tvalid),
    .tready(tready),
    .tdata(tdata),
    .tuser(tuser),
    .tlast(tlast),
    .write(write),
    .drop(drop),
    .ovf_inc(ovf_inc),
    .word_in(word_in),
    .beat_valid(beat_valid),
    .cursor_tags({
      cursor_dsss, cursor_ofdm, cursor_relock, cursor_abort, cursor_last, cursor_start
    }),
    .cursor_enable(cursor_enable),
    .cursor_fall(cursor_fall),
    .tag_valid(tag_valid)
);

// FIFO
module gdf_chz_fifo_sva #(
    parameter integer WIDTH = 163,
    parameter integer DEPTH = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_en,
    input wire [WIDTH-1:0] rd_data,
    input wire             empty,
    input wire             full
);

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !full || rd_en);

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !empty);

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(empty && full));

  // WORD ORDER
  // A shift-register model holds the words in order of writing.
  reg     [WIDTH-1:0] model[0:DEPTH-1];
  reg     [     31:0] held;
  integer             slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 32'd0;
    end else begin
      held <= held + {31'd0, wr_en} - {31'd0, rd_en};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (wr_en && (slot == held - {31'd0, rd_en})) model[slot] <= wr_data;
        else if (rd_en && (slot < DEPTH - 1)) model[slot] <= model[slot+1];
      end
    end
  end

  a_words_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (held == 32'd0)) && (full == (held == DEPTH)));

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_data == model[0]);

endmodule

bind gdf_chz_fifo gdf_chz_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chz_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_data(rd_data),
    .empty  (empty),
    .full   (full)
);

// EVENT QUEUE
module gdf_chz_evq_sva #(
    parameter integer DEPTH = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       rx_lock,
    input wire       rx_lock_kind,
    input wire [3:0] rx_lock_num,
    input wire       rx_close,
    input wire       rx_close_abort,
    input wire       cursor_start,
    input wire       cursor_last,
    input wire       cursor_abort,
    input wire       cursor_ofdm,
    input wire       cursor_dsss,
    input wire [3:0] cursor_rx_num,
    input wire       queue_empty,
    input wire       rx_open
);

  // ENTRY ORDER
  // Entries are {lock, abort, kind, number}. A close is queued ahead of a lock
  // of the same cycle, and a push into a full queue is lost.
  reg     [ 6:0] model                                 [0:DEPTH];
  reg     [31:0] held;
  reg            open_model;
  wire           applied = cursor_start || cursor_last;
  wire    [31:0] base = held - {31'd0, applied};
  wire    [31:0] lock_slot = base + {31'd0, rx_close};
  wire    [ 6:0] head = model[0];
  integer        slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= 32'd0;
      open_model <= 1'b0;
    end else begin
      if (lock_slot + {31'd0, rx_lock} > DEPTH) held <= DEPTH;
      else held <= lock_slot + {31'd0, rx_lock};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (rx_close && (slot == base)) model[slot] <= {1'b0, rx_close_abort, 5'd0};
        else if (rx_lock && (slot == lock_slot)) model[slot] <= {2'b10, rx_lock_kind, rx_lock_num};
        else if (applied) model[slot] <= model[slot+1];
      end
      if (cursor_start) open_model <= 1'b1;
      else if (cursor_last) open_model <= 1'b0;
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_empty == (held == 32'd0));

  a_one_applied :
  assert property (@(posedge clk) disable iff (!rst_n) !(cursor_start && cursor_last));

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> cursor_start == head[6]);

  a_lock_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cursor_start |-> (cursor_rx_num == head[3:0]) && (head[4] ? cursor_dsss : cursor_ofdm));

  a_close_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cursor_last |-> cursor_abort == head[5]);

  a_cursor_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open == open_model);

endmodule

bind gdf_chz_evq gdf_chz_evq_sva #(
    .DEPTH(DEPTH)
) u_chz_evq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_lock       (rx_lock),
    .rx_lock_kind  (rx_lock_kind),
    .rx_lock_num   (rx_lock_num),
    .rx_close      (rx_close),
    .rx_close_abort(rx_close_abort),
    .cursor_start  (cursor_start),
    .cursor_last   (cursor_last),
    .cursor_abort  (cursor_abort),
    .cursor_ofdm   (cursor_ofdm),
    .cursor_dsss   (cursor_dsss),
    .cursor_rx_num (cursor_rx_num),
    .queue_empty   (queue_empty),
    .rx_open       (rx_open)
);
/* verilator lint_on DECLFILENAME */
