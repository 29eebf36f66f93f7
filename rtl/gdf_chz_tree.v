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

  // PHASE AND ROTATIONS
  wire        tree_a_centre;
  wire        tree_b_centre;
  wire        tree_c_centre;
  wire        tree_d_centre;
  wire [15:0] tree_unit_i;
  wire [15:0] tree_unit_q;
  wire [15:0] tree_b_in_i;
  wire [15:0] tree_b_in_q;
  wire [15:0] tree_c_in_i;
  wire [15:0] tree_c_in_q;
  wire [15:0] tree_p_in_i;
  wire [15:0] tree_p_in_q;
  wire [15:0] tree_s_in_i;
  wire [15:0] tree_s_in_q;

  gdf_chz_tree_rot u_rot (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bw     (cfg_bw),
      .cfg_primary(cfg_primary),
      .a_centre   (tree_a_centre),
      .b_centre   (tree_b_centre),
      .c_centre   (tree_c_centre),
      .d_centre   (tree_d_centre),
      .a_i        (tree_unit_i),
      .a_q        (tree_unit_q),
      .p80_i      (p80_i),
      .p80_q      (p80_q),
      .p40_i      (p40_i),
      .p40_q      (p40_q),
      .b_in_i     (tree_b_in_i),
      .b_in_q     (tree_b_in_q),
      .c_in_i     (tree_c_in_i),
      .c_in_q     (tree_c_in_q),
      .p_in_i     (tree_p_in_i),
      .p_in_q     (tree_p_in_q),
      .s_in_i     (tree_s_in_i),
      .s_in_q     (tree_s_in_q)
  );

  // STAGE A, 320 TO 160
  // Word 0 at unit gain feeds stage B, and word 1 keeps two more bits for w160.
  wire [31:0] tree_a_i;
  wire [31:0] tree_a_q;

  assign tree_unit_i = tree_a_i[15:0];
  assign tree_unit_q = tree_a_q[15:0];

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
      .in_centre(tree_a_centre),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(w160_valid),
      .out_i    (tree_a_i),
      .out_q    (tree_a_q)
  );

  // STAGE B, 160 TO 80
  gdf_chz_hb #(
      .K        (GDF_CHZ_B_K),
      .PERIOD   (GDF_CHZ_B_PERIOD),
      .MULS     (GDF_CHZ_B_MULS),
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
      .in_centre(tree_b_centre),
      .in_i     (tree_b_in_i),
      .in_q     (tree_b_in_q),
      .out_valid(p80_valid),
      .out_i    (p80_i),
      .out_q    (p80_q)
  );

  // STAGE C, 80 TO 40
  gdf_chz_hb #(
      .K        (GDF_CHZ_C_K),
      .PERIOD   (GDF_CHZ_C_PERIOD),
      .MULS     (GDF_CHZ_C_MULS),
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
      .in_centre(tree_c_centre),
      .in_i     (tree_c_in_i),
      .in_q     (tree_c_in_q),
      .out_valid(p40_valid),
      .out_i    (p40_i),
      .out_q    (p40_q)
  );

  // STAGE D, 40 TO 20, PRIMARY AND SECONDARY

  gdf_chz_hb #(
      .K        (GDF_CHZ_D_K),
      .PERIOD   (GDF_CHZ_D_PERIOD),
      .MULS     (GDF_CHZ_D_MULS),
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
      .in_centre(tree_d_centre),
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
      .PERIOD   (GDF_CHZ_D_PERIOD),
      .MULS     (GDF_CHZ_D_MULS),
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
      .in_centre(tree_d_centre),
      .in_i     (tree_s_in_i),
      .in_q     (tree_s_in_q),
      .out_valid(tree_s_valid),
      .out_i    (s20_i),
      .out_q    (s20_q)
  );
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
