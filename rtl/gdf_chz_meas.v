// Measurement filter bank of one chain: all eight 20 MHz legs from one polyphase bank.
module gdf_chz_meas (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  1:0] cfg_bw,
    input  wire [ 11:0] in_i,
    input  wire [ 11:0] in_q,
    output wire         valid,
    output wire [127:0] leg_i,
    output wire [127:0] leg_q
);

  // The shared includes hold constants for every unit and every stage.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_chz_meas_coef.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEGMENTS = GDF_MEAS_BRANCH_TAPS;
  localparam integer SEG_WORDS = GDF_MEAS_BRANCHES;
  localparam integer RW = GDF_MEAS_ROTATED_W;
  localparam integer LEGS = 8;

  // SCHEDULE
  wire       meas_clear;
  wire [4:0] meas_rot_index;
  wire [3:0] meas_slot;
  wire [3:0] meas_dft_slot;

  gdf_chz_meas_seq u_seq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .cfg_bw   (cfg_bw),
      .seq_clear(meas_clear),
      .rot_index(meas_rot_index),
      .slot     (meas_slot),
      .dft_slot (meas_dft_slot)
  );

  // ROTATION
  wire signed [RW-1:0] meas_rot_i;
  wire signed [RW-1:0] meas_rot_q;

  gdf_chz_meas_rot u_rot (
      .clk  (clk),
      .clear(meas_clear),
      .index(meas_rot_index),
      .in_i (in_i),
      .in_q (in_q),
      .out_i(meas_rot_i),
      .out_q(meas_rot_q)
  );

  // SAMPLE LINE
  wire [SEGMENTS*RW-1:0] meas_tap_i;
  wire [SEGMENTS*RW-1:0] meas_tap_q;

  genvar g;
  generate
    for (g = 0; g < SEGMENTS; g = g + 1) begin : g_seg
      wire [RW-1:0] seg_in_i;
      wire [RW-1:0] seg_in_q;

      if (g == 0) begin : g_head
        assign seg_in_i = meas_rot_i;
        assign seg_in_q = meas_rot_q;
      end else begin : g_chain
        assign seg_in_i = meas_tap_i[RW*(g-1)+:RW];
        assign seg_in_q = meas_tap_q[RW*(g-1)+:RW];
      end

      gdf_chz_meas_seg #(
          .WORDS(SEG_WORDS),
          .WIDTH(RW)
      ) u_seg (
          .clk  (clk),
          .clear(meas_clear),
          .in_i (seg_in_i),
          .in_q (seg_in_q),
          .out_i(meas_tap_i[RW*g+:RW]),
          .out_q(meas_tap_q[RW*g+:RW])
      );
    end
  endgenerate

  // BRANCH SUMS
  wire signed [16:0] meas_branch_i;
  wire signed [16:0] meas_branch_q;

  gdf_chz_meas_branch u_branch (
      .clk  (clk),
      .clear(meas_clear),
      .slot (meas_slot),
      .tap_i(meas_tap_i),
      .tap_q(meas_tap_q),
      .out_i(meas_branch_i),
      .out_q(meas_branch_q)
  );

  // DFT
  wire [LEGS*GDF_LEG_W-1:0] meas_bin_i;
  wire [LEGS*GDF_LEG_W-1:0] meas_bin_q;

  gdf_chz_meas_dft u_dft (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (meas_clear),
      .slot     (meas_dft_slot),
      .in_i     (meas_branch_i),
      .in_q     (meas_branch_q),
      .out_valid(valid),
      .bin_i    (meas_bin_i),
      .bin_q    (meas_bin_q)
  );

  // LEGS
  gdf_chz_meas_legs u_legs (
      .cfg_bw(cfg_bw),
      .bin_i (meas_bin_i),
      .bin_q (meas_bin_q),
      .leg_i (leg_i),
      .leg_q (leg_q)
  );

endmodule
