// Measurement tree of one chain: all eight 20 MHz legs at short delay.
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
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] TS_B_OFFSET = GDF_MEAS_TREE_LAT_B[4:0];
  localparam [4:0] TS_C_OFFSET = GDF_MEAS_TREE_LAT_C[4:0];
  localparam [4:0] TS_D_OFFSET = GDF_MEAS_TREE_LAT_D[4:0];

  // PHASE
  // meas_phase is the ADC timestamp, modulo 32, of the sample on in_i/in_q.
  reg [4:0] meas_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_phase <= GDF_CHZ_PHASE_RESET;
    end else begin
      meas_phase <= meas_phase + 5'd1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Each level reads only the timestamp bits of its own rate.
  wire [ 4:0] meas_ts_b = meas_phase - TS_B_OFFSET;
  wire [ 4:0] meas_ts_c = meas_phase - TS_C_OFFSET;
  wire [ 4:0] meas_ts_d = meas_phase - TS_D_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */

  // ROTATION SELECTION
  // Two bits per branch: up on even branches and down on odd ones, where the width allows.
  wire        meas_rot_b_on = (cfg_bw == GDF_BW_160);
  wire        meas_rot_c_on = (cfg_bw == GDF_BW_160) || (cfg_bw == GDF_BW_80);
  wire        meas_rot_d_on = (cfg_bw != GDF_BW_20);
  wire [ 3:0] meas_rot_b = meas_rot_b_on ? {GDF_CHZ_ROT_DOWN, GDF_CHZ_ROT_UP} : 4'd0;
  wire [ 7:0] meas_rot_c = meas_rot_c_on ? {2{GDF_CHZ_ROT_DOWN, GDF_CHZ_ROT_UP}} : 8'd0;
  wire [15:0] meas_rot_d = meas_rot_d_on ? {4{GDF_CHZ_ROT_DOWN, GDF_CHZ_ROT_UP}} : 16'd0;

  // LEVEL A', 320 TO 160
  wire        meas_a_valid;
  wire [15:0] meas_a_i;
  wire [15:0] meas_a_q;

  gdf_chz_hb #(
      .K        (GDF_CHZ_MA_K),
      .PERIOD   (2),
      .MULS     (10),
      .IN_W     (GDF_ADC_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_MA_COEF)
  ) u_stage_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (1'b1),
      .in_centre(~meas_phase[0]),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(meas_a_valid),
      .out_i    (meas_a_i),
      .out_q    (meas_a_q)
  );

  // LEVEL B', 160 TO 80, TWO BRANCHES
  wire [ 1:0] meas_b_valid;
  wire [31:0] meas_b_i;
  wire [31:0] meas_b_q;

  // LEVEL C', 80 TO 40, FOUR BRANCHES
  wire [ 3:0] meas_c_valid;
  wire [63:0] meas_c_i;
  wire [63:0] meas_c_q;

  // LEVEL D', 40 TO 20, EIGHT LEGS
  /* verilator lint_off UNUSEDSIGNAL */
  // Every leg runs in lockstep, so leg 0 gives the strobe for all.
  wire [ 7:0] meas_d_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_b
      wire [15:0] rot_i;
      wire [15:0] rot_q;

      gdf_chz_rot u_rot (
          .shift(meas_rot_b[2*g+:2]),
          .index(meas_ts_b[2:1]),
          .in_i (meas_a_i),
          .in_q (meas_a_q),
          .out_i(rot_i),
          .out_q(rot_q)
      );

      gdf_chz_meas_fir #(
          .N     (GDF_CHZ_MB_N),
          .PERIOD(4),
          .MULS  (15),
          .IN_W  (GDF_LEG_W),
          .SHIFT (GDF_CHZ_COEF_FRAC - 1),
          .COEF_W(GDF_CHZ_COEF_W),
          .COEF  (GDF_CHZ_MB_COEF)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (meas_a_valid),
          .in_last  (~meas_ts_b[1]),
          .in_i     (rot_i),
          .in_q     (rot_q),
          .out_valid(meas_b_valid[g]),
          .out_i    (meas_b_i[16*g+:16]),
          .out_q    (meas_b_q[16*g+:16])
      );
    end

    for (g = 0; g < 4; g = g + 1) begin : g_c
      wire [15:0] rot_i;
      wire [15:0] rot_q;

      gdf_chz_rot u_rot (
          .shift(meas_rot_c[2*g+:2]),
          .index(meas_ts_c[3:2]),
          .in_i (meas_b_i[16*(g/2)+:16]),
          .in_q (meas_b_q[16*(g/2)+:16]),
          .out_i(rot_i),
          .out_q(rot_q)
      );

      gdf_chz_meas_fir #(
          .N     (GDF_CHZ_MC_N),
          .PERIOD(8),
          .MULS  (4),
          .IN_W  (GDF_LEG_W),
          .SHIFT (GDF_CHZ_COEF_FRAC - 1),
          .COEF_W(GDF_CHZ_COEF_W),
          .COEF  (GDF_CHZ_MC_COEF)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (meas_b_valid[g/2]),
          .in_last  (~meas_ts_c[2]),
          .in_i     (rot_i),
          .in_q     (rot_q),
          .out_valid(meas_c_valid[g]),
          .out_i    (meas_c_i[16*g+:16]),
          .out_q    (meas_c_q[16*g+:16])
      );
    end

    for (g = 0; g < 8; g = g + 1) begin : g_d
      wire [15:0] rot_i;
      wire [15:0] rot_q;

      gdf_chz_rot u_rot (
          .shift(meas_rot_d[2*g+:2]),
          .index(meas_ts_d[4:3]),
          .in_i (meas_c_i[16*(g/2)+:16]),
          .in_q (meas_c_q[16*(g/2)+:16]),
          .out_i(rot_i),
          .out_q(rot_q)
      );

      gdf_chz_meas_fir #(
          .N     (GDF_CHZ_MD_N),
          .PERIOD(16),
          .MULS  (4),
          .IN_W  (GDF_LEG_W),
          .SHIFT (GDF_CHZ_COEF_FRAC - 1),
          .COEF_W(GDF_CHZ_COEF_W),
          .COEF  (GDF_CHZ_MD_COEF)
      ) u_stage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (meas_c_valid[g/2]),
          .in_last  (~meas_ts_d[3]),
          .in_i     (rot_i),
          .in_q     (rot_q),
          .out_valid(meas_d_valid[g]),
          .out_i    (leg_i[16*g+:16]),
          .out_q    (leg_q[16*g+:16])
      );
    end
  endgenerate

  assign valid = meas_d_valid[0];

endmodule
