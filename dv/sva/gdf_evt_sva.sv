// Bound checks of the event levels and their counter pulses.
module gdf_evt_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire       clear,
    input wire       sat,
    input wire       detect,
    input wire       rise,
    input wire       loss,
    input wire       nbr_block,
    input wire       nbr_quiet,
    input wire [3:0] cnt_inc
);

  wire [3:0] level = {loss, rise, detect, sat};

  // OFF WHEN DISABLED OR CLEARED
  property p_off;
    @(posedge clk) disable iff (!rst_n)
      !enable || clear |=> !sat && !detect && !rise && !loss && !nbr_block && !nbr_quiet &&
          cnt_inc == 4'd0;
  endproperty
  a_off :
  assert property (p_off);

  // BLOCKED DETECTION
  property p_detect_not_blocked;
    @(posedge clk) disable iff (!rst_n) detect || rise |-> !nbr_block;
  endproperty
  a_detect_not_blocked :
  assert property (p_detect_not_blocked);

  // PULSE ON EACH RISING LEVEL
  // The previous level is registered here because $past inside a generate loop
  // refers to the first instance in Verilator 5.052.
  reg [3:0] level_q;

  always @(posedge clk) begin
    level_q <= level;
  end

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_inc
      property p_inc_on_rise;
        @(posedge clk) disable iff (!rst_n) cnt_inc[i] == (level[i] && !level_q[i]);
      endproperty
      a_inc_on_rise :
      assert property (p_inc_on_rise);
    end
  endgenerate

endmodule

bind gdf_evt gdf_evt_sva u_evt_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (enable),
    .clear    (clear),
    .sat      (sat),
    .detect   (detect),
    .rise     (rise),
    .loss     (loss),
    .nbr_block(nbr_block),
    .nbr_quiet(nbr_quiet),
    .cnt_inc  (cnt_inc)
);
