// OFDM short-training detector: delay-and-correlate and template cross-correlation.
module gdf_ofd #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire                     clear,
    input  wire                     restart,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [              5:0] cfg_ofd_win,
    input  wire [              5:0] cfg_ofd_plateau,
    input  wire [              3:0] cfg_ofd_peaks,
    input  wire [              7:0] cfg_ofd_thresh,
    input  wire [              7:0] cfg_ofd_thresh_one,
    input  wire [              7:0] cfg_ofd_xthresh,
    input  wire [              4:0] cfg_tmpl_miss,
    input  wire [            127:0] cfg_ofd_tmpl,
    input  wire                     meas_valid,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_i,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_q,
    input  wire [ NUM_CHAINS*8-1:0] rho,
    input  wire [   NUM_CHAINS-1:0] settling,
    output wire                     detect
);

  // The shared includes hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SAMPLE SCHEDULE
  wire                  ofd_flush = restart | clear | !enable;
  reg  [DET_STAGES-1:1] ofd_stage_q;
  wire [DET_STAGES-1:0] ofd_stage = {ofd_stage_q, meas_valid & !ofd_flush};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_stage_q <= {(DET_STAGES - 1) {1'b0}};
    end else if (ofd_flush) begin
      ofd_stage_q <= {(DET_STAGES - 1) {1'b0}};
    end else begin
      ofd_stage_q <= ofd_stage[DET_STAGES-2:0];
    end
  end

  // CHAIN ENGINES
  wire [          GDF_MAX_CHAINS-1:0] ofd_active;
  wire [          GDF_MAX_CHAINS-1:0] ofd_tmpl_ok;
  wire [  GDF_MAX_CHAINS*OFD_C_W-1:0] ofd_c_i;
  wire [  GDF_MAX_CHAINS*OFD_C_W-1:0] ofd_c_q;
  wire [  GDF_MAX_CHAINS*OFD_P_W-1:0] ofd_p1;
  wire [  GDF_MAX_CHAINS*OFD_P_W-1:0] ofd_p2;
  wire [GDF_MAX_CHAINS*OFD_P16_W-1:0] ofd_p16;
  wire [GDF_MAX_CHAINS*OFD_WIN_W-1:0] ofd_nvalid;
  wire [          GDF_MAX_CHAINS-1:0] ofd_term_new;
  wire [  GDF_MAX_CHAINS*OFD_X_W-1:0] ofd_x_i;
  wire [  GDF_MAX_CHAINS*OFD_X_W-1:0] ofd_x_q;

  genvar c;
  generate
    for (c = 0; c < GDF_MAX_CHAINS; c = c + 1) begin : g_chain
      if (c < NUM_CHAINS) begin : g_on
        assign ofd_active[c] = cfg_chain_mask[c];

        gdf_ofd_chain u_chain (
            .clk        (clk),
            .rst_n      (rst_n),
            .flush      (ofd_flush),
            .clear      (clear),
            .stage      (ofd_stage[10:0]),
            .cfg_win    (cfg_ofd_win),
            .cfg_tmpl   (cfg_ofd_tmpl),
            .cfg_miss   (cfg_tmpl_miss),
            .in_i       (meas_p20_i[16*c+:16]),
            .in_q       (meas_p20_q[16*c+:16]),
            .rho        (rho[8*c+:8]),
            .settling   (settling[c]),
            .sum_c_i    (ofd_c_i[OFD_C_W*c+:OFD_C_W]),
            .sum_c_q    (ofd_c_q[OFD_C_W*c+:OFD_C_W]),
            .sum_p1     (ofd_p1[OFD_P_W*c+:OFD_P_W]),
            .sum_p2     (ofd_p2[OFD_P_W*c+:OFD_P_W]),
            .sum_p16    (ofd_p16[OFD_P16_W*c+:OFD_P16_W]),
            .valid_count(ofd_nvalid[OFD_WIN_W*c+:OFD_WIN_W]),
            .term_new   (ofd_term_new[c]),
            .tmpl_ok    (ofd_tmpl_ok[c]),
            .xc_i       (ofd_x_i[OFD_X_W*c+:OFD_X_W]),
            .xc_q       (ofd_x_q[OFD_X_W*c+:OFD_X_W])
        );
      end else begin : g_off
        assign ofd_active[c]                      = 1'b0;
        assign ofd_tmpl_ok[c]                     = 1'b0;
        assign ofd_c_i[OFD_C_W*c+:OFD_C_W]        = {OFD_C_W{1'b0}};
        assign ofd_c_q[OFD_C_W*c+:OFD_C_W]        = {OFD_C_W{1'b0}};
        assign ofd_p1[OFD_P_W*c+:OFD_P_W]         = {OFD_P_W{1'b0}};
        assign ofd_p2[OFD_P_W*c+:OFD_P_W]         = {OFD_P_W{1'b0}};
        assign ofd_p16[OFD_P16_W*c+:OFD_P16_W]    = {OFD_P16_W{1'b0}};
        assign ofd_nvalid[OFD_WIN_W*c+:OFD_WIN_W] = {OFD_WIN_W{1'b0}};
        assign ofd_term_new[c]                    = 1'b0;
        assign ofd_x_i[OFD_X_W*c+:OFD_X_W]        = {OFD_X_W{1'b0}};
        assign ofd_x_q[OFD_X_W*c+:OFD_X_W]        = {OFD_X_W{1'b0}};
      end
    end
  endgenerate

  // Chains outside the build hold constant zero, so the upper mask bits are not needed there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] ofd_mask_unused = cfg_chain_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // TEMPLATE ENERGY
  // Free running on the configuration, settled long before the first sample reaches cycle 10.
  reg [7:0] ofd_tap_energy[0:OFD_TAPS-1];
  reg [9:0] ofd_energy_part[0:3];
  reg [OFD_ET_W-1:0] ofd_energy;

  genvar t;
  generate
    for (t = 0; t < OFD_TAPS; t = t + 1) begin : g_energy
      wire [3:0] coef_i = cfg_ofd_tmpl[8*t+:4];
      wire [3:0] coef_q = cfg_ofd_tmpl[8*t+4+:4];
      wire [3:0] mag_i = coef_i[3] ? 4'd0 - coef_i : coef_i;
      wire [3:0] mag_q = coef_q[3] ? 4'd0 - coef_q : coef_q;
      wire [6:0] square_i = mag_i * mag_i;
      wire [6:0] square_q = mag_q * mag_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ofd_tap_energy[t] <= 8'd0;
        end else begin
          ofd_tap_energy[t] <= {1'b0, square_i} + {1'b0, square_q};
        end
      end
    end
    for (t = 0; t < 4; t = t + 1) begin : g_energy_part
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ofd_energy_part[t] <= 10'd0;
        end else begin
          ofd_energy_part[t] <= ({2'b00, ofd_tap_energy[4*t]} + {2'b00, ofd_tap_energy[4*t+1]})
              + ({2'b00, ofd_tap_energy[4*t+2]} + {2'b00, ofd_tap_energy[4*t+3]});
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_energy <= {OFD_ET_W{1'b0}};
    end else begin
      ofd_energy <= ({2'd0, ofd_energy_part[0]} + {2'd0, ofd_energy_part[1]})
          + ({2'd0, ofd_energy_part[2]} + {2'd0, ofd_energy_part[3]});
    end
  end

  // SQUARER
  // One squarer takes XI and XQ of chain c in cycles 6 + 2c and 7 + 2c, then CI' in cycle 14 and
  // CQ' in cycle 15. The template output is final from cycle 6 to cycle 21.
  reg [2:0] ofd_sq_slot;  // chain and I or Q of the template output

  always @* begin
    ofd_sq_slot = 3'd0;
    if (ofd_stage[7]) begin
      ofd_sq_slot = 3'd1;
    end else if (ofd_stage[8]) begin
      ofd_sq_slot = 3'd2;
    end else if (ofd_stage[9]) begin
      ofd_sq_slot = 3'd3;
    end else if (ofd_stage[10]) begin
      ofd_sq_slot = 3'd4;
    end else if (ofd_stage[11]) begin
      ofd_sq_slot = 3'd5;
    end else if (ofd_stage[12]) begin
      ofd_sq_slot = 3'd6;
    end else if (ofd_stage[13]) begin
      ofd_sq_slot = 3'd7;
    end
  end

  reg [16:0] ofd_cn;  // normalized lag sum, I then Q
  wire [1:0] ofd_sq_chain = ofd_sq_slot[2:1];
  wire ofd_sq_walk = |ofd_stage[13:6];
  wire [OFD_X_W-1:0] ofd_sq_x = ofd_sq_slot[0] ? ofd_x_q[OFD_X_W*ofd_sq_chain+:OFD_X_W] :
      ofd_x_i[OFD_X_W*ofd_sq_chain+:OFD_X_W];
  wire signed [OFD_X_W-1:0] ofd_cn_ext = {{(OFD_X_W - 17) {ofd_cn[16]}}, ofd_cn};
  wire signed [OFD_X_W-1:0] ofd_sq_in = ofd_sq_walk ? $signed(ofd_sq_x) : ofd_cn_ext;
  wire signed [2*OFD_X_W-1:0] ofd_sq_full = ofd_sq_in * ofd_sq_in;
  reg [2*OFD_X_W-1:0] ofd_sq;
  reg ofd_sq_act;
  reg ofd_sq_first;
  reg [2*OFD_X_W+1:0] ofd_x2s;
  reg [33:0] ofd_cr2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_sq       <= {(2 * OFD_X_W) {1'b0}};
      ofd_sq_act   <= 1'b0;
      ofd_sq_first <= 1'b0;
      ofd_x2s      <= {(2 * OFD_X_W + 2) {1'b0}};
      ofd_cr2      <= 34'd0;
    end else begin
      if (|ofd_stage[15:6]) begin
        ofd_sq <= $unsigned(ofd_sq_full);
      end
      if (ofd_sq_walk) begin
        ofd_sq_act   <= ofd_active[ofd_sq_chain];
        ofd_sq_first <= ofd_stage[6];
      end
      if (|ofd_stage[14:7]) begin
        ofd_x2s <= (ofd_sq_first ? {(2 * OFD_X_W + 2) {1'b0}} : ofd_x2s)
            + (ofd_sq_act ? {2'b00, ofd_sq} : {(2 * OFD_X_W + 2) {1'b0}});
      end
      if (ofd_stage[15]) begin
        ofd_cr2 <= ofd_sq[33:0];
      end
    end
  end

  // CHAIN SUMS (cycle 8 for the template power, cycle 11 for the rest)
  function automatic [OFD_CS_W-1:0] ofd_sext_c;
    input [OFD_C_W-1:0] value;
    input on;
    begin
      ofd_sext_c = on ? {{(OFD_CS_W - OFD_C_W) {value[OFD_C_W-1]}}, value} : {OFD_CS_W{1'b0}};
    end
  endfunction

  function automatic [OFD_PS_W-1:0] ofd_zext_p;
    input [OFD_P_W-1:0] value;
    input on;
    begin
      ofd_zext_p = on ? {{(OFD_PS_W - OFD_P_W) {1'b0}}, value} : {OFD_PS_W{1'b0}};
    end
  endfunction

  function automatic [OFD_P16S_W-1:0] ofd_zext_p16;
    input [OFD_P16_W-1:0] value;
    input on;
    begin
      ofd_zext_p16 = on ? {{(OFD_P16S_W - OFD_P16_W) {1'b0}}, value} : {OFD_P16S_W{1'b0}};
    end
  endfunction

  function automatic [7:0] ofd_zext_n;
    input [OFD_WIN_W-1:0] value;
    input on;
    begin
      ofd_zext_n = on ? {2'b00, value} : 8'd0;
    end
  endfunction

  // Balanced sums of the four lanes, lanes off at zero
  function automatic [OFD_CS_W-1:0] ofd_sum_c;
    input [GDF_MAX_CHAINS*OFD_C_W-1:0] value;
    input [3:0] on;
    begin
      ofd_sum_c = (ofd_sext_c(value[0+:OFD_C_W], on[0]) + ofd_sext_c(value[OFD_C_W+:OFD_C_W], on[1])
          ) + (ofd_sext_c(value[2*OFD_C_W+:OFD_C_W], on[2]) +
               ofd_sext_c(value[3*OFD_C_W+:OFD_C_W], on[3]));
    end
  endfunction

  function automatic [OFD_PS_W-1:0] ofd_sum_p;
    input [GDF_MAX_CHAINS*OFD_P_W-1:0] value;
    input [3:0] on;
    begin
      ofd_sum_p = (ofd_zext_p(value[0+:OFD_P_W], on[0]) + ofd_zext_p(value[OFD_P_W+:OFD_P_W], on[1])
          ) + (ofd_zext_p(value[2*OFD_P_W+:OFD_P_W], on[2]) +
               ofd_zext_p(value[3*OFD_P_W+:OFD_P_W], on[3]));
    end
  endfunction

  function automatic [OFD_P16S_W-1:0] ofd_sum_p16;
    input [GDF_MAX_CHAINS*OFD_P16_W-1:0] value;
    input [3:0] on;
    begin
      ofd_sum_p16 = (ofd_zext_p16(value[0+:OFD_P16_W], on[0]) +
                     ofd_zext_p16(value[OFD_P16_W+:OFD_P16_W], on[1])) +
          (ofd_zext_p16(value[2*OFD_P16_W+:OFD_P16_W], on[2]) +
           ofd_zext_p16(value[3*OFD_P16_W+:OFD_P16_W], on[3]));
    end
  endfunction

  function automatic [7:0] ofd_sum_n;
    input [GDF_MAX_CHAINS*OFD_WIN_W-1:0] value;
    input [3:0] on;
    begin
      ofd_sum_n = (ofd_zext_n(value[0+:OFD_WIN_W], on[0]) +
                   ofd_zext_n(value[OFD_WIN_W+:OFD_WIN_W], on[1])) +
          (ofd_zext_n(value[2*OFD_WIN_W+:OFD_WIN_W], on[2]) +
           ofd_zext_n(value[3*OFD_WIN_W+:OFD_WIN_W], on[3]));
    end
  endfunction

  // ONE-CHAIN PLATEAU THRESHOLD
  // One chain's window holds a quarter of the terms of four, so on noise its correlation spreads
  // further and the plateau test of that case takes its own threshold.
  reg [2:0] ofd_chains;
  integer m;

  always @* begin
    ofd_chains = 3'd0;
    for (m = 0; m < GDF_MAX_CHAINS; m = m + 1) begin
      ofd_chains = ofd_chains + {2'd0, ofd_active[m]};
    end
  end

  wire [7:0] ofd_thresh = (ofd_chains == 3'd1) ? cfg_ofd_thresh_one : cfg_ofd_thresh;

  wire [3:0] ofd_on = ofd_active;
  reg [OFD_CS_W-1:0] ofd_cs_i;
  reg [OFD_CS_W-1:0] ofd_cs_q;
  reg [OFD_PS_W-1:0] ofd_p1s;
  reg [OFD_PS_W-1:0] ofd_p2s;
  reg [OFD_P16S_W-1:0] ofd_p16s;
  reg [7:0] ofd_vs;
  reg [2:0] ofd_nact;
  reg ofd_tmpl_eval;
  reg ofd_term_all;  // a new term on every active chain

  // The chain template power is final at the end of cycle 7.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_p16s <= {OFD_P16S_W{1'b0}};
    end else if (ofd_stage[8]) begin
      ofd_p16s <= ofd_sum_p16(ofd_p16, ofd_on);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_cs_i      <= {OFD_CS_W{1'b0}};
      ofd_cs_q      <= {OFD_CS_W{1'b0}};
      ofd_p1s       <= {OFD_PS_W{1'b0}};
      ofd_p2s       <= {OFD_PS_W{1'b0}};
      ofd_vs        <= 8'd0;
      ofd_nact      <= 3'd0;
      ofd_tmpl_eval <= 1'b0;
      ofd_term_all  <= 1'b0;
    end else if (ofd_stage[11]) begin
      ofd_cs_i <= ofd_sum_c(ofd_c_i, ofd_on);
      ofd_cs_q <= ofd_sum_c(ofd_c_q, ofd_on);
      ofd_p1s <= ofd_sum_p(ofd_p1, ofd_on);
      ofd_p2s <= ofd_sum_p(ofd_p2, ofd_on);
      ofd_vs <= ofd_sum_n(ofd_nvalid, ofd_on);
      ofd_nact <= ofd_chains;
      ofd_tmpl_eval <= (ofd_on != 4'd0) & ((ofd_tmpl_ok & ofd_on) == ofd_on);
      ofd_term_all <= (ofd_term_new & ofd_on) == ofd_on;
    end
  end

  // NORMALIZE SHIFTS (cycle 9 for the template, cycle 12 for the plateau)
  function automatic [5:0] ofd_bitlen;
    input [OFD_PS_W-1:0] value;
    integer i;
    begin
      ofd_bitlen = 6'd0;
      for (i = 0; i < OFD_PS_W; i = i + 1) begin
        if (value[i]) begin
          ofd_bitlen = i[5:0] + 6'd1;
        end
      end
    end
  endfunction

  wire [OFD_WIN_W-1:0] ofd_win_eff = (cfg_ofd_win == 0) ? 6'd1 : cfg_ofd_win;
  wire [OFD_PS_W-1:0] ofd_bits_in = ofd_stage[9] ? {{(OFD_PS_W - OFD_P16S_W) {1'b0}}, ofd_p16s} :
      (ofd_p1s | ofd_p2s);
  wire [5:0] ofd_bits = ofd_bitlen(ofd_bits_in);
  wire [8:0] ofd_win_need = ofd_win_eff * ofd_nact;
  reg [5:0] ofd_sp;
  reg [5:0] ofd_sx;
  reg ofd_plat_eval_s12;
  reg ofd_plat_part_s12;  // some term of the active windows not valid
  reg ofd_tmpl_eval_s12;
  reg ofd_nonzero_p_s12;
  reg ofd_nonzero_x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_sx        <= 6'd0;
      ofd_nonzero_x <= 1'b0;
    end else if (ofd_stage[9]) begin
      ofd_sx        <= (ofd_bits > OFD_NORM_X[5:0]) ? ofd_bits - OFD_NORM_X[5:0] : 6'd0;
      ofd_nonzero_x <= ofd_p16s != 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_sp            <= 6'd0;
      ofd_plat_eval_s12 <= 1'b0;
      ofd_plat_part_s12 <= 1'b0;
      ofd_tmpl_eval_s12 <= 1'b0;
      ofd_nonzero_p_s12 <= 1'b0;
    end else if (ofd_stage[12]) begin
      ofd_sp <= (ofd_bits > OFD_NORM_P[5:0]) ? ofd_bits - OFD_NORM_P[5:0] : 6'd0;
      ofd_plat_eval_s12 <= (ofd_nact != 3'd0) & ofd_term_all & ({ofd_vs, 1'b0} >= ofd_win_need);
      ofd_plat_part_s12 <= {1'b0, ofd_vs} < ofd_win_need;
      ofd_tmpl_eval_s12 <= ofd_tmpl_eval;
      ofd_nonzero_p_s12 <= (ofd_p1s != 0) & (ofd_p2s != 0);
    end
  end

  // NORMALIZED OPERANDS
  // One logical shifter takes P16 in cycle 10, P1 in cycle 13, P2 in cycle 14 and X2 in cycle 15.
  // One arithmetic shifter takes CI in cycle 13 and CQ in cycle 14.
  localparam integer OFD_SHU_W = 2 * OFD_X_W + 2;
  wire ofd_use_sx = ofd_stage[10] | ofd_stage[15];
  wire [OFD_SHU_W-1:0] ofd_shu_in = ofd_stage[10] ? {{(OFD_SHU_W - OFD_P16S_W) {1'b0}}, ofd_p16s} :
      ofd_stage[15] ? ofd_x2s :
      ofd_stage[13] ? {{(OFD_SHU_W - OFD_PS_W) {1'b0}}, ofd_p1s} :
      {{(OFD_SHU_W - OFD_PS_W) {1'b0}}, ofd_p2s};
  wire [OFD_CS_W-1:0] ofd_shs_in = ofd_stage[13] ? ofd_cs_i : ofd_cs_q;

  // Only the low bits survive the shift, the bounds are in the design notes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFD_SHU_W-1:0] ofd_shu_full = ofd_shu_in >> (ofd_use_sx ? ofd_sx : ofd_sp);
  wire [OFD_CS_W-1:0] ofd_shs_full = $unsigned($signed(ofd_shs_in) >>> ofd_sp);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [17:0] ofd_norm;  // P16 in cycle 11, P1 in cycle 14, P2 in cycle 15
  reg [29:0] ofd_x2n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_norm <= 18'd0;
      ofd_x2n  <= 30'd0;
      ofd_cn   <= 17'd0;
    end else begin
      if (ofd_stage[10]) begin
        ofd_norm <= ofd_shu_full[17:0];
      end
      if (ofd_stage[13] | ofd_stage[14]) begin
        ofd_norm <= {2'b00, ofd_shu_full[15:0]};
        ofd_cn   <= ofd_shs_full[16:0];
      end
      if (ofd_stage[15]) begin
        ofd_x2n <= ofd_shu_full[29:0];
      end
    end
  end

  // SHARED MULTIPLIER
  // Cycle 10 forms XTHRESH x Et, cycle 11 that product x P16', cycle 14 THRESH x P1' and cycle 15
  // that product x P2', so each threshold side is exact. A window with a term not valid takes
  // 128 + THRESH/2 in cycle 14, from the flag its sample set in cycle 12.
  wire [7:0] ofd_thresh_plat = ofd_plat_part_s12 ? {1'b1, ofd_thresh[7:1]} : ofd_thresh;
  localparam integer OFD_MA_W = 24;
  localparam integer OFD_MB_W = 18;
  reg [39:0] ofd_prod;
  reg [OFD_KX_W+17:0] ofd_rhs_x;
  wire [OFD_MA_W-1:0] ofd_mul_a = ofd_stage[10] ? {16'd0, cfg_ofd_xthresh} :
      ofd_stage[11] ? {{(OFD_MA_W - OFD_KX_W) {1'b0}}, ofd_prod[OFD_KX_W-1:0]} :
      ofd_stage[14] ? {16'd0, ofd_thresh_plat} : ofd_prod[OFD_MA_W-1:0];
  wire [OFD_MB_W-1:0] ofd_mul_b = ofd_stage[10] ? {{(OFD_MB_W - OFD_ET_W) {1'b0}}, ofd_energy} :
      ofd_norm;

  // The widest use, THRESH x P1' x P2', fits in 40 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFD_MA_W+OFD_MB_W-1:0] ofd_mul_full = ofd_mul_a * ofd_mul_b;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_prod  <= 40'd0;
      ofd_rhs_x <= {(OFD_KX_W + 18) {1'b0}};
    end else begin
      if (ofd_stage[10] | ofd_stage[11] | ofd_stage[14] | ofd_stage[15]) begin
        ofd_prod <= ofd_mul_full[39:0];
      end
      if (ofd_stage[12]) begin
        ofd_rhs_x <= ofd_prod[OFD_KX_W+17:0];
      end
    end
  end

  // COMPARE (cycle 16)
  wire [34:0] ofd_c2 = {1'b0, ofd_cr2} + {1'b0, ofd_sq[33:0]};
  reg ofd_plat_eval;
  reg ofd_plat_hit;
  reg ofd_peak_eval;
  reg ofd_peak_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_plat_eval <= 1'b0;
      ofd_plat_hit  <= 1'b0;
      ofd_peak_eval <= 1'b0;
      ofd_peak_hit  <= 1'b0;
    end else if (ofd_stage[16]) begin
      ofd_plat_eval <= ofd_plat_eval_s12;
      ofd_plat_hit  <= ofd_nonzero_p_s12 & ({ofd_c2, 8'd0} >= {3'd0, ofd_prod});
      ofd_peak_eval <= ofd_tmpl_eval_s12;
      ofd_peak_hit  <= ofd_nonzero_x & ({ofd_x2n, 8'd0} >= ofd_rhs_x);
    end
  end

  // DECISION (cycle 17)
  wire [OFD_RUN_W-1:0] ofd_plat_eff = (cfg_ofd_plateau == 0) ? 6'd1 : cfg_ofd_plateau;
  wire [OFD_CHAIN_W-1:0] ofd_peaks_eff = (cfg_ofd_peaks == 0) ? 4'd1 : cfg_ofd_peaks;
  reg [OFD_RUN_W-1:0] ofd_run;
  reg [OFD_CHAIN_W-1:0] ofd_len[0:OFD_LAG-1];
  reg [OFD_AGE_W-1:0] ofd_age;
  reg ofd_detect;

  wire [OFD_CHAIN_W-1:0] ofd_len_old = ofd_len[OFD_LAG-1];
  wire [OFD_RUN_W-1:0] ofd_run_next = !ofd_plat_eval ? ofd_run :
      !ofd_plat_hit ? {OFD_RUN_W{1'b0}} :
      (ofd_run == {OFD_RUN_W{1'b1}}) ? ofd_run : ofd_run + 1'b1;
  wire [OFD_CHAIN_W-1:0] ofd_len_next = !ofd_peak_eval ? ofd_len_old :
      !ofd_peak_hit ? {OFD_CHAIN_W{1'b0}} :
      (ofd_len_old == {OFD_CHAIN_W{1'b1}}) ? ofd_len_old : ofd_len_old + 1'b1;
  wire ofd_hit = ofd_peak_eval & ofd_peak_hit & (ofd_len_next >= ofd_peaks_eff);
  wire [OFD_AGE_W-1:0] ofd_age_next = ofd_hit ? {OFD_AGE_W{1'b0}} :
      (ofd_age == OFD_AGE_MAX) ? OFD_AGE_MAX : ofd_age + 1'b1;
  integer j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_run    <= {OFD_RUN_W{1'b0}};
      ofd_age    <= OFD_AGE_MAX;
      ofd_detect <= 1'b0;
      for (j = 0; j < OFD_LAG; j = j + 1) begin
        ofd_len[j] <= {OFD_CHAIN_W{1'b0}};
      end
    end else if (ofd_flush) begin
      ofd_run    <= {OFD_RUN_W{1'b0}};
      ofd_age    <= OFD_AGE_MAX;
      ofd_detect <= 1'b0;
      for (j = 0; j < OFD_LAG; j = j + 1) begin
        ofd_len[j] <= {OFD_CHAIN_W{1'b0}};
      end
    end else if (ofd_stage[17]) begin
      ofd_run <= ofd_run_next;
      ofd_age <= ofd_age_next;
      ofd_len[0] <= ofd_len_next;
      for (j = 1; j < OFD_LAG; j = j + 1) begin
        ofd_len[j] <= ofd_len[j-1];
      end
      if ((ofd_run_next >= ofd_plat_eff) & (ofd_age_next <= OFD_AGE_OK)) begin
        ofd_detect <= 1'b1;
      end
    end
  end

  assign detect = ofd_detect;

endmodule
