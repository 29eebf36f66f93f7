// Bound checks of the DSSS detector schedule and detect level.
// The checks disable on the asynchronous reset, as every bound checker does.
/* verilator lint_off SYNCASYNCNET */
module gdf_dss_sva (
    input logic clk,
    input logic rst_n,
    input logic meas_valid,
    input logic flush,
    input logic stage,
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
    .detect    (detect)
);
