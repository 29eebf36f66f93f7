// Bound checks of the OFDM detector schedule and detect level.
// The checks disable on the asynchronous reset, as every bound checker does.
/* verilator lint_off SYNCASYNCNET */
module gdf_ofd_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        meas_valid,
    input logic        flush,
    input logic [15:0] stage,
    input logic        decide,
    input logic        term_all,
    input logic [ 5:0] run,
    input logic        detect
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
  else $error("gdf_ofd: meas_valid within 15 cycles of the previous sample");

  // The previous sample has left the shared multiplier slots.
  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> (stage[15:1] == 15'd0));

  a_sample_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (meas_valid && !flush) |-> stage[0]);

  // PLATEAU RUN
  // A sample with no new term on some active chain leaves the run as it stood.
  a_run_needs_term :
  assert property (@(posedge clk) disable iff (!rst_n) (decide && !flush && !term_all) |=> (run == $past(
      run
  )))
  else $error("gdf_ofd: plateau run moved on a sample without a new term on every active chain");

  // DETECT LEVEL
  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !detect);

  a_detect_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (detect && !flush) |=> detect);

  a_rise_on_decision :
  assert property (@(posedge clk) disable iff (!rst_n) (!detect && !flush && !decide) |=> !detect);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gdf_ofd gdf_ofd_sva u_ofd_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .meas_valid(meas_valid),
    .flush     (ofd_flush),
    .stage     (ofd_stage[15:0]),
    .decide    (ofd_stage[17]),
    .term_all  (ofd_term_all),
    .run       (ofd_run),
    .detect    (detect)
);

// Bound checks of the settle mask of one OFDM chain engine.
/* verilator lint_off SYNCASYNCNET */
module gdf_ofd_mask_sva #(
    parameter integer TAIL = 294
) (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] lead_cnt,
    input logic [8:0] tail_cnt,
    input logic       event_now,
    input logic       taint
);

  // The lead of a cluster ends before its tail.
  a_lead_inside_tail :
  assert property (@(posedge clk) disable iff (!rst_n) (lead_cnt != 9'd0) |-> (tail_cnt > lead_cnt));

  // An event never shortens the tail.
  a_event_reloads_tail :
  assert property (@(posedge clk) disable iff (!rst_n) event_now |=> (tail_cnt == TAIL[8:0]));

  // Once the lead has run out, every cycle up to the end of the tail is tainted.
  a_blank_tainted :
  assert property (@(posedge clk) disable iff (!rst_n) ((lead_cnt == 9'd0) && (tail_cnt != 9'd0)) |-> taint);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gdf_ofd_chain gdf_ofd_mask_sva #(
    .TAIL(DET_TAIL)
) u_ofd_mask_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .lead_cnt (ofd_lead_cnt),
    .tail_cnt (ofd_tail_cnt),
    .event_now(ofd_event),
    .taint    (ofd_taint)
);
