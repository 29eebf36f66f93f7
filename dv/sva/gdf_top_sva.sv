// Block-level invariants checked across units.
module gdf_top_sva #(
    parameter integer NUM_CHAINS = 4
) (
    input wire                  clk,
    input wire                  rst_n_sync,
    input wire                  rst_done,
    input wire                  fsm_rx_lock,
    input wire                  fsm_rx_close,
    input wire                  evq_room,
    input wire [           3:0] evq_count,
    input wire                  gcl_settled,
    input wire [NUM_CHAINS-1:0] rfic_gain_strobe,
    input wire                  rx_start,
    input wire                  rx_end,
    input wire                  p20_tvalid,
    input wire                  s20_tvalid,
    input wire                  p40_tvalid,
    input wire                  p80_tvalid,
    input wire                  w160_tvalid
);

  // LOCK WINDOW
  reg window_q;
  reg rx_open_q;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      window_q  <= 1'b0;
      rx_open_q <= 1'b0;
    end else begin
      if (fsm_rx_lock) begin
        window_q <= 1'b1;
      end else if (fsm_rx_close) begin
        window_q <= 1'b0;
      end
      if (rx_start) begin
        rx_open_q <= 1'b1;
      end else if (rx_end) begin
        rx_open_q <= 1'b0;
      end
    end
  end

  // The analog gain never moves inside a lock window, relock is digital.
  no_strobe_in_window :
  assert property (@(posedge clk) disable iff (!rst_n_sync) window_q |-> rfic_gain_strobe == '0);

  // The demodulator is released only once the digital loop has settled.
  lock_after_settled :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fsm_rx_lock |-> gcl_settled);

  // A close always follows its own lock.
  close_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fsm_rx_close |-> window_q || fsm_rx_lock);

  lock_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fsm_rx_lock |-> !window_q);

  // EVENT QUEUE ROOM
  // Queued entries, pushes of the cycle and the close still owed by an open
  // stream never exceed the eleven entries of the queue.
  wire owed = (window_q && !fsm_rx_close) || fsm_rx_lock;
  wire [4:0] evq_total = {1'b0, evq_count} + {4'd0, fsm_rx_lock} + {4'd0, fsm_rx_close} +
      {4'd0, owed};

  evq_total_fits :
  assert property (@(posedge clk) disable iff (!rst_n_sync) evq_total <= 5'd11);

  lock_with_room :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fsm_rx_lock |-> $past(evq_room));

  // MAC PAIRING
  end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rx_end |-> rx_open_q);

  start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rx_start |-> !rx_open_q);

  // RESET
  streams_quiet_in_reset :
  assert property (@(posedge clk) !rst_n_sync |->
      !(p20_tvalid || s20_tvalid || p40_tvalid || p80_tvalid || w160_tvalid));

  strobes_quiet_in_reset :
  assert property (@(posedge clk) !rst_n_sync |-> rfic_gain_strobe == '0 && !rx_start && !rx_end);

  // The APB release rises on the same edge as the synchronized reset.
  release_copy_matches :
  assert property (@(posedge clk) rst_done == rst_n_sync);

endmodule

bind gdf_top gdf_top_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_top_sva (
    .clk             (clk),
    .rst_n_sync      (rst_n_sync),
    .rst_done        (rst_done),
    .fsm_rx_lock     (fsm_rx_lock),
    .fsm_rx_close    (fsm_rx_close),
    .evq_room        (chz_evq_room),
    .evq_count       (u_chz.u_streams.u_evq.count),
    .gcl_settled     (gcl_settled),
    .rfic_gain_strobe(rfic_gain_strobe),
    .rx_start        (rx_start),
    .rx_end          (rx_end),
    .p20_tvalid      (p20_tvalid),
    .s20_tvalid      (s20_tvalid),
    .p40_tvalid      (p40_tvalid),
    .p80_tvalid      (p80_tvalid),
    .w160_tvalid     (w160_tvalid)
);
