// Formal top of the reception event queue: one tracked entry must be applied once, at its place in the order.
module gdf_chz_evq_formal (
    input wire        clk,
    input wire [23:0] ts_now,
    input wire        rx_lock,
    input wire        rx_lock_kind,
    input wire [23:0] rx_lock_ts,
    input wire [ 3:0] rx_lock_num,
    input wire        rx_close,
    input wire        rx_close_abort,
    input wire [23:0] rx_close_ts,
    input wire        watch,
    input wire        watch_lock
);
  localparam integer DEPTH = 11;

  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  wire [23:0] cursor_ts;
  wire        cursor_start;
  wire        cursor_last;
  wire        cursor_abort;
  wire        cursor_ofdm;
  wire        cursor_dsss;
  wire [ 3:0] cursor_rx_num;
  wire        queue_empty;
  wire        queue_lost;
  wire        rx_open;
  wire        ofdm_en;
  wire        dsss_en;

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
      .queue_room    (),
      .rx_open       (rx_open),
      .ofdm_en       (ofdm_en),
      .dsss_en       (dsss_en)
  );

  // ENTRIES HELD
  wire       applied = cursor_start || cursor_last;
  wire [3:0] pushes = {3'd0, rx_lock} + {3'd0, rx_close};
  reg  [3:0] held;
  always @(posedge clk) begin
    if (!rst_n) held <= 4'd0;
    else held <= held + pushes - {3'd0, applied};
  end

  // A push into a full queue is lost by design and flagged, so the proof
  // covers the traffic that never fills it.
  always @(*) begin
    if (rst_n) assume (!queue_lost);
  end

  // RECEPTIONS PUSHED
  // Locks and closes alternate, a close first when both come in one cycle.
  // This is the guarantee of the state machine pairing proof.
  reg pushed_open;
  always @(posedge clk) begin
    if (!rst_n) pushed_open <= 1'b0;
    else if (rx_lock) pushed_open <= 1'b1;
    else if (rx_close) pushed_open <= 1'b0;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!rx_lock || !pushed_open || rx_close);
      assume (!rx_close || pushed_open);
    end
  end

  // TRACKED ENTRY
  // A close is queued ahead of a lock of the same cycle.
  reg        armed;
  reg        token_lock;
  reg        token_kind;
  reg  [3:0] token_num;
  reg        token_abort;
  reg  [3:0] ahead;
  wire       take_close = rx_close && !(rx_lock && watch_lock);
  wire       take = rst_n && watch && !armed && (rx_lock || rx_close);
  wire       token_out = armed && applied && (ahead == 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      ahead <= 4'd0;
    end else if (take) begin
      armed       <= 1'b1;
      token_lock  <= !take_close;
      token_kind  <= rx_lock_kind;
      token_num   <= rx_lock_num;
      token_abort <= rx_close_abort;
      ahead       <= held - {3'd0, applied} + {3'd0, rx_close && !take_close};
    end else if (token_out) begin
      armed <= 1'b0;
    end else if (armed && applied) begin
      ahead <= ahead - 4'd1;
    end
  end

  // APPLIED RECEPTION
  reg model_open;
  reg model_kind;
  reg [3:0] model_num;
  always @(posedge clk) begin
    if (!rst_n) begin
      model_open <= 1'b0;
      model_kind <= 1'b0;
      model_num  <= 4'd0;
    end else if (cursor_start) begin
      model_open <= 1'b1;
      model_kind <= cursor_dsss;
      model_num  <= cursor_rx_num;
    end else if (cursor_last) begin
      model_open <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_empty : assert (queue_empty == (held == 4'd0));
      p_one_applied : assert (!(cursor_start && cursor_last));
      p_token_kind : assert (!token_out || (cursor_start == token_lock));
      p_token_lock :
      assert (!(token_out && token_lock) ||
          ((cursor_rx_num == token_num) && (cursor_dsss == token_kind) && (cursor_ofdm == !token_kind)));
      p_token_close : assert (!(token_out && !token_lock) || (cursor_abort == token_abort));
      p_start_closed : assert (!cursor_start || !model_open);
      p_last_open : assert (!cursor_last || model_open);
      p_open : assert (rx_open == model_open);
      p_open_kind :
      assert (!model_open || cursor_start || cursor_last ||
          ((cursor_dsss == model_kind) && (cursor_ofdm == !model_kind) && (cursor_rx_num == model_num)));
      h_token_held : assert (!armed || (ahead < held));
      h_held : assert (held <= DEPTH[3:0]);
    end
  end

endmodule
