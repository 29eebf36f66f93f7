// Strobe spacing, strobe phase and rotation codes of the channelizer data tree.
module gdf_chz_tree_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] cfg_bw,
    input wire [ 4:0] phase,
    input wire        valid_a,
    input wire        valid_b,
    input wire        valid_c,
    input wire        valid_d,
    input wire [15:0] rot_b,
    input wire [15:0] rot_c,
    input wire [15:0] rot_d
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAT_A = GDF_TREE_LAT_W160;
  localparam integer LAT_B = GDF_TREE_LAT_P80;
  localparam integer LAT_C = GDF_TREE_LAT_P40;
  localparam integer LAT_D = GDF_TREE_LAT_P20;

  // Timestamp, modulo 32, of the centre tap of a beat leaving each level now
  /* verilator lint_off UNUSEDSIGNAL */
  // Each level checks only the low bits of its own spacing.
  wire [4:0] ts_a = phase - LAT_A[4:0];
  wire [4:0] ts_b = phase - LAT_B[4:0];
  wire [4:0] ts_c = phase - LAT_C[4:0];
  wire [4:0] ts_d = phase - LAT_D[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // STROBE SPACING
  a_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_a |=> !valid_a ##1 valid_a);
  a_spacing_b :
  assert property (@(posedge clk) disable iff (!rst_n) valid_b |=> (!valid_b) [* 3] ##1 valid_b);
  a_spacing_c :
  assert property (@(posedge clk) disable iff (!rst_n) valid_c |=> (!valid_c) [* 7] ##1 valid_c);
  a_spacing_d :
  assert property (@(posedge clk) disable iff (!rst_n) valid_d |=> (!valid_d) [* 15] ##1 valid_d);

  // STROBE PHASE
  // A beat leaves exactly when its centre-tap timestamp is a multiple of its spacing.
  a_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_a |-> ts_a[0] == 1'b0);
  a_phase_b :
  assert property (@(posedge clk) disable iff (!rst_n) valid_b |-> ts_b[1:0] == 2'b00);
  a_phase_c :
  assert property (@(posedge clk) disable iff (!rst_n) valid_c |-> ts_c[2:0] == 3'b000);
  a_phase_d :
  assert property (@(posedge clk) disable iff (!rst_n) valid_d |-> ts_d[3:0] == 4'b0000);

  // ROTATION CODES
  function automatic bit codes_ok(input [15:0] codes, input bit allowed);
    integer k;
    begin
      codes_ok = 1'b1;
      for (k = 0; k < 8; k = k + 1) begin
        if (codes[2*k+:2] == 2'b10) codes_ok = 1'b0;
        if (!allowed && codes[2*k+:2] != GDF_CHZ_ROT_NONE) codes_ok = 1'b0;
      end
    end
  endfunction

  a_rot_b :
  assert property (@(posedge clk) disable iff (!rst_n) codes_ok(rot_b, cfg_bw == GDF_BW_160));
  a_rot_c :
  assert property (@(posedge clk) disable iff (!rst_n) codes_ok(
      rot_c, cfg_bw == GDF_BW_160 || cfg_bw == GDF_BW_80
  ));
  a_rot_d :
  assert property (@(posedge clk) disable iff (!rst_n) codes_ok(rot_d, cfg_bw != GDF_BW_20));

endmodule

bind gdf_chz_tree gdf_chz_tree_sva u_gdf_chz_tree_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .cfg_bw (cfg_bw),
    .phase  (u_rot.tree_phase),
    .valid_a(w160_valid),
    .valid_b(p80_valid),
    .valid_c(p40_valid),
    .valid_d(p20_valid),
    .rot_b  ({14'd0, u_rot.tree_rot_b}),
    .rot_c  ({14'd0, u_rot.tree_rot_c}),
    .rot_d  ({12'd0, u_rot.tree_rot_s, u_rot.tree_rot_p})
);
