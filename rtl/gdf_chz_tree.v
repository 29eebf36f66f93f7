// Data half-band tree of one chain: full 160, primary 80, primary 40, primary and secondary 20.
module gdf_chz_tree (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] cfg_bw,
    input  wire [ 2:0] cfg_primary,
    input  wire [11:0] in_i,
    input  wire [11:0] in_q,
    output wire        w160_valid,
    output wire [15:0] w160_i,
    output wire [15:0] w160_q,
    output wire        p80_valid,
    output wire [15:0] p80_i,
    output wire [15:0] p80_q,
    output wire        p40_valid,
    output wire [15:0] p40_i,
    output wire [15:0] p40_q,
    output wire        p20_valid,
    output wire [15:0] p20_i,
    output wire [15:0] p20_q,
    output wire [15:0] s20_i,
    output wire [15:0] s20_q
);

  // The shared includes hold constants for every unit and every stage.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_chz_a_width.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] TS_B_OFFSET = GDF_TREE_LAT_W160[4:0];
  localparam [4:0] TS_C_OFFSET = GDF_TREE_LAT_P80[4:0];
  localparam [4:0] TS_D_OFFSET = GDF_TREE_LAT_P40[4:0];

  // PHASE
  // tree_phase is the ADC timestamp, modulo 32, of the sample on in_i/in_q.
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

  // ROTATION SELECTION
  wire [1:0] tree_rot_b = (cfg_bw == GDF_BW_160) ?
      (cfg_primary[2] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_c = (cfg_bw == GDF_BW_160 || cfg_bw == GDF_BW_80) ?
      (cfg_primary[1] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_p = (cfg_bw != GDF_BW_20) ?
      (cfg_primary[0] ? GDF_CHZ_ROT_DOWN : GDF_CHZ_ROT_UP) : GDF_CHZ_ROT_NONE;
  wire [1:0] tree_rot_s = (cfg_bw != GDF_BW_20) ?
      (cfg_primary[0] ? GDF_CHZ_ROT_UP : GDF_CHZ_ROT_DOWN) : GDF_CHZ_ROT_NONE;

  // STAGE A, 320 TO 160
  // Word 0 at unit gain feeds stage B, and word 1 keeps two more bits for w160.
  wire [31:0] tree_a_i;
  wire [31:0] tree_a_q;
  wire [15:0] tree_unit_i = tree_a_i[15:0];
  wire [15:0] tree_unit_q = tree_a_q[15:0];

  assign w160_i = tree_a_i[31:16];
  assign w160_q = tree_a_q[31:16];

  gdf_chz_hb_const #(
      .K        (GDF_CHZ_A_K),
      .IN_W     (GDF_ADC_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_A_COEF),
      .NODES    (GDF_CHZ_A_NODES),
      .NODE_W   (GDF_CHZ_A_NODE_W),
      .WORDS    (2),
      .FINE     (GDF_CHZ_A_FINE)
  ) u_stage_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_centre(~tree_phase[0]),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(w160_valid),
      .out_i    (tree_a_i),
      .out_q    (tree_a_q)
  );

  // STAGE B, 160 TO 80
  wire [15:0] tree_b_in_i;
  wire [15:0] tree_b_in_q;

  gdf_chz_rot u_rot_b (
      .shift(tree_rot_b),
      .index(tree_ts_b[2:1]),
      .in_i (tree_unit_i),
      .in_q (tree_unit_q),
      .out_i(tree_b_in_i),
      .out_q(tree_b_in_q)
  );

  gdf_chz_hb #(
      .K        (GDF_CHZ_B_K),
      .PERIOD   (4),
      .MULS     (14),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_B_COEF)
  ) u_stage_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w160_valid),
      .in_centre(~tree_ts_b[1]),
      .in_i     (tree_b_in_i),
      .in_q     (tree_b_in_q),
      .out_valid(p80_valid),
      .out_i    (p80_i),
      .out_q    (p80_q)
  );

  // STAGE C, 80 TO 40
  wire [15:0] tree_c_in_i;
  wire [15:0] tree_c_in_q;

  gdf_chz_rot u_rot_c (
      .shift(tree_rot_c),
      .index(tree_ts_c[3:2]),
      .in_i (p80_i),
      .in_q (p80_q),
      .out_i(tree_c_in_i),
      .out_q(tree_c_in_q)
  );

  gdf_chz_hb #(
      .K        (GDF_CHZ_C_K),
      .PERIOD   (8),
      .MULS     (4),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_C_COEF)
  ) u_stage_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (p80_valid),
      .in_centre(~tree_ts_c[2]),
      .in_i     (tree_c_in_i),
      .in_q     (tree_c_in_q),
      .out_valid(p40_valid),
      .out_i    (p40_i),
      .out_q    (p40_q)
  );

  // STAGE D, 40 TO 20, PRIMARY AND SECONDARY
  wire [15:0] tree_p_in_i;
  wire [15:0] tree_p_in_q;
  wire [15:0] tree_s_in_i;
  wire [15:0] tree_s_in_q;

  gdf_chz_rot u_rot_p (
      .shift(tree_rot_p),
      .index(tree_ts_d[4:3]),
      .in_i (p40_i),
      .in_q (p40_q),
      .out_i(tree_p_in_i),
      .out_q(tree_p_in_q)
  );

  gdf_chz_rot u_rot_s (
      .shift(tree_rot_s),
      .index(tree_ts_d[4:3]),
      .in_i (p40_i),
      .in_q (p40_q),
      .out_i(tree_s_in_i),
      .out_q(tree_s_in_q)
  );

  gdf_chz_hb #(
      .K        (GDF_CHZ_D_K),
      .PERIOD   (16),
      .MULS     (2),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_D_COEF)
  ) u_stage_p (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (p40_valid),
      .in_centre(~tree_ts_d[3]),
      .in_i     (tree_p_in_i),
      .in_q     (tree_p_in_q),
      .out_valid(p20_valid),
      .out_i    (p20_i),
      .out_q    (p20_q)
  );

  // The secondary runs in lockstep with the primary, so its strobe is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire tree_s_valid;

  gdf_chz_hb #(
      .K        (GDF_CHZ_D_K),
      .PERIOD   (16),
      .MULS     (2),
      .IN_W     (GDF_LEG_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC - 1),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_D_COEF)
  ) u_stage_s (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (p40_valid),
      .in_centre(~tree_ts_d[3]),
      .in_i     (tree_s_in_i),
      .in_q     (tree_s_in_q),
      .out_valid(tree_s_valid),
      .out_i    (s20_i),
      .out_q    (s20_q)
  );
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
