// Phase counter and quarter-rate rotations between the stages of the data tree.
module gdf_chz_tree_rot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] cfg_bw,
    input  wire [ 2:0] cfg_primary,
    output wire        a_centre,     // centre-tap sample on the stage A input
    output wire        b_centre,
    output wire        c_centre,
    output wire        d_centre,
    input  wire [15:0] a_i,          // stage A word at unit gain
    input  wire [15:0] a_q,
    input  wire [15:0] p80_i,
    input  wire [15:0] p80_q,
    input  wire [15:0] p40_i,
    input  wire [15:0] p40_q,
    output wire [15:0] b_in_i,
    output wire [15:0] b_in_q,
    output wire [15:0] c_in_i,
    output wire [15:0] c_in_q,
    output wire [15:0] p_in_i,       // primary stage D
    output wire [15:0] p_in_q,
    output wire [15:0] s_in_i,       // secondary stage D
    output wire [15:0] s_in_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] TS_B_OFFSET = GDF_TREE_LAT_W160[4:0];
  localparam [4:0] TS_C_OFFSET = GDF_TREE_LAT_P80[4:0];
  localparam [4:0] TS_D_OFFSET = GDF_TREE_LAT_P40[4:0];

  // PHASE
  // tree_phase is the ADC timestamp, modulo 32, of the sample on the stage A input.
  reg [4:0] tree_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_phase <= GDF_CHZ_PHASE_RESET;
    end else begin
      tree_phase <= tree_phase + 5'd1;
    end
  end

  // Timestamps of the samples entering B, C and D
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the timestamp bits of its own rate.
  wire [4:0] tree_ts_b = tree_phase - TS_B_OFFSET;
  wire [4:0] tree_ts_c = tree_phase - TS_C_OFFSET;
  wire [4:0] tree_ts_d = tree_phase - TS_D_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_centre = ~tree_phase[0];
  assign b_centre = ~tree_ts_b[1];
  assign c_centre = ~tree_ts_c[2];
  assign d_centre = ~tree_ts_d[3];

  // ROTATION SELECTION
  wire [1:0] tree_rot_b = (cfg_bw == GDF_BW_160) ?
      (cfg_primary[2] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_c = (cfg_bw == GDF_BW_160 || cfg_bw == GDF_BW_80) ?
      (cfg_primary[1] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_p = (cfg_bw != GDF_BW_20) ?
      (cfg_primary[0] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_s = (cfg_bw != GDF_BW_20) ?
      (cfg_primary[0] ? GDF_CHZ_ROT_UP : GDF_CHZ_ROT_DOWN) : GDF_CHZ_ROT_NONE;

  // ROTATIONS
  gdf_chz_rot u_rot_b (
      .shift(tree_rot_b),
      .index(tree_ts_b[2:1]),
      .in_i (a_i),
      .in_q (a_q),
      .out_i(b_in_i),
      .out_q(b_in_q)
  );

  gdf_chz_rot u_rot_c (
      .shift(tree_rot_c),
      .index(tree_ts_c[3:2]),
      .in_i (p80_i),
      .in_q (p80_q),
      .out_i(c_in_i),
      .out_q(c_in_q)
  );

  gdf_chz_rot u_rot_p (
      .shift(tree_rot_p),
      .index(tree_ts_d[4:3]),
      .in_i (p40_i),
      .in_q (p40_q),
      .out_i(p_in_i),
      .out_q(p_in_q)
  );

  gdf_chz_rot u_rot_s (
      .shift(tree_rot_s),
      .index(tree_ts_d[4:3]),
      .in_i (p40_i),
      .in_q (p40_q),
      .out_i(s_in_i),
      .out_q(s_in_q)
  );

endmodule
