// Strobe, rotation index, word ranges and clear of the measurement filter bank.
module gdf_chz_meas_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         clear,
    input wire [  1:0] cfg_bw,
    input wire [  4:0] phase,
    input wire         valid,
    input wire [  4:0] rot_index,
    input wire [ 25:0] rot_sum_i,
    input wire [ 25:0] rot_sum_q,
    input wire [155:0] tap_i,
    input wire [155:0] tap_q,
    input wire [ 27:0] branch_sum_i,
    input wire [ 27:0] branch_sum_q,
    input wire [ 16:0] branch_i,
    input wire [ 16:0] branch_q,
    input wire [ 31:0] twiddle_sum_i,
    input wire [ 31:0] twiddle_sum_q,
    input wire [127:0] bin_i,
    input wire [127:0] bin_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Timestamp, modulo 32, of the beat leaving the bank now
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] ts_beat = phase - GDF_MEAS_TREE_LAT[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // STROBE
  // The strobe runs from the first cycle after reset, through every clear.
  a_meas_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) valid |=> (!valid) [* 15] ##1 valid);
  a_meas_phase :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (ts_beat[3:0] == 4'd0));

  // ROTATION INDEX
  a_meas_rot_20 :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_bw == GDF_BW_20 |-> rot_index == 5'd0);
  a_meas_rot_wide :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_bw != GDF_BW_20 |-> rot_index == phase);

  // WORD RANGES
  // Every word is cut from a wider sum, and the bits above the cut must be
  // sign copies: 13 bits for the rotated sample, 17 for the branch sum and 20
  // for the twiddle product, above the shift of each.
  function automatic bit fits(input [31:0] word, input integer top);
    integer k;
    begin
      fits = 1'b1;
      for (k = 0; k < 32; k = k + 1) begin
        if (k > top && word[k] != word[top]) fits = 1'b0;
      end
    end
  endfunction

  a_meas_rot_range :
  assert property (@(posedge clk) disable iff (!rst_n) fits(
      {{6{rot_sum_i[25]}}, rot_sum_i}, 23
  ) && fits(
      {{6{rot_sum_q[25]}}, rot_sum_q}, 23
  ));
  a_meas_branch_range :
  assert property (@(posedge clk) disable iff (!rst_n) fits(
      {{4{branch_sum_i[27]}}, branch_sum_i}, 24
  ) && fits(
      {{4{branch_sum_q[27]}}, branch_sum_q}, 24
  ));
  a_meas_twiddle_range :
  assert property (@(posedge clk) disable iff (!rst_n) fits(
      twiddle_sum_i, 29
  ) && fits(
      twiddle_sum_q, 29
  ));

  // CLEAR
  // The line, the branch sums and the bins read zero in the cycle after a clear.
  a_meas_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> tap_i == 156'd0 && tap_q == 156'd0
      && branch_i == 17'd0 && branch_q == 17'd0 && bin_i == 128'd0 && bin_q == 128'd0);

endmodule

bind gdf_chz_meas gdf_chz_meas_sva u_gdf_chz_meas_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_bw       (cfg_bw),
    .phase        (u_seq.meas_phase),
    .valid        (valid),
    .rot_index    (meas_rot_index),
    .rot_sum_i    (u_rot.rot_sum_i),
    .rot_sum_q    (u_rot.rot_sum_q),
    .tap_i        (meas_tap_i),
    .tap_q        (meas_tap_q),
    .branch_sum_i (u_branch.branch_sum_i),
    .branch_sum_q (u_branch.branch_sum_q),
    .branch_i     (meas_branch_i),
    .branch_q     (meas_branch_q),
    .twiddle_sum_i(u_dft.u_twiddle.tw_sum_i),
    .twiddle_sum_q(u_dft.u_twiddle.tw_sum_q),
    .bin_i        (meas_bin_i),
    .bin_q        (meas_bin_q)
);
