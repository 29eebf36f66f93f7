// Bound checks of the DSSS detector schedule and detect level.
// The checks disable on the asynchronous reset, as every bound checker does.
/* verilator lint_off SYNCASYNCNET */
module gdf_dss_sva (
    input logic clk,
    input logic rst_n,
    input logic meas_valid,
    input logic flush,
    input logic stage,
    input logic [16:14] stage_late,
    input logic [7:0] thresh,
    input logic [44:0] sum,
    input logic [52:0] rhs,
    input logic eval,
    input logic detect
);

  // NO SAMPLE SKIPPED
  logic [4:0] gap;
  logic       seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap  <= 5'd0;
      seen <= 1'b0;
    end else if (meas_valid) begin
      gap  <= 5'd1;
      seen <= 1'b1;
    end else if (gap != 5'd31) begin
      gap <= gap + 5'd1;
    end
  end

  a_sample_period :
  assert property (@(posedge clk) disable iff (!rst_n) (meas_valid && seen) |-> (gap >= 5'd16))
  else $error("gdf_dss: meas_valid within 15 cycles of the previous sample");

  a_sample_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (meas_valid && !flush) |-> stage);

  // THRESHOLD PRODUCT
  // The product is accumulated over cycles 14 and 15 of every visit, so neither cycle may be
  // skipped, and at the decision it must equal the threshold times the symbol sum. The threshold
  // changes only with the swap that flushes the detector, so a decision in or just after a flush
  // cycle is left out: the flush discards it or it comes from a symbol taken before the flush.
  a_threshold_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_late[14] && !flush |=> stage_late[15] ##1 (stage_late[16] || $past(
      flush
  )));

  a_threshold_product :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_late[16] && eval && !flush && !$past(
      flush
  )) |-> (rhs == 53'(thresh) * 53'(sum)))
  else $error("gdf_dss: accumulated threshold product differs from the threshold times the sum");

  // DETECT LEVEL
  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !detect);

  a_detect_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (detect && !flush) |=> detect);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gdf_dss gdf_dss_sva u_dss_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .meas_valid(meas_valid),
    .flush     (dss_flush),
    .stage     (dss_stage[0]),
    .stage_late(dss_stage[16:14]),
    .thresh    (cfg_dss_thresh),
    .sum       (dss_sum),
    .rhs       (dss_rhs),
    .eval      (dss_eval),
    .detect    (detect)
);
