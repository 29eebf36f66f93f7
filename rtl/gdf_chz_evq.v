// Reception event queue and the cursor that applies it at the beat timestamps.
module gdf_chz_evq #(
    parameter integer CURSOR_LAG = 1214
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [23:0] ts_now,
    input  wire        rx_lock,
    input  wire        rx_lock_kind,
    input  wire [23:0] rx_lock_ts,
    input  wire [ 3:0] rx_lock_num,
    input  wire        rx_close,
    input  wire        rx_close_abort,
    input  wire [23:0] rx_close_ts,
    output reg  [23:0] cursor_ts,
    output wire        cursor_start,
    output wire        cursor_last,
    output wire        cursor_abort,
    output wire        cursor_ofdm,
    output wire        cursor_dsss,
    output wire [ 3:0] cursor_rx_num,
    output wire        queue_empty,
    output wire        queue_lost,
    output wire        queue_room,
    output reg         rx_open,
    output reg         ofdm_en,
    output reg         dsss_en
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Eleven events can be pending within L, see the stream notes.
  localparam integer DEPTH = 11;
  localparam integer COUNT_W = 4;
  localparam integer ENTRY_W = 3 + GDF_RXNUM_W + GDF_TS_W;
  // ENTRY FIELDS
  localparam integer E_TS = 0;
  localparam integer E_NUM = GDF_TS_W;
  localparam integer E_KIND = E_NUM + GDF_RXNUM_W;
  localparam integer E_ABORT = E_KIND + 1;
  localparam integer E_LOCK = E_ABORT + 1;
  localparam integer AHEAD = CURSOR_LAG - 1;
  localparam [GDF_TS_W-1:0] TIME_AHEAD = AHEAD[GDF_TS_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W:0] ROOM_MAX = DEPTH[COUNT_W:0] - 2;

  reg  [    ENTRY_W-1:0] queue       [0:DEPTH-1];
  reg  [    COUNT_W-1:0] count;
  reg                    open_kind;
  reg  [GDF_RXNUM_W-1:0] open_num;
  wire [    ENTRY_W-1:0] head;
  wire [   GDF_TS_W-1:0] head_since;
  wire                   pop;
  wire [    ENTRY_W-1:0] lock_entry;
  wire [    ENTRY_W-1:0] close_entry;

  // CURSOR TIME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_ts <= {GDF_TS_W{1'b0}};
    end else begin
      cursor_ts <= ts_now - TIME_AHEAD;
    end
  end

  // HEAD DUE
  assign head = queue[0];
  assign head_since = cursor_ts - head[E_TS+:GDF_TS_W];
  assign pop = (count != {COUNT_W{1'b0}}) & ~head_since[GDF_TS_W-1];

  assign lock_entry = {1'b1, 1'b0, rx_lock_kind, rx_lock_num, rx_lock_ts};
  assign close_entry = {1'b0, rx_close_abort, 1'b0, {GDF_RXNUM_W{1'b0}}, rx_close_ts};

  // QUEUE
  // Entries shift towards the head on a pop. A close is written ahead of a lock
  // of the same cycle.
  reg [COUNT_W-1:0] base;
  reg [COUNT_W-1:0] lock_slot;
  reg [COUNT_W:0] count_sum;
  integer slot;

  always @(*) begin
    base = count - {{(COUNT_W - 1) {1'b0}}, pop};
    lock_slot = base + {{(COUNT_W - 1) {1'b0}}, rx_close};
    count_sum = {1'b0, base} + {{COUNT_W{1'b0}}, rx_close} + {{COUNT_W{1'b0}}, rx_lock};
  end

  assign queue_lost = count_sum > {1'b0, FULL};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        queue[slot] <= {ENTRY_W{1'b0}};
      end
    end else begin
      count <= queue_lost ? FULL : count_sum[COUNT_W-1:0];
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (rx_close && slot[COUNT_W-1:0] == base) begin
          queue[slot] <= close_entry;
        end else if (rx_lock && slot[COUNT_W-1:0] == lock_slot) begin
          queue[slot] <= lock_entry;
        end else if (pop && slot < DEPTH - 1) begin
          queue[slot] <= queue[slot+1];
        end
      end
    end
  end

  assign queue_empty = (count == {COUNT_W{1'b0}});

  // ROOM FOR A LOCK AND ITS CLOSE
  assign queue_room = ({1'b0, count} + {{COUNT_W{1'b0}}, rx_lock} + {{COUNT_W{1'b0}}, rx_close}) <=
      ROOM_MAX;

  // APPLIED EVENTS
  assign cursor_start = pop & head[E_LOCK];
  assign cursor_last = pop & ~head[E_LOCK];
  assign cursor_abort = cursor_last & head[E_ABORT];
  assign cursor_ofdm = (rx_open & (open_kind == GDF_KIND_OFDM)) |
      (cursor_start & (head[E_KIND] == GDF_KIND_OFDM));
  assign cursor_dsss = (rx_open & (open_kind == GDF_KIND_DSSS)) |
      (cursor_start & (head[E_KIND] == GDF_KIND_DSSS));
  assign cursor_rx_num = cursor_start ? head[E_NUM+:GDF_RXNUM_W] : open_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open   <= 1'b0;
      open_kind <= GDF_KIND_OFDM;
      open_num  <= {GDF_RXNUM_W{1'b0}};
    end else if (cursor_start) begin
      rx_open   <= 1'b1;
      open_kind <= head[E_KIND];
      open_num  <= head[E_NUM+:GDF_RXNUM_W];
    end else if (cursor_last) begin
      rx_open <= 1'b0;
    end
  end

  // DEMODULATOR ENABLES
  // Two registers take the cursor time to ADC time plus L.
  reg ofdm_s1;
  reg dsss_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofdm_s1 <= 1'b0;
      dsss_s1 <= 1'b0;
      ofdm_en <= 1'b0;
      dsss_en <= 1'b0;
    end else begin
      ofdm_s1 <= cursor_ofdm;
      dsss_s1 <= cursor_dsss;
      ofdm_en <= ofdm_s1;
      dsss_en <= dsss_s1;
    end
  end

endmodule
