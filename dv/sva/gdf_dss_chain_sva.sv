// Bound checks of the in-place Barker filter of a DSSS chain against the tap sum over its line.
// The checks disable on the asynchronous reset, as every bound checker does.
/* verilator lint_off SYNCASYNCNET */
module gdf_dss_chain_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        shift,
    input logic [ 2:0] step,
    input logic [20:0] acc_i,
    input logic [20:0] acc_q,
    input logic [17:0] yt_i,
    input logic [17:0] yt_q,
    input logic [15:0] line_i[0:19],
    input logic [15:0] line_q[0:19]
);

  // Taps h[0..19] of the detector notes, section "Matched filter"
  localparam int TAPS[20] = '{1, 1, -1, -1, 1, 1, 1, -1, -1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1};

  // TAP SUMS
  // first is the line place of tap 0: 1 for the partial sum over taps 0 to 18 before the next
  // shift, 0 for the full sum over the line as it stands.
  function automatic int tap_sum(input logic [15:0] line[0:19], input int first);
    int sum;
    sum = 0;
    for (int j = first; j < 20; j++) begin
      sum += TAPS[j-first] * int'($signed(line[19-j]));
    end
    return sum;
  endfunction

  wire [20:0] partial_i = 21'(tap_sum(line_i, 1));
  wire [20:0] partial_q = 21'(tap_sum(line_q, 1));
  wire [17:0] full_i = 18'(tap_sum(line_i, 0) >>> 3);
  wire [17:0] full_q = 18'(tap_sum(line_q, 0) >>> 3);

  a_steps_done :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> (step == 3'd0))
  else $error("gdf_dss_chain: line shift before the filter steps of the previous sample ended");

  a_partial_sum :
  assert property (@(posedge clk) disable iff (!rst_n) (step == 3'd0) |-> (acc_i == partial_i) && (acc_q == partial_q))
  else $error("gdf_dss_chain: filter accumulator differs from the tap sum over the line");

  a_filter_output :
  assert property (@(posedge clk) disable iff (!rst_n) (step == 3'd2) |-> (yt_i == full_i) && (yt_q == full_q))
  else $error("gdf_dss_chain: truncated filter output differs from the tap sum over the line");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gdf_dss_chain gdf_dss_chain_sva u_dss_chain_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .shift (stage[4]),
    .step  (dss_step),
    .acc_i (dss_acc_i),
    .acc_q (dss_acc_q),
    .yt_i  (dss_yt_i),
    .yt_q  (dss_yt_q),
    .line_i(dss_x_i),
    .line_q(dss_x_q)
);
