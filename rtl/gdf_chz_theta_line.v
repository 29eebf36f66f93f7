// Theta and enable delayed to the beat timestamps, with the relock window patched in.
module gdf_chz_theta_line #(
    parameter integer NUM_CHAINS = 4,
    parameter integer DELAY      = 1198
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [             23:0] ts_now,
    input  wire [NUM_CHAINS*10-1:0] theta,
    input  wire                     enable,
    input  wire                     relock_valid,
    input  wire [             23:0] relock_ts,
    output reg  [NUM_CHAINS*10-1:0] head_theta,
    output reg                      head_enable,
    output reg                      head_relock
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer THETA_W = NUM_CHAINS * GDF_THETA_W;
  localparam integer LINE_W = THETA_W + 1;
  localparam integer AHEAD = DELAY - 1;
  localparam [GDF_TS_W-1:0] TIME_AHEAD = AHEAD[GDF_TS_W-1:0];

  // DELAY LINE
  wire              line_valid;
  wire [LINE_W-1:0] line_data;

  gdf_chz_delay #(
      .WIDTH  (LINE_W),
      .DELAY  (DELAY),
      .SPACING(1)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  ({enable, theta}),
      .out_valid(line_valid),
      .out_data (line_data)
  );

  // LINE TIME
  // Timestamp of the word leaving the line in this cycle.
  reg [GDF_TS_W-1:0] line_ts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ts <= {GDF_TS_W{1'b0}};
    end else begin
      line_ts <= ts_now - TIME_AHEAD;
    end
  end

  // RELOCK WINDOW
  reg  [ THETA_W-1:0] theta_prev;
  reg  [ THETA_W-1:0] window_theta;
  reg  [GDF_TS_W-1:0] window_lo;
  reg  [GDF_TS_W-1:0] window_hi;
  reg  [GDF_TS_W-1:0] marker_ts;
  reg                 window_active;
  reg                 marker_pending;
  wire [GDF_TS_W-1:0] relock_ahead;
  wire                relock_early;
  wire [GDF_TS_W-1:0] since_lo;
  wire [GDF_TS_W-1:0] since_hi;
  wire [GDF_TS_W-1:0] since_marker;
  wire                in_window;
  wire                marker_due;

  assign relock_ahead = relock_ts - ts_now;
  assign relock_early = relock_ahead[GDF_TS_W-1];
  assign since_lo = line_ts - window_lo;
  assign since_hi = line_ts - window_hi;
  assign since_marker = line_ts - marker_ts;
  assign in_window = window_active & ~since_lo[GDF_TS_W-1] & since_hi[GDF_TS_W-1];
  assign marker_due = marker_pending & ~since_marker[GDF_TS_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_prev     <= {THETA_W{1'b0}};
      window_theta   <= {THETA_W{1'b0}};
      window_lo      <= {GDF_TS_W{1'b0}};
      window_hi      <= {GDF_TS_W{1'b0}};
      marker_ts      <= {GDF_TS_W{1'b0}};
      window_active  <= 1'b0;
      marker_pending <= 1'b0;
    end else begin
      theta_prev <= theta;
      if (relock_valid) begin
        window_active  <= 1'b1;
        marker_pending <= 1'b1;
        marker_ts      <= relock_ts;
        if (relock_early) begin
          window_lo    <= relock_ts;
          window_hi    <= ts_now;
          window_theta <= theta;
        end else begin
          window_lo    <= ts_now;
          window_hi    <= relock_ts;
          window_theta <= theta_prev;
        end
      end else begin
        if (window_active & ~since_hi[GDF_TS_W-1]) begin
          window_active <= 1'b0;
        end
        if (marker_due) begin
          marker_pending <= 1'b0;
        end
      end
    end
  end

  // HEAD REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_theta  <= {THETA_W{1'b0}};
      head_enable <= 1'b0;
      head_relock <= 1'b0;
    end else begin
      if (in_window) begin
        head_theta <= window_theta;
      end else if (line_valid) begin
        head_theta <= line_data[THETA_W-1:0];
      end else begin
        head_theta <= {THETA_W{1'b0}};
      end
      head_enable <= line_valid & line_data[THETA_W];
      head_relock <= marker_due;
    end
  end

endmodule
