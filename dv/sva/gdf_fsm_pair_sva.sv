// Bound checks of reception pairing at the state machine ports.
module gdf_fsm_pair_sva (
    input wire clk,
    input wire rst_n,
    input wire rx_lock,
    input wire rx_close,
    input wire rx_start,
    input wire rx_end,
    input wire enable,
    input wire [2:0] rx_end_reason
);

  // STREAM AND MAC RECEPTIONS
  reg stream_open;
  reg mac_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
      mac_open    <= 1'b0;
    end else begin
      if (rx_lock) stream_open <= 1'b1;
      else if (rx_close) stream_open <= 1'b0;
      if (rx_start) mac_open <= 1'b1;
      else if (rx_end) mac_open <= 1'b0;
    end
  end

  // LOCK AND CLOSE ALTERNATE
  a_lock_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lock |-> !stream_open || rx_close);

  a_close_after_lock :
  assert property (@(posedge clk) disable iff (!rst_n) rx_close |-> stream_open);

  // START AND END ALTERNATE
  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> !mac_open);

  a_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> mac_open);

  // MAC RECEPTION INSIDE ITS STREAM RECEPTION
  a_start_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> stream_open);

  a_end_with_close :
  assert property (@(posedge clk) disable iff (!rst_n) rx_close && mac_open |-> rx_end);

  a_mac_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) mac_open |-> stream_open || rx_end);

  // ENABLE LOW ENDS AN OPEN RECEPTION
  a_disable_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable && (mac_open || rx_start) && !rx_end |=> rx_end && (rx_end_reason == 3'd5));

  a_disable_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable && (stream_open || rx_lock) && !rx_close |=> rx_close);

endmodule

bind gdf_fsm gdf_fsm_pair_sva u_fsm_pair_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_lock      (rx_lock),
    .rx_close     (rx_close),
    .rx_start     (rx_start),
    .rx_end       (rx_end),
    .enable       (enable),
    .rx_end_reason(rx_end_reason)
);
