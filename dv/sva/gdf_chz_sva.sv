// Bound checks of the channelizer output stage: stream handshake, FIFOs, tag order and stream idle.

// TOP
module gdf_chz_sva #(
    parameter integer NC         = 4,
    parameter integer MIN_DELAY  = 2,
    parameter integer DELAY_P20  = 2,
    parameter integer DELAY_S20  = 2,
    parameter integer DELAY_P40  = 2,
    parameter integer DELAY_P80  = 2,
    parameter integer DELAY_W160 = 2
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
    input wire [NC-1:0] meas_chain_valid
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

endmodule

bind gdf_chz gdf_chz_sva #(
    .NC        (NC),
    .DELAY_P20 (DELAY_P20),
    .DELAY_S20 (DELAY_S20),
    .DELAY_P40 (DELAY_P40),
    .DELAY_P80 (DELAY_P80),
    .DELAY_W160(DELAY_W160)
) u_chz_top_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .streams_idle    (streams_idle),
    .queue_empty     (queue_empty),
    .queue_lost      (queue_lost),
    .rx_open         (rx_open),
    .line_valid      (line_valid),
    .w160_valid      (w160_valid),
    .p80_valid       (p80_valid),
    .p40_valid       (p40_valid),
    .p20_valid       (p20_valid),
    .meas_chain_valid(meas_chain_valid)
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
    input wire [WORD_W-1:0] word_in
);

  localparam integer START = 28;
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
  // A START that is not also a tlast must find the previous reception closed.
  reg  open_written;
  wire word_start;
  wire word_last;

  assign word_start = word_in[TUSER_LSB+START];
  assign word_last  = word_in[LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_written <= 1'b0;
    end else if (write) begin
      if (word_start && word_last) begin
        open_written <= !open_written;
      end else if (word_start) begin
        open_written <= 1'b1;
      end else if (word_last) begin
        open_written <= 1'b0;
      end
    end
  end

  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) write && word_start && !word_last |-> !open_written);

endmodule

bind gdf_chz_out gdf_chz_out_sva #(
    .WORD_W(WORD_W)
) u_chz_out_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (tvalid),
    .tready (tready),
    .tdata  (tdata),
    .tuser  (tuser),
    .tlast  (tlast),
    .write  (write),
    .drop   (drop),
    .ovf_inc(ovf_inc),
    .word_in(word_in)
);

// FIFO
module gdf_chz_fifo_sva (
    input wire clk,
    input wire rst_n,
    input wire wr_en,
    input wire rd_en,
    input wire empty,
    input wire full
);

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !full || rd_en);

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !empty);

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(empty && full));

endmodule

bind gdf_chz_fifo gdf_chz_fifo_sva u_chz_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .empty(empty),
    .full (full)
);
/* verilator lint_on DECLFILENAME */
