// Per-chain engine of the OFDM detector: referred samples, lag-16 window sums and template correlation.
module gdf_ofd_chain (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    input  wire         clear,
    input  wire [ 10:0] stage,
    input  wire [  5:0] cfg_win,
    input  wire [127:0] cfg_tmpl,
    input  wire [  4:0] cfg_miss,
    input  wire [ 15:0] in_i,
    input  wire [ 15:0] in_q,
    input  wire [  7:0] rho,
    input  wire         settling,
    output reg  [ 38:0] sum_c_i,
    output reg  [ 38:0] sum_c_q,
    output reg  [ 36:0] sum_p1,
    output reg  [ 36:0] sum_p2,
    output reg  [ 35:0] sum_p16,
    output reg  [  5:0] valid_count,
    output wire         term_new,
    output reg          tmpl_ok,
    output reg  [ 24:0] xc_i,
    output reg  [ 24:0] xc_q
);

  // The shared includes hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SETTLE MASK
  // Events closer than DET_TAIL cycles form one cluster, which taints arrivals from its first
  // event plus DET_LEAD to its last event plus DET_TAIL. Arrivals before that are old-gain samples.
  reg [DET_SPAN_W-1:0] ofd_lead_cnt;
  reg [DET_SPAN_W-1:0] ofd_tail_cnt;
  reg [3:0] ofd_flush_age;  // cycles since the last flush, saturating
  reg ofd_fresh;
  reg [GDF_RHO_W-1:0] ofd_rho_prev;
  reg [GDF_RHO_W-1:0] ofd_rho_old;
  wire ofd_event = settling | (rho != ofd_rho_prev);
  wire ofd_start = ofd_event & (ofd_tail_cnt == 0);
  wire ofd_blank = (ofd_tail_cnt != 0) & (ofd_lead_cnt == 0);

  // A gain step right after a restart is a coarse step, and the samples ahead of its blank
  // were taken at the gain that saturated, so they are left out as well.
  wire ofd_flush_near = ofd_flush_age != DET_FRESH[3:0];
  wire ofd_fresh_set = (ofd_start & (flush | ofd_flush_near)) | (flush & (ofd_lead_cnt != 0));
  wire ofd_taint = ofd_blank | ofd_fresh | (ofd_start & ofd_flush_near);
  wire [GDF_RHO_W-1:0] ofd_rho_sample = ofd_start ? ofd_rho_prev :
      (ofd_lead_cnt != 0) ? ofd_rho_old : rho;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_lead_cnt  <= {DET_SPAN_W{1'b0}};
      ofd_tail_cnt  <= {DET_SPAN_W{1'b0}};
      ofd_flush_age <= DET_FRESH[3:0];
      ofd_fresh     <= 1'b0;
      ofd_rho_prev  <= {GDF_RHO_W{1'b0}};
      ofd_rho_old   <= {GDF_RHO_W{1'b0}};
    end else begin
      ofd_rho_prev <= rho;

      if (ofd_event) begin
        ofd_tail_cnt <= DET_TAIL[DET_SPAN_W-1:0];
      end else if (ofd_tail_cnt != 0) begin
        ofd_tail_cnt <= ofd_tail_cnt - 1'b1;
      end

      if (ofd_start) begin
        ofd_lead_cnt <= DET_LEAD[DET_SPAN_W-1:0] - 1'b1;
        ofd_rho_old  <= ofd_rho_prev;
      end else if (ofd_lead_cnt != 0) begin
        ofd_lead_cnt <= ofd_lead_cnt - 1'b1;
      end

      if (flush) begin
        ofd_flush_age <= 4'd1;
      end else if (ofd_flush_near) begin
        ofd_flush_age <= ofd_flush_age + 1'b1;
      end

      if (ofd_fresh_set) begin
        ofd_fresh <= 1'b1;
      end else if (ofd_lead_cnt == 0) begin
        ofd_fresh <= 1'b0;
      end
    end
  end

  // SAMPLE BOOKKEEPING (cycle 0)
  localparam [4:0] OFD_TMPL_FULL = OFD_TAPS[4:0] - 5'd1;
  // clean samples a template window needs, from the tainted samples it may hold
  wire [4:0] ofd_tmpl_need = (cfg_miss >= OFD_TAPS[4:0]) ? 5'd0 : OFD_TAPS[4:0] - cfg_miss;
  wire [OFD_WIN_W-1:0] ofd_win_eff = (cfg_win == 0) ? 6'd1 : cfg_win;
  reg [4:0] ofd_since;  // post-restart samples, saturating at 31
  reg ofd_armed;
  reg [GDF_RHO_W-1:0] ofd_ref;
  reg [OFD_HIST-1:0] ofd_vhist;  // bit j: term n-1-j was added
  reg [OFD_HIST-1:0] ofd_far;  // bit j: term n-1-j pairs with sample n-1-j-32
  reg [2*OFD_LAG-1:0] ofd_clean;  // bit j: sample n-1-j clean and post-restart
  reg [4:0] ofd_tmpl_clean;  // clean samples among the last 16

  // A term whose older sample is tainted pairs with the sample one STF period earlier, so a
  // settle blank does not empty the window for 16 samples after it ends.
  wire ofd_near_ok = ofd_clean[OFD_LAG-1];
  wire ofd_far_new = !ofd_taint & !ofd_near_ok & ofd_clean[2*OFD_LAG-1];
  wire ofd_term_new = (!ofd_taint & ofd_near_ok) | ofd_far_new;
  wire ofd_term_old = ofd_vhist[ofd_win_eff-1'b1];
  wire [4:0] ofd_tmpl_clean_next = ofd_tmpl_clean + {4'd0, !ofd_taint} - {4'd0, ofd_clean[OFD_LAG-1]};
  wire [GDF_RHO_W-1:0] ofd_ref_eff = (ofd_armed & !ofd_taint) ? ofd_rho_sample : ofd_ref;
  wire signed [GDF_RHO_W:0] ofd_diff = $signed(
      {1'b0, ofd_ref_eff}
  ) - $signed(
      {1'b0, ofd_rho_sample}
  );
  wire signed [GDF_RHO_W:0] ofd_u_wide = ofd_diff + 9'sd48;
  wire [6:0] ofd_u = (ofd_u_wide < 9'sd0) ? 7'd0 : (ofd_u_wide > 9'sd95) ? 7'd95 : ofd_u_wide[6:0];

  reg [OFD_S_W-1:0] ofd_x_i_s0;
  reg [OFD_S_W-1:0] ofd_x_q_s0;
  reg [6:0] ofd_u_s0;
  reg ofd_add_s0;
  reg ofd_sub_s0;
  reg ofd_add_far_s0;
  reg ofd_sub_far_s0;
  reg ofd_p16_sub_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_since      <= 5'd0;
      ofd_armed      <= 1'b1;
      ofd_ref        <= {GDF_RHO_W{1'b0}};
      ofd_vhist      <= {OFD_HIST{1'b0}};
      ofd_far        <= {OFD_HIST{1'b0}};
      ofd_clean      <= {(2 * OFD_LAG) {1'b0}};
      ofd_tmpl_clean <= 5'd0;
      valid_count    <= 6'd0;
      tmpl_ok        <= 1'b0;
      ofd_x_i_s0     <= {OFD_S_W{1'b0}};
      ofd_x_q_s0     <= {OFD_S_W{1'b0}};
      ofd_u_s0       <= 7'd0;
      ofd_add_s0     <= 1'b0;
      ofd_sub_s0     <= 1'b0;
      ofd_add_far_s0 <= 1'b0;
      ofd_sub_far_s0 <= 1'b0;
      ofd_p16_sub_s0 <= 1'b0;
    end else if (flush) begin
      ofd_since      <= 5'd0;
      ofd_armed      <= 1'b1;
      ofd_ref        <= {GDF_RHO_W{1'b0}};
      ofd_vhist      <= {OFD_HIST{1'b0}};
      ofd_far        <= {OFD_HIST{1'b0}};
      ofd_clean      <= {(2 * OFD_LAG) {1'b0}};
      ofd_tmpl_clean <= 5'd0;
      valid_count    <= 6'd0;
      tmpl_ok        <= 1'b0;
    end else if (stage[0]) begin
      ofd_since      <= (ofd_since == 5'd31) ? 5'd31 : ofd_since + 1'b1;
      ofd_p16_sub_s0 <= ofd_since >= OFD_LAG[4:0];
      if (ofd_armed & !ofd_taint) begin
        ofd_armed <= 1'b0;
        ofd_ref   <= ofd_rho_sample;
      end
      ofd_vhist      <= {ofd_vhist[OFD_HIST-2:0], ofd_term_new};
      ofd_far        <= {ofd_far[OFD_HIST-2:0], ofd_far_new};
      ofd_clean      <= {ofd_clean[2*OFD_LAG-2:0], !ofd_taint};
      ofd_tmpl_clean <= ofd_tmpl_clean_next;
      valid_count    <= valid_count + {5'd0, ofd_term_new} - {5'd0, ofd_term_old};
      tmpl_ok        <= (ofd_since >= OFD_TMPL_FULL) & (ofd_tmpl_clean_next >= ofd_tmpl_need);
      ofd_x_i_s0     <= in_i;
      ofd_x_q_s0     <= in_q;
      ofd_u_s0       <= ofd_u;
      ofd_add_s0     <= ofd_term_new;
      ofd_sub_s0     <= ofd_term_old;
      ofd_add_far_s0 <= ofd_far_new;
      ofd_sub_far_s0 <= ofd_far[ofd_win_eff-1'b1];
    end
  end

  // A blank adds no term, and until the window is full none leaves either, so the sums stand
  // still. The decision counts a plateau sample only when a term has entered.
  assign term_new = ofd_add_s0;

  // SAMPLE RAM
  reg [OFD_RAM_AW-1:0] ofd_wr_ptr;
  reg [31:0] ofd_ram_wdata;
  wire [31:0] ofd_ram_rdata;
  wire [OFD_RAM_AW-1:0] ofd_rd_addr_a = ofd_wr_ptr - {1'b0, ofd_win_eff};
  wire [OFD_RAM_AW-1:0] ofd_rd_addr_b = ofd_rd_addr_a -
      (ofd_sub_far_s0 ? 2 * OFD_LAG[OFD_RAM_AW-1:0] : OFD_LAG[OFD_RAM_AW-1:0]);
  wire [OFD_RAM_AW-1:0] ofd_rd_addr_c = ofd_wr_ptr - 2 * OFD_LAG[OFD_RAM_AW-1:0];
  wire ofd_ram_wr = stage[4];

  gdf_ram_1r1w #(
      .DEPTH (OFD_RAM_DEPTH),
      .WIDTH (32),
      .ADDR_W(OFD_RAM_AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ofd_ram_wr),
      .wr_addr(ofd_wr_ptr),
      .wr_data(ofd_ram_wdata),
      .rd_en  (stage[0] | stage[1] | stage[2]),
      .rd_addr(stage[0] ? ofd_rd_addr_a : stage[1] ? ofd_rd_addr_b : ofd_rd_addr_c),
      .rd_data(ofd_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_wr_ptr <= {OFD_RAM_AW{1'b0}};
    end else if (clear) begin
      ofd_wr_ptr <= {OFD_RAM_AW{1'b0}};
    end else if (ofd_ram_wr) begin
      ofd_wr_ptr <= ofd_wr_ptr + 1'b1;
    end
  end

  // OLD SAMPLES (cycles 1 to 3)
  reg [31:0] ofd_old_a;
  reg [31:0] ofd_old_b;
  reg [31:0] ofd_far_s3;  // s[n-32]

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_old_a  <= 32'd0;
      ofd_old_b  <= 32'd0;
      ofd_far_s3 <= 32'd0;
    end else begin
      if (stage[1]) begin
        ofd_old_a <= ofd_ram_rdata;
      end
      if (stage[2]) begin
        ofd_old_b <= ofd_ram_rdata;
      end
      if (stage[3]) begin
        ofd_far_s3 <= ofd_ram_rdata;
      end
    end
  end

  // GAIN MANTISSA (cycle 1)
  // Multiply by 171/1024 is floor(u/6) for u up to 95, the low product bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] ofd_u171 = ofd_u_s0 * 8'd171;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] ofd_q = ofd_u171[13:10];
  wire [2:0] ofd_r = ofd_u_s0[2:0] - ({ofd_q[1:0], 1'b0} + {ofd_q[0], 2'b00});
  reg [15:0] ofd_mant_s1;
  reg [OFD_SHIFT_W-1:0] ofd_shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_mant_s1  <= 16'd4096;
      ofd_shift_s1 <= 5'd12;
    end else if (stage[1]) begin
      case (ofd_r)
        3'd0:    ofd_mant_s1 <= 16'd4096;
        3'd1:    ofd_mant_s1 <= 16'd4596;
        3'd2:    ofd_mant_s1 <= 16'd5157;
        3'd3:    ofd_mant_s1 <= 16'd5786;
        3'd4:    ofd_mant_s1 <= 16'd6492;
        default: ofd_mant_s1 <= 16'd7284;
      endcase
      ofd_shift_s1 <= 5'd20 - {1'b0, ofd_q};
    end
  end

  // TEMPLATE LINE
  reg [OFD_S_W-1:0] ofd_tsr_i [0:OFD_LAG];
  reg [OFD_S_W-1:0] ofd_tsr_q [0:OFD_LAG];

  // COMPLEX MULTIPLIER
  // One product per cycle: (a + jb) conj(c + jd) from three real products,
  // c(a + b) + b(d - c) = ac + bd and c(a + b) - a(c + d) = bc - ad, registered.
  // With c = a and d = b the same sums give the power, and with d = 0 they
  // give the products ac and bc of the gain scaling.
  reg [OFD_S_W-1:0] ofd_mul_a;
  reg [OFD_S_W-1:0] ofd_mul_b;
  reg [OFD_S_W-1:0] ofd_mul_c;
  reg [OFD_S_W-1:0] ofd_mul_d;

  always @* begin
    ofd_mul_a = ofd_tsr_i[0];
    ofd_mul_b = ofd_tsr_q[0];
    ofd_mul_c = ofd_tsr_i[0];
    ofd_mul_d = ofd_tsr_q[0];
    if (stage[2]) begin
      ofd_mul_a = ofd_x_i_s0;
      ofd_mul_b = ofd_x_q_s0;
      ofd_mul_c = ofd_mant_s1;
      ofd_mul_d = 16'd0;
    end else if (stage[3]) begin
      ofd_mul_a = ofd_ram_rdata[15:0];
      ofd_mul_b = ofd_ram_rdata[31:16];
      ofd_mul_c = ofd_ram_rdata[15:0];
      ofd_mul_d = ofd_ram_rdata[31:16];
    end else if (stage[4]) begin
      ofd_mul_c = ofd_add_far_s0 ? ofd_far_s3[15:0] : ofd_tsr_i[OFD_LAG];
      ofd_mul_d = ofd_add_far_s0 ? ofd_far_s3[31:16] : ofd_tsr_q[OFD_LAG];
    end else if (stage[6]) begin
      ofd_mul_a = ofd_tsr_i[OFD_LAG];
      ofd_mul_b = ofd_tsr_q[OFD_LAG];
      ofd_mul_c = ofd_tsr_i[OFD_LAG];
      ofd_mul_d = ofd_tsr_q[OFD_LAG];
    end else if (stage[7]) begin
      ofd_mul_a = ofd_old_a[15:0];
      ofd_mul_b = ofd_old_a[31:16];
      ofd_mul_c = ofd_old_b[15:0];
      ofd_mul_d = ofd_old_b[31:16];
    end else if (stage[8]) begin
      ofd_mul_a = ofd_old_a[15:0];
      ofd_mul_b = ofd_old_a[31:16];
      ofd_mul_c = ofd_old_a[15:0];
      ofd_mul_d = ofd_old_a[31:16];
    end else if (stage[9]) begin
      ofd_mul_a = ofd_old_b[15:0];
      ofd_mul_b = ofd_old_b[31:16];
      ofd_mul_c = ofd_old_b[15:0];
      ofd_mul_d = ofd_old_b[31:16];
    end
  end

  wire signed [OFD_S_W-1:0] ofd_op_a = ofd_mul_a;
  wire signed [OFD_S_W-1:0] ofd_op_b = ofd_mul_b;
  wire signed [OFD_S_W-1:0] ofd_op_c = ofd_mul_c;
  wire signed [OFD_S_W-1:0] ofd_op_d = ofd_mul_d;
  wire signed [OFD_S_W:0] ofd_pre_ab = ofd_op_a + ofd_op_b;
  wire signed [OFD_S_W:0] ofd_pre_cd = ofd_op_c + ofd_op_d;
  wire signed [OFD_S_W:0] ofd_pre_dc = ofd_op_d - ofd_op_c;

  reg signed [OFD_PROD_W:0] ofd_k1;  // c(a + b)
  reg signed [OFD_PROD_W:0] ofd_k2;  // b(d - c)
  reg signed [OFD_PROD_W:0] ofd_k3;  // a(c + d)

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_k1 <= {(OFD_PROD_W + 1) {1'b0}};
      ofd_k2 <= {(OFD_PROD_W + 1) {1'b0}};
      ofd_k3 <= {(OFD_PROD_W + 1) {1'b0}};
    end else begin
      ofd_k1 <= ofd_op_c * ofd_pre_ab;
      ofd_k2 <= ofd_op_b * ofd_pre_dc;
      ofd_k3 <= ofd_op_a * ofd_pre_cd;
    end
  end

  // Both sums fit in OFD_PROD_W + 1 bits, so the carry out of the top bit is dropped.
  wire [  OFD_PROD_W:0] ofd_prod_i = ofd_k1 + ofd_k2;
  wire [  OFD_PROD_W:0] ofd_prod_q = ofd_k1 - ofd_k3;
  wire [OFD_PROD_W-1:0] ofd_prod_p = ofd_prod_i[OFD_PROD_W-1:0];
  wire [OFD_PROD_W-1:0] ofd_ac = ofd_prod_i[OFD_PROD_W-1:0];  // gain scaling, d = 0
  wire [OFD_PROD_W-1:0] ofd_bc = ofd_prod_q[OFD_PROD_W-1:0];

  // REFERRED SAMPLE (cycle 3)
  function automatic [OFD_S_W-1:0] ofd_scale;
    input [OFD_PROD_W-1:0] product;
    input [OFD_SHIFT_W-1:0] shift;
    reg [OFD_PROD_W:0] rounded;
    reg signed [OFD_PROD_W:0] shifted;
    begin
      rounded = {product[OFD_PROD_W-1], product} + (33'd1 << (shift - 5'd1));
      shifted = $signed(rounded) >>> shift;
      if (shifted > 33'sd32767) begin
        ofd_scale = 16'h7fff;
      end else if (shifted < -33'sd32768) begin
        ofd_scale = 16'h8000;
      end else begin
        ofd_scale = shifted[OFD_S_W-1:0];
      end
    end
  endfunction

  integer tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap <= OFD_LAG; tap = tap + 1) begin
        ofd_tsr_i[tap] <= {OFD_S_W{1'b0}};
        ofd_tsr_q[tap] <= {OFD_S_W{1'b0}};
      end
      ofd_ram_wdata <= 32'd0;
    end else if (stage[3]) begin
      ofd_tsr_i[0] <= ofd_clean[0] ? ofd_scale(ofd_ac, ofd_shift_s1) : {OFD_S_W{1'b0}};
      ofd_tsr_q[0] <= ofd_clean[0] ? ofd_scale(ofd_bc, ofd_shift_s1) : {OFD_S_W{1'b0}};
      for (tap = 1; tap <= OFD_LAG; tap = tap + 1) begin
        ofd_tsr_i[tap] <= ofd_tsr_i[tap-1];
        ofd_tsr_q[tap] <= ofd_tsr_q[tap-1];
      end
      ofd_ram_wdata <= {ofd_scale(ofd_bc, ofd_shift_s1), ofd_scale(ofd_ac, ofd_shift_s1)};
    end
  end

  // WINDOW SUMS (cycles 5 to 10)
  wire [OFD_C_W-1:0] ofd_prod_i_ext = {
    {(OFD_C_W - OFD_PROD_W - 1) {ofd_prod_i[OFD_PROD_W]}}, ofd_prod_i
  };
  wire [OFD_C_W-1:0] ofd_prod_q_ext = {
    {(OFD_C_W - OFD_PROD_W - 1) {ofd_prod_q[OFD_PROD_W]}}, ofd_prod_q
  };
  wire [OFD_P_W-1:0] ofd_prod_p_ext = {{(OFD_P_W - OFD_PROD_W) {1'b0}}, ofd_prod_p};
  wire [OFD_P16_W-1:0] ofd_prod_p16 = {{(OFD_P16_W - OFD_PROD_W) {1'b0}}, ofd_prod_p};

  // The power of s[n-32] is formed in cycle 3 and held for the cycle 7 update.
  reg [OFD_P_W-1:0] ofd_far_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_far_p2 <= {OFD_P_W{1'b0}};
    end else if (stage[4]) begin
      ofd_far_p2 <= ofd_prod_p_ext;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_c_i <= {OFD_C_W{1'b0}};
      sum_c_q <= {OFD_C_W{1'b0}};
      sum_p1  <= {OFD_P_W{1'b0}};
      sum_p2  <= {OFD_P_W{1'b0}};
      sum_p16 <= {OFD_P16_W{1'b0}};
    end else if (flush) begin
      sum_c_i <= {OFD_C_W{1'b0}};
      sum_c_q <= {OFD_C_W{1'b0}};
      sum_p1  <= {OFD_P_W{1'b0}};
      sum_p2  <= {OFD_P_W{1'b0}};
      sum_p16 <= {OFD_P16_W{1'b0}};
    end else begin
      if (stage[5] & ofd_add_s0) begin
        sum_c_i <= sum_c_i + ofd_prod_i_ext;
        sum_c_q <= sum_c_q + ofd_prod_q_ext;
      end
      if (stage[8] & ofd_sub_s0) begin
        sum_c_i <= sum_c_i - ofd_prod_i_ext;
        sum_c_q <= sum_c_q - ofd_prod_q_ext;
      end
      if (stage[6] & ofd_add_s0) begin
        sum_p1 <= sum_p1 + ofd_prod_p_ext;
      end
      if (stage[9] & ofd_sub_s0) begin
        sum_p1 <= sum_p1 - ofd_prod_p_ext;
      end
      if (stage[7] & ofd_add_s0) begin
        sum_p2 <= sum_p2 + (ofd_add_far_s0 ? ofd_far_p2 : ofd_prod_p_ext);
      end
      if (stage[10] & ofd_sub_s0) begin
        sum_p2 <= sum_p2 - ofd_prod_p_ext;
      end
      if (stage[6]) begin
        sum_p16 <= sum_p16 + ofd_prod_p16;
      end
      if (stage[7] & ofd_p16_sub_s0) begin
        sum_p16 <= sum_p16 - ofd_prod_p16;
      end
    end
  end

  // TEMPLATE CORRELATION
  // One complex tap a cycle for 16 cycles after every line shift. Step 0 takes tap 15 on the new
  // sample and completes X. Steps 1 to 15 take taps 0 to 14 on the same line, which the next sample
  // shifts down by one, so they form the next sample's X without its newest sample. Step 15 can
  // fall in the cycle of the next shift, which still reads the old line. The steps are started by
  // the shift itself and ignore flush, so the partial sum always belongs to the line.
  reg [3:0] ofd_tmpl_step;
  reg       ofd_tmpl_run;
  reg [3:0] ofd_tmpl_tap;
  reg [3:0] ofd_tmpl_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_tmpl_step <= 4'd0;
      ofd_tmpl_run  <= 1'b0;
    end else if (stage[3]) begin
      ofd_tmpl_step <= 4'd0;
      ofd_tmpl_run  <= 1'b1;
    end else if (ofd_tmpl_run) begin
      ofd_tmpl_step <= ofd_tmpl_step + 1'b1;
      ofd_tmpl_run  <= ofd_tmpl_step != 4'd15;
    end
  end

  always @* begin
    ofd_tmpl_tap = ofd_tmpl_step - 1'b1;
    ofd_tmpl_pos = 4'd15 - ofd_tmpl_step;
    if (ofd_tmpl_step == 4'd0) begin
      ofd_tmpl_pos = 4'd0;
    end
  end

  wire [7:0] ofd_coef = cfg_tmpl[8*ofd_tmpl_tap+:8];
  wire signed [3:0] ofd_coef_i = $signed(ofd_coef[3:0]);
  wire signed [3:0] ofd_coef_q = $signed(ofd_coef[7:4]);
  wire signed [OFD_S_W-1:0] ofd_smp_i = $signed(ofd_tsr_i[{1'b0, ofd_tmpl_pos}]);
  wire signed [OFD_S_W-1:0] ofd_smp_q = $signed(ofd_tsr_q[{1'b0, ofd_tmpl_pos}]);
  wire signed [OFD_TAP_W-2:0] ofd_tp_ii = ofd_coef_i * ofd_smp_i;
  wire signed [OFD_TAP_W-2:0] ofd_tp_qq = ofd_coef_q * ofd_smp_q;
  wire signed [OFD_TAP_W-2:0] ofd_tp_iq = ofd_coef_i * ofd_smp_q;
  wire signed [OFD_TAP_W-2:0] ofd_tp_qi = ofd_coef_q * ofd_smp_i;
  reg signed [OFD_TAP_W-2:0] ofd_tprod_ii;
  reg signed [OFD_TAP_W-2:0] ofd_tprod_qq;
  reg signed [OFD_TAP_W-2:0] ofd_tprod_iq;
  reg signed [OFD_TAP_W-2:0] ofd_tprod_qi;
  reg ofd_tprod_go;
  reg ofd_tprod_last;  // tap 15 on the new sample
  reg ofd_tprod_first;  // tap 0, the start of the next partial sum

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_tprod_ii    <= {(OFD_TAP_W - 1) {1'b0}};
      ofd_tprod_qq    <= {(OFD_TAP_W - 1) {1'b0}};
      ofd_tprod_iq    <= {(OFD_TAP_W - 1) {1'b0}};
      ofd_tprod_qi    <= {(OFD_TAP_W - 1) {1'b0}};
      ofd_tprod_go    <= 1'b0;
      ofd_tprod_last  <= 1'b0;
      ofd_tprod_first <= 1'b0;
    end else begin
      ofd_tprod_go    <= ofd_tmpl_run;
      ofd_tprod_last  <= ofd_tmpl_run & (ofd_tmpl_step == 4'd0);
      ofd_tprod_first <= ofd_tmpl_run & (ofd_tmpl_step == 4'd1);
      if (ofd_tmpl_run) begin
        ofd_tprod_ii <= ofd_tp_ii;
        ofd_tprod_qq <= ofd_tp_qq;
        ofd_tprod_iq <= ofd_tp_iq;
        ofd_tprod_qi <= ofd_tp_qi;
      end
    end
  end

  wire [OFD_X_W-1:0] ofd_tx_ii = {
    {(OFD_X_W - OFD_TAP_W + 1) {ofd_tprod_ii[OFD_TAP_W-2]}}, ofd_tprod_ii
  };
  wire [OFD_X_W-1:0] ofd_tx_qq = {
    {(OFD_X_W - OFD_TAP_W + 1) {ofd_tprod_qq[OFD_TAP_W-2]}}, ofd_tprod_qq
  };
  wire [OFD_X_W-1:0] ofd_tx_iq = {
    {(OFD_X_W - OFD_TAP_W + 1) {ofd_tprod_iq[OFD_TAP_W-2]}}, ofd_tprod_iq
  };
  wire [OFD_X_W-1:0] ofd_tx_qi = {
    {(OFD_X_W - OFD_TAP_W + 1) {ofd_tprod_qi[OFD_TAP_W-2]}}, ofd_tprod_qi
  };
  wire [OFD_X_W-1:0] ofd_tterm_i = ofd_tx_ii + ofd_tx_qq;
  wire [OFD_X_W-1:0] ofd_tterm_q = ofd_tx_iq - ofd_tx_qi;
  reg [OFD_X_W-1:0] ofd_xacc_i;
  reg [OFD_X_W-1:0] ofd_xacc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofd_xacc_i <= {OFD_X_W{1'b0}};
      ofd_xacc_q <= {OFD_X_W{1'b0}};
      xc_i       <= {OFD_X_W{1'b0}};
      xc_q       <= {OFD_X_W{1'b0}};
    end else if (ofd_tprod_go) begin
      if (ofd_tprod_last) begin
        xc_i <= ofd_xacc_i + ofd_tterm_i;
        xc_q <= ofd_xacc_q + ofd_tterm_q;
      end else if (ofd_tprod_first) begin
        ofd_xacc_i <= ofd_tterm_i;
        ofd_xacc_q <= ofd_tterm_q;
      end else begin
        ofd_xacc_i <= ofd_xacc_i + ofd_tterm_i;
        ofd_xacc_q <= ofd_xacc_q + ofd_tterm_q;
      end
    end
  end

endmodule
