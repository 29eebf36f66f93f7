// One output stream: beat tags over the cursor window, drop handling, FIFO and AXI4-Stream master.
module gdf_chz_out #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Mask bits at and above NUM_CHAINS have no lane.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              3:0] cfg_chain_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     beat_valid,
    input  wire [NUM_CHAINS*32-1:0] beat_data,
    input  wire [             23:0] cursor_ts,
    input  wire [              3:0] cursor_rx_num,
    input  wire                     cursor_start,
    input  wire                     cursor_last,
    input  wire                     cursor_abort,
    input  wire                     cursor_relock,
    input  wire                     cursor_ofdm,
    input  wire                     cursor_dsss,
    input  wire                     cursor_enable,
    input  wire                     cursor_fall,
    output wire                     close_wait,
    output wire                     tvalid,
    input  wire                     tready,
    output wire [            127:0] tdata,
    output wire [             33:0] tuser,
    output wire                     tlast,
    output reg                      ovf_inc
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = NUM_CHAINS * GDF_LANE_W;
  localparam integer WORD_W = DATA_W + GDF_TUSER_W + 1;
  localparam integer FIFO_DEPTH = 16;
  localparam integer FIFO_ADDR_W = 4;
  // EVENT SUMMARY
  // The lock and close events of a window, or of a run of dropped beats, are
  // kept in cursor order as far as the beat tags need them.
  localparam integer SUM_START = 0;  // the latest event is a lock
  localparam integer SUM_LAST = 1;  // the first event is a close
  localparam integer SUM_ABORT = 2;  // that close is an abort
  localparam integer SUM_RELOCK = 3;
  localparam integer SUM_OPEN_OFDM = 4;  // kind up to the first event, unless it is a lock
  localparam integer SUM_OPEN_DSSS = 5;
  localparam integer SUM_LOCK_OFDM = 6;  // kind of the latest lock
  localparam integer SUM_LOCK_DSSS = 7;
  localparam integer SUM_SEEN = 8;  // any event
  localparam integer SUM_CLOSED = 9;  // any close
  localparam integer SUM_W = 10;

  // Summary of the events of `early` followed by those of `late`.
  function [SUM_W-1:0] merge;
    input [SUM_W-1:0] early;
    input [SUM_W-1:0] late;
    begin
      merge[SUM_SEEN]   = early[SUM_SEEN] | late[SUM_SEEN];
      merge[SUM_CLOSED] = early[SUM_CLOSED] | late[SUM_CLOSED];
      merge[SUM_RELOCK] = early[SUM_RELOCK] | late[SUM_RELOCK];
      if (early[SUM_SEEN]) begin
        merge[SUM_ABORT:SUM_LAST]          = early[SUM_ABORT:SUM_LAST];
        merge[SUM_OPEN_DSSS:SUM_OPEN_OFDM] = early[SUM_OPEN_DSSS:SUM_OPEN_OFDM];
      end else begin
        merge[SUM_ABORT:SUM_LAST] = late[SUM_ABORT:SUM_LAST];
        merge[SUM_OPEN_DSSS:SUM_OPEN_OFDM] = early[SUM_OPEN_DSSS:SUM_OPEN_OFDM] |
            late[SUM_OPEN_DSSS:SUM_OPEN_OFDM];
      end
      if (late[SUM_SEEN]) begin
        merge[SUM_START]                   = late[SUM_START];
        merge[SUM_LOCK_DSSS:SUM_LOCK_OFDM] = late[SUM_LOCK_DSSS:SUM_LOCK_OFDM];
      end else begin
        merge[SUM_START]                   = early[SUM_START];
        merge[SUM_LOCK_DSSS:SUM_LOCK_OFDM] = early[SUM_LOCK_DSSS:SUM_LOCK_OFDM];
      end
    end
  endfunction

  // CURSOR WINDOW
  // A close and a lock of one cursor time count as the close first. A beat
  // whose window holds a close is admitted with ENABLE low, because a lock in
  // the cycle of the fall is closed one cursor time later and its START beat
  // may already be the first beat at or after the fall.
  wire [      1:0] cursor_kind;
  wire             cursor_lock_only;
  wire [SUM_W-1:0] cursor_sum;
  reg  [SUM_W-1:0] window_acc;
  reg              fall_acc;
  wire [SUM_W-1:0] window_sum;
  wire             admit;

  assign cursor_kind = {cursor_dsss, cursor_ofdm};
  assign cursor_lock_only = cursor_start & ~cursor_last;
  assign cursor_sum = {
    cursor_last,
    cursor_start | cursor_last,
    cursor_start ? cursor_kind : 2'b00,
    cursor_lock_only ? 2'b00 : cursor_kind,
    cursor_relock,
    cursor_last & cursor_abort,
    cursor_last,
    cursor_start
  };
  assign window_sum = merge(window_acc, cursor_sum);
  assign admit = cursor_enable | cursor_fall | fall_acc | window_sum[SUM_CLOSED];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_acc <= {SUM_W{1'b0}};
      fall_acc   <= 1'b0;
    end else if (beat_valid) begin
      window_acc <= {SUM_W{1'b0}};
      fall_acc   <= 1'b0;
    end else begin
      window_acc <= window_sum;
      fall_acc   <= fall_acc | cursor_fall;
    end
  end

  // TAG REGISTER
  reg                   tag_valid;
  reg [     DATA_W-1:0] tag_data;
  reg [   GDF_TS_W-1:0] tag_ts;
  reg [GDF_RXNUM_W-1:0] tag_rx_num;
  reg [      SUM_W-1:0] tag_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag_flags <= {SUM_W{1'b0}};
    end else begin
      tag_valid <= beat_valid & admit;
      tag_flags <= beat_valid ? window_sum : {SUM_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    tag_data   <= beat_data;
    tag_ts     <= cursor_ts;
    tag_rx_num <= cursor_rx_num;
  end

  // DROP AND PENDING TAGS
  wire              fifo_empty;
  wire              fifo_full;
  wire              pop;
  wire              drop;
  wire              write;
  reg  [ SUM_W-1:0] pend_flags;
  reg               pend_gap;
  wire [ SUM_W-1:0] word_flags;
  wire              word_ofdm;
  wire              word_dsss;
  wire [DATA_W-1:0] masked_data;
  wire [WORD_W-1:0] word_in;
  wire [WORD_W-1:0] word_out;

  assign pop = tvalid & tready;
  assign drop = tag_valid & fifo_full & ~pop;
  assign write = tag_valid & ~drop;

  assign word_flags = merge(pend_flags, tag_flags);

  // A close waits until it is written to the FIFO, also behind dropped beats.
  assign close_wait = window_acc[SUM_CLOSED] | (tag_valid & tag_flags[SUM_CLOSED]) |
      pend_flags[SUM_CLOSED];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_flags <= {SUM_W{1'b0}};
      pend_gap   <= 1'b0;
      ovf_inc    <= 1'b0;
    end else begin
      ovf_inc <= drop;
      if (drop) begin
        pend_flags <= word_flags;
        pend_gap   <= 1'b1;
      end else if (write) begin
        pend_flags <= {SUM_W{1'b0}};
        pend_gap   <= 1'b0;
      end
    end
  end

  // FIFO WORD
  genvar lane;
  generate
    for (lane = 0; lane < NUM_CHAINS; lane = lane + 1) begin : g_lane
      assign masked_data[lane*GDF_LANE_W+:GDF_LANE_W] =
          cfg_chain_mask[lane] ? tag_data[lane*GDF_LANE_W+:GDF_LANE_W] : {GDF_LANE_W{1'b0}};
    end
  endgenerate

  // A START beat carries the kind of its own reception.
  assign word_ofdm = word_flags[SUM_START] ? word_flags[SUM_LOCK_OFDM] : word_flags[SUM_OPEN_OFDM];
  assign word_dsss = word_flags[SUM_START] ? word_flags[SUM_LOCK_DSSS] : word_flags[SUM_OPEN_DSSS];
  assign word_in = {
    word_flags[SUM_LAST],
    word_dsss,
    word_ofdm,
    word_flags[SUM_ABORT],
    pend_gap,
    word_flags[SUM_RELOCK],
    word_flags[SUM_START],
    tag_rx_num,
    tag_ts,
    masked_data
  };

  gdf_chz_fifo #(
      .WIDTH (WORD_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write),
      .wr_data(word_in),
      .rd_en  (pop),
      .rd_data(word_out),
      .empty  (fifo_empty),
      .full   (fifo_full)
  );

  // AXI4-STREAM MASTER
  // The FIFO words are not reset, so tlast is qualified by tvalid to keep it
  // known from reset on.
  assign tvalid = ~fifo_empty;
  assign tlast  = ~fifo_empty & word_out[WORD_W-1];
  assign tuser  = word_out[DATA_W+:GDF_TUSER_W];
  generate
    if (NUM_CHAINS < GDF_MAX_CHAINS) begin : g_pad
      assign tdata = {{(GDF_TDATA_W - DATA_W) {1'b0}}, word_out[DATA_W-1:0]};
    end else begin : g_full
      assign tdata = word_out[DATA_W-1:0];
    end
  endgenerate

endmodule
