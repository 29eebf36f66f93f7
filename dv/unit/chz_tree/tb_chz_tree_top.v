// Testbench top holding one data tree and one measurement tree on a shared input.
module tb_chz_tree_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  1:0] cfg_bw,
    input  wire [  2:0] cfg_primary,
    input  wire [ 11:0] in_i,
    input  wire [ 11:0] in_q,
    output wire         w160_valid,
    output wire [ 15:0] w160_i,
    output wire [ 15:0] w160_q,
    output wire         p80_valid,
    output wire [ 15:0] p80_i,
    output wire [ 15:0] p80_q,
    output wire         p40_valid,
    output wire [ 15:0] p40_i,
    output wire [ 15:0] p40_q,
    output wire         p20_valid,
    output wire [ 15:0] p20_i,
    output wire [ 15:0] p20_q,
    output wire [ 15:0] s20_i,
    output wire [ 15:0] s20_q,
    output wire         meas_valid,
    output wire [127:0] meas_i,
    output wire [127:0] meas_q
);

  gdf_chz_tree u_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bw     (cfg_bw),
      .cfg_primary(cfg_primary),
      .in_i       (in_i),
      .in_q       (in_q),
      .w160_valid (w160_valid),
      .w160_i     (w160_i),
      .w160_q     (w160_q),
      .p80_valid  (p80_valid),
      .p80_i      (p80_i),
      .p80_q      (p80_q),
      .p40_valid  (p40_valid),
      .p40_i      (p40_i),
      .p40_q      (p40_q),
      .p20_valid  (p20_valid),
      .p20_i      (p20_i),
      .p20_q      (p20_q),
      .s20_i      (s20_i),
      .s20_q      (s20_q)
  );

  gdf_chz_meas u_meas (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .cfg_bw(cfg_bw),
      .in_i  (in_i),
      .in_q  (in_q),
      .valid (meas_valid),
      .leg_i (meas_i),
      .leg_q (meas_q)
  );

endmodule
