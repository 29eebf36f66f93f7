// Bound checks of the CCA outputs.
module gdf_cca_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire       long_full,
    input wire [1:0] cfg_bw,
    input wire       primary_busy,
    input wire [7:0] ed_bitmap,
    input wire       sec20_busy,
    input wire       sec40_busy,
    input wire       sec80_busy
);

  function automatic [7:0] in_channel(input [1:0] bw);
    in_channel = (bw == 2'd0) ? 8'h01 : (bw == 2'd1) ? 8'h03 : (bw == 2'd2) ? 8'h0F : 8'hFF;
  endfunction

  // BUSY WHILE INVALID
  property p_busy_while_refill;
    @(posedge clk) disable iff (!rst_n)
      !long_full || !enable |=> primary_busy && ((ed_bitmap & in_channel(
        $past(cfg_bw)
    )) == in_channel(
        $past(cfg_bw)
    )) && (sec20_busy == ($past(
        cfg_bw
    ) != 2'd0)) && (sec40_busy == $past(
        cfg_bw[1]
    )) && (sec80_busy == ($past(
        cfg_bw
    ) == 2'd3));
  endproperty
  a_busy_while_refill :
  assert property (p_busy_while_refill);

  // OUT-OF-CHANNEL IDLE
  property p_out_of_channel;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> ((ed_bitmap & ~in_channel(
        $past(cfg_bw)
    )) == 8'd0) && (!sec20_busy || $past(
        cfg_bw
    ) != 2'd0) && (!sec40_busy || $past(
        cfg_bw[1]
    )) && (!sec80_busy || $past(
        cfg_bw
    ) == 2'd3);
  endproperty
  a_out_of_channel :
  assert property (p_out_of_channel);

  // RESET VALUES
  property p_reset_values;
    @(posedge clk) !rst_n |-> primary_busy && ed_bitmap == 8'd0 && !sec20_busy && !sec40_busy &&
        !sec80_busy;
  endproperty
  a_reset_values :
  assert property (p_reset_values);

endmodule

bind gdf_cca gdf_cca_sva u_cca_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (enable),
    .long_full   (long_full),
    .cfg_bw      (cfg_bw),
    .primary_busy(primary_busy),
    .ed_bitmap   (ed_bitmap),
    .sec20_busy  (sec20_busy),
    .sec40_busy  (sec40_busy),
    .sec80_busy  (sec80_busy)
);
