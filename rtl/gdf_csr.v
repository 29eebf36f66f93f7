// APB4 register block with program and active configuration copies and counters.
module gdf_csr #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rst_done,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 11:0] paddr,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire [ 23:0] ts_now,
    output wire         commit_pending,
    input  wire         swap,
    input  wire [ 32:0] cnt_inc,
    input  wire         lock_defer_inc,
    input  wire         lock_late_inc,
    input  wire [  3:0] st_state,
    input  wire [  3:0] st_rx_num,
    input  wire         st_rx_open,
    input  wire         st_settled,
    input  wire         st_ofdm_en,
    input  wire         st_dsss_en,
    input  wire         st_pd_busy,
    input  wire [ 27:0] st_gain_index,
    input  wire [  7:0] st_lna_state,
    input  wire [ 39:0] st_theta,
    input  wire [ 47:0] st_adc_dbfs,
    input  wire [ 47:0] st_p20_dbfs,
    input  wire [ 11:0] st_p20_dbm,
    input  wire [ 95:0] st_ed_dbm,
    input  wire         st_cca_primary,
    input  wire [  7:0] st_cca_bitmap,
    input  wire [  2:0] st_cca_sec,
    input  wire [  4:0] st_ovf,
    output wire         cfg_enable,
    output wire [  3:0] cfg_chain_mask,
    output wire [  1:0] cfg_bw,
    output wire         cfg_band,
    output wire [  2:0] cfg_primary,
    output wire         cfg_rifs_en,
    output wire         cfg_track_en,
    output wire         cfg_color_en,
    output wire         cfg_obss_en,
    output wire         cfg_dsss_en,
    output wire [  5:0] cfg_bss_color,
    output wire         cfg_dc_en,
    output wire         cfg_dc_acq,
    output wire [  3:0] cfg_dc_shift,
    output wire [  7:0] cfg_clip_win,
    output wire [  7:0] cfg_sat_thresh,
    output wire [  9:0] cfg_settle,
    output wire [ 31:0] cfg_lna_gain,
    output wire [ 27:0] cfg_step_index,
    output wire [  7:0] cfg_step_lna,
    output wire [ 47:0] cfg_cal,
    output wire [  5:0] cfg_short_win,
    output wire [  5:0] cfg_long_win,
    output wire [ 11:0] cfg_det_thresh,
    output wire [ 11:0] cfg_rise_thresh,
    output wire [ 11:0] cfg_loss_thresh,
    output wire [ 15:0] cfg_loss_hold,
    output wire [ 11:0] cfg_nbr_margin,
    output wire [ 11:0] cfg_ta,
    output wire [ 11:0] cfg_td,
    output wire [  5:0] cfg_loop_n,
    output wire [  7:0] cfg_loop_dev,
    output wire [  3:0] cfg_loop_large,
    output wire [  3:0] cfg_loop_small,
    output wire [  5:0] cfg_ofd_win,
    output wire [  5:0] cfg_ofd_plateau,
    output wire [  3:0] cfg_ofd_peaks,
    output wire [  7:0] cfg_ofd_thresh,
    output wire [  7:0] cfg_ofd_xthresh,
    output wire [127:0] cfg_ofd_tmpl,
    output wire [  7:0] cfg_dss_thresh,
    output wire [  3:0] cfg_dss_syms,
    output wire [ 19:0] cfg_wdog,
    output wire [ 19:0] cfg_sig_to,
    output wire [ 19:0] cfg_sfd_to,
    output wire [ 19:0] cfg_hdr_to,
    output wire [ 23:0] cfg_ign_max,
    output wire [ 11:0] cfg_rifs_range,
    output wire [ 11:0] cfg_rifs_wait,
    output wire [ 15:0] cfg_flush,
    output wire [ 15:0] cfg_decode_max,
    output wire [ 11:0] cfg_ed_thresh,
    output wire [  7:0] cfg_cca_hyst,
    output wire [ 11:0] cfg_s20_thresh,
    output wire [ 11:0] cfg_s40_thresh,
    output wire [ 11:0] cfg_s80_thresh,
    output wire [ 11:0] cfg_obss_thresh,
    output wire [  4:0] cfg_nbr_hold,
    output wire [  4:0] cfg_nbr_quiet,
    output wire [  2:0] cfg_onset_wait,
    output wire [  6:0] cfg_rise_wait,
    output wire [  7:0] cfg_onset_drop,
    output wire [  7:0] cfg_ign_drop,
    output wire [  7:0] cfg_cap_margin,
    output wire [ 11:0] cfg_lock_deadline,
    output wire [  7:0] cfg_hist_wait,
    output wire [  3:0] cfg_dc_acq_len,
    output wire [  4:0] cfg_fine_wait,
    output wire [  4:0] cfg_rifs_win,
    output wire [  4:0] cfg_tmpl_miss
);
  // The shared includes hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW = GDF_CFG_WORDS;
  localparam integer CNT_W = 32;
  localparam [4:0] CHAINS_PRESENT = (5'd1 << NUM_CHAINS) - 5'd1;
  localparam [3:0] REGION_LOW = 4'h0;
  localparam [3:0] REGION_CFG = 4'h1;
  localparam [3:0] REGION_CNT = 4'h2;
  localparam [3:0] REGION_ACT = 4'h3;
  localparam [5:0] LOW_LAST = 6'd23;  // ED_POWER[7]

  // APB DECODE
  wire             csr_unused_ok = &{1'b0, pprot, paddr[1:0]};  // ignored by the map
  wire             csr_access = psel & penable & rst_done;  // data copy of the reset release
  wire             csr_wr = csr_access & pwrite;
  wire [      3:0] csr_region = paddr[11:8];
  wire [      5:0] csr_index = paddr[7:2];
  wire [     31:0] csr_byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  wire             csr_low_hit = (csr_region == REGION_LOW) & (csr_index <= LOW_LAST);
  wire             csr_cfg_hit = (csr_region == REGION_CFG) & (csr_index < CW[5:0]);
  wire             csr_cnt_hit = (csr_region == REGION_CNT) & (csr_index < GDF_COUNTERS[5:0]);
  wire             csr_act_hit = (csr_region == REGION_ACT) & (csr_index < CW[5:0]);
  wire             csr_mapped = csr_low_hit | csr_cfg_hit | csr_cnt_hit | csr_act_hit;

  wire             csr_wr_ctrl = csr_wr & pstrb[0] & (paddr[11:2] == GDF_REG_CTRL[11:2]);
  wire             csr_wr_status = csr_wr & pstrb[0] & (paddr[11:2] == GDF_REG_STATUS[11:2]);
  wire             csr_wr_cfg = csr_wr & csr_cfg_hit;
  wire             csr_commit_wr = csr_wr_ctrl & pwdata[GDF_CTRL_COMMIT];
  wire             csr_cnt_clear = csr_wr_ctrl & pwdata[GDF_CTRL_CNT_CLEAR];

  // PROGRAM AND ACTIVE COPIES
  wire [CW*32-1:0] csr_prog;
  wire [CW*32-1:0] csr_act;
  genvar w;

  generate
    for (w = 0; w < CW; w = w + 1) begin : g_cfg
      localparam [31:0] RESET = GDF_CFG_RESET[32*w+:32];
      localparam [31:0] MASK = GDF_CFG_MASK[32*w+:32];
      wire [31:0] write_mask = csr_byte_mask & MASK;
      reg  [31:0] prog_q;
      reg  [31:0] act_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prog_q <= RESET;
        end else if (csr_wr_cfg && csr_index == w) begin
          prog_q <= (prog_q & ~write_mask) | (pwdata & write_mask);
        end
      end

      // The swap copies the program value held before any same-cycle write.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_q <= RESET;
        end else if (swap) begin
          act_q <= prog_q;
        end
      end

      assign csr_prog[32*w+:32] = prog_q;
      assign csr_act[32*w+:32]  = act_q;
    end
  endgenerate

  // COMMIT CHECK
  function automatic mode_valid;
    input [31:0] mode;
    reg [3:0] chains;
    reg [1:0] bw;
    reg [2:0] primary;
    reg       primary_ok;
    begin
      chains = mode[GDF_MODE_CHAIN_MASK_LSB+:4];
      bw = mode[GDF_MODE_BW_LSB+:2];
      primary = mode[GDF_MODE_PRIMARY_LSB+:3];
      case (bw)
        GDF_BW_20: primary_ok = primary == 3'd0;
        GDF_BW_40: primary_ok = primary[2:1] == 2'd0;
        GDF_BW_80: primary_ok = ~primary[2];
        default:   primary_ok = 1'b1;
      endcase
      mode_valid = (|(chains & CHAINS_PRESENT[3:0])) & ~(bw[1] & (mode[GDF_MODE_BAND] == GDF_BAND_2G4)) &
          primary_ok;
    end
  endfunction

  wire [31:0] csr_prog_mode = csr_prog[32*GDF_CW_MODE+:32];
  wire [31:0] csr_mode_wmask = csr_byte_mask & GDF_MSK_MODE;
  wire [31:0] csr_mode_merged = (csr_prog_mode & ~csr_mode_wmask) | (pwdata & csr_mode_wmask);
  wire        csr_mode_wr = csr_wr_cfg & (csr_index == GDF_CW_MODE[5:0]);
  wire        csr_prog_ok = mode_valid(csr_prog_mode);
  wire        csr_merged_ok = mode_valid(csr_mode_merged);

  reg         csr_pending;
  wire        csr_accept = csr_commit_wr & csr_prog_ok;
  wire        csr_withdraw = csr_pending & ~swap & csr_mode_wr & ~csr_merged_ok;
  wire        csr_refused = (csr_commit_wr & ~csr_prog_ok) | csr_withdraw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pending <= 1'b0;
    end else if (swap) begin
      csr_pending <= csr_accept;
    end else if (csr_accept) begin
      csr_pending <= 1'b1;
    end else if (csr_withdraw) begin
      csr_pending <= 1'b0;
    end
  end

  // CONTROL
  reg csr_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable <= 1'b0;
    end else if (csr_wr_ctrl) begin
      csr_enable <= pwdata[GDF_CTRL_ENABLE];
    end
  end

  // STICKY STATUS
  reg  [6:0] csr_sticky;  // REFUSED, SWAPPED, OVF[4:0] at STATUS bits 7:1
  wire [6:0] csr_sticky_set = {st_ovf, swap, csr_refused};
  wire [6:0] csr_sticky_clr = csr_wr_status ? pwdata[7:1] : 7'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sticky <= 7'd0;
    end else begin
      csr_sticky <= (csr_sticky & ~csr_sticky_clr) | csr_sticky_set;
    end
  end

  // TIMESTAMP
  reg [GDF_TS_W-1:0] csr_ts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ts <= {GDF_TS_W{1'b0}};
    end else begin
      csr_ts <= csr_ts + 1'b1;
    end
  end

  // COUNTERS
  wire [GDF_COUNTERS*CNT_W-1:0] csr_count;

  gdf_csr_cnt #(
      .COUNT(GDF_COUNTERS),
      .WIDTH(CNT_W)
  ) u_cnt (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(csr_cnt_clear),
      .inc  ({lock_late_inc, lock_defer_inc, swap, csr_refused, cnt_inc}),
      .count(csr_count)
  );

  // STATUS CAPTURE
  reg [31:0] csr_rx_status_q;
  reg [31:0] csr_cca_status_q;
  reg [11:0] csr_p20_dbm_q;
  reg [27:0] csr_index_q;
  reg [ 7:0] csr_lna_q;
  reg [39:0] csr_theta_q;
  reg [47:0] csr_adc_dbfs_q;
  reg [47:0] csr_p20_dbfs_q;
  reg [95:0] csr_ed_dbm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rx_status_q  <= 32'd0;
      csr_cca_status_q <= 32'd1 << GDF_CCAS_PRIMARY;
      csr_p20_dbm_q    <= 12'd0;
      csr_index_q      <= 28'd0;
      csr_lna_q        <= 8'd0;
      csr_theta_q      <= 40'd0;
      csr_adc_dbfs_q   <= 48'd0;
      csr_p20_dbfs_q   <= 48'd0;
      csr_ed_dbm_q     <= 96'd0;
    end else begin
      csr_rx_status_q <= {
        19'd0, st_pd_busy, st_dsss_en, st_ofdm_en, st_settled, st_rx_open, st_rx_num, st_state
      };
      csr_cca_status_q <= {16'd0, st_cca_bitmap, 4'd0, st_cca_sec, st_cca_primary};
      csr_p20_dbm_q <= st_p20_dbm;
      csr_index_q <= st_gain_index;
      csr_lna_q <= st_lna_state;
      csr_theta_q <= st_theta;
      csr_adc_dbfs_q <= st_adc_dbfs;
      csr_p20_dbfs_q <= st_p20_dbfs;
      csr_ed_dbm_q <= st_ed_dbm;
    end
  end

  // READ MUX
  reg  [31:0] csr_low_data;
  wire [ 1:0] csr_chain = csr_index[1:0];
  wire        csr_chain_ok = {1'b0, csr_chain} < NUM_CHAINS[2:0];

  always @* begin
    csr_low_data = 32'd0;
    case (csr_index[5:2])
      4'd0: begin
        case (csr_index[1:0])
          2'd0: csr_low_data = GDF_ID_VALUE;
          2'd1: csr_low_data = GDF_VERSION_VALUE;
          2'd2: csr_low_data = {29'd0, 1'b0, csr_pending, csr_enable};
          default: csr_low_data = {24'd0, csr_sticky, csr_pending};
        endcase
      end
      4'd1: begin
        case (csr_index[1:0])
          2'd0: csr_low_data = csr_rx_status_q;
          2'd1: csr_low_data = {8'd0, csr_ts};
          2'd2: csr_low_data = csr_cca_status_q;
          default: csr_low_data = {20'd0, csr_p20_dbm_q};
        endcase
      end
      4'd2: begin
        if (csr_chain_ok) begin
          csr_low_data = {
            6'd0,
            csr_theta_q[10*csr_chain+:10],
            6'd0,
            csr_lna_q[2*csr_chain+:2],
            1'b0,
            csr_index_q[7*csr_chain+:7]
          };
        end
      end
      4'd3: begin
        if (csr_chain_ok) begin
          csr_low_data = {
            4'd0, csr_p20_dbfs_q[12*csr_chain+:12], 4'd0, csr_adc_dbfs_q[12*csr_chain+:12]
          };
        end
      end
      4'd4, 4'd5: csr_low_data = {20'd0, csr_ed_dbm_q[12*csr_index[2:0]+:12]};
      default: csr_low_data = 32'd0;
    endcase
  end

  reg [31:0] csr_rdata;

  always @* begin
    case (1'b1)
      csr_low_hit: csr_rdata = csr_low_data;
      csr_cfg_hit: csr_rdata = csr_prog[32*csr_index+:32];
      csr_cnt_hit: csr_rdata = csr_count[32*csr_index+:32];
      csr_act_hit: csr_rdata = csr_act[32*csr_index+:32];
      default: csr_rdata = 32'd0;
    endcase
  end

  assign prdata = (csr_access & ~pwrite) ? csr_rdata : 32'd0;
  assign pready = csr_access;
  assign pslverr = csr_access & ~csr_mapped;

  // OUTPUTS
  assign ts_now = csr_ts;
  assign commit_pending = csr_pending;
  assign cfg_enable = csr_enable;


  assign cfg_chain_mask = csr_act[32*GDF_CW_MODE+GDF_MODE_CHAIN_MASK_LSB+:4];
  assign cfg_bw = csr_act[32*GDF_CW_MODE+GDF_MODE_BW_LSB+:2];
  assign cfg_band = csr_act[32*GDF_CW_MODE+GDF_MODE_BAND];
  assign cfg_primary = csr_act[32*GDF_CW_MODE+GDF_MODE_PRIMARY_LSB+:3];
  assign cfg_dsss_en = csr_act[32*GDF_CW_MODE+GDF_MODE_DSSS_EN];
  assign cfg_rifs_en = csr_act[32*GDF_CW_MODE+GDF_MODE_RIFS_EN];
  assign cfg_track_en = csr_act[32*GDF_CW_MODE+GDF_MODE_TRACK_EN];
  assign cfg_color_en = csr_act[32*GDF_CW_MODE+GDF_MODE_COLOR_EN];
  assign cfg_obss_en = csr_act[32*GDF_CW_MODE+GDF_MODE_OBSS_EN];
  assign cfg_bss_color = csr_act[32*GDF_CW_MODE+GDF_MODE_BSS_COLOR_LSB+:6];

  assign cfg_dc_en = csr_act[32*GDF_CW_ADC+GDF_ADC_DC_EN];
  assign cfg_dc_acq = csr_act[32*GDF_CW_ADC+GDF_ADC_DC_ACQ];
  assign cfg_dc_shift = csr_act[32*GDF_CW_ADC+GDF_ADC_DC_SHIFT_LSB+:4];
  assign cfg_clip_win = csr_act[32*GDF_CW_ADC+GDF_ADC_CLIP_WIN_LSB+:8];
  assign cfg_sat_thresh = csr_act[32*GDF_CW_ADC+GDF_ADC_SAT_THRESH_LSB+:8];

  assign cfg_settle = csr_act[32*GDF_CW_RFIC+:10];
  assign cfg_lna_gain = csr_act[32*GDF_CW_LNA_GAIN+:32];

  genvar s;

  generate
    for (s = 0; s < 4; s = s + 1) begin : g_step
      assign cfg_step_index[7*s+:7] = csr_act[32*(GDF_CW_STEP0+s)+GDF_STEP_INDEX_LSB+:7];
      assign cfg_step_lna[2*s+:2] = csr_act[32*(GDF_CW_STEP0+s)+GDF_STEP_LNA_LSB+:2];
      assign cfg_cal[12*s+:12] = csr_act[32*(GDF_CW_CAL0+s)+:12];
      assign cfg_ofd_tmpl[32*s+:32] = csr_act[32*(GDF_CW_TEMPLATE0+s)+:32];
    end
  endgenerate

  assign cfg_short_win = csr_act[32*GDF_CW_WINDOW+GDF_LO_FIELD_LSB+:6];
  assign cfg_long_win = csr_act[32*GDF_CW_WINDOW+GDF_WINDOW_LONG_LSB+:6];
  assign cfg_det_thresh = csr_act[32*GDF_CW_DETECT+GDF_LO_FIELD_LSB+:12];
  assign cfg_rise_thresh = csr_act[32*GDF_CW_DETECT+GDF_HI_FIELD_LSB+:12];
  assign cfg_loss_thresh = csr_act[32*GDF_CW_LOSS+GDF_LO_FIELD_LSB+:12];
  assign cfg_loss_hold = csr_act[32*GDF_CW_LOSS+GDF_HI_FIELD_LSB+:16];
  assign cfg_nbr_margin = csr_act[32*GDF_CW_NEIGHBOR+:12];
  assign cfg_ta = csr_act[32*GDF_CW_TARGET+GDF_LO_FIELD_LSB+:12];
  assign cfg_td = csr_act[32*GDF_CW_TARGET+GDF_HI_FIELD_LSB+:12];

  assign cfg_loop_n = csr_act[32*GDF_CW_LOOP+GDF_LOOP_N_LSB+:6];
  assign cfg_loop_dev = csr_act[32*GDF_CW_LOOP+GDF_LOOP_DEV_LSB+:8];
  assign cfg_loop_large = csr_act[32*GDF_CW_LOOP+GDF_LOOP_LARGE_LSB+:4];
  assign cfg_loop_small = csr_act[32*GDF_CW_LOOP+GDF_LOOP_SMALL_LSB+:4];

  assign cfg_ofd_win = csr_act[32*GDF_CW_OFDM+GDF_OFDM_WIN_LSB+:6];
  assign cfg_ofd_plateau = csr_act[32*GDF_CW_OFDM+GDF_OFDM_PLATEAU_LSB+:6];
  assign cfg_ofd_peaks = csr_act[32*GDF_CW_OFDM+GDF_OFDM_PEAKS_LSB+:4];
  assign cfg_ofd_thresh = csr_act[32*GDF_CW_OFDM+GDF_OFDM_THRESH_LSB+:8];
  assign cfg_ofd_xthresh = csr_act[32*GDF_CW_OFDM_X+:8];
  assign cfg_dss_thresh = csr_act[32*GDF_CW_DSSS+GDF_DSSS_THRESH_LSB+:8];
  assign cfg_dss_syms = csr_act[32*GDF_CW_DSSS+GDF_DSSS_SYMS_LSB+:4];

  assign cfg_wdog = csr_act[32*GDF_CW_WATCHDOG+:20];
  assign cfg_sig_to = csr_act[32*GDF_CW_SIG_TIMEOUT+:20];
  assign cfg_sfd_to = csr_act[32*GDF_CW_SFD_TIMEOUT+:20];
  assign cfg_hdr_to = csr_act[32*GDF_CW_HDR_TIMEOUT+:20];
  assign cfg_ign_max = csr_act[32*GDF_CW_IGNORE_MAX+:24];
  assign cfg_rifs_range = csr_act[32*GDF_CW_RIFS+GDF_LO_FIELD_LSB+:12];
  assign cfg_rifs_wait = csr_act[32*GDF_CW_RIFS+GDF_HI_FIELD_LSB+:12];
  assign cfg_flush = csr_act[32*GDF_CW_FLUSH+:16];
  assign cfg_decode_max = csr_act[32*GDF_CW_DECODE+:16];

  assign cfg_ed_thresh = csr_act[32*GDF_CW_CCA_ED+GDF_LO_FIELD_LSB+:12];
  assign cfg_cca_hyst = csr_act[32*GDF_CW_CCA_ED+GDF_CCA_ED_HYST_LSB+:8];
  assign cfg_s20_thresh = csr_act[32*GDF_CW_CCA_SEC+GDF_LO_FIELD_LSB+:12];
  assign cfg_s40_thresh = csr_act[32*GDF_CW_CCA_SEC+GDF_HI_FIELD_LSB+:12];
  assign cfg_s80_thresh = csr_act[32*GDF_CW_CCA_SEC80+:12];
  assign cfg_obss_thresh = csr_act[32*GDF_CW_OBSS_PD+:12];

  assign cfg_nbr_hold = csr_act[32*GDF_CW_GUARD+GDF_GUARD_NBR_HOLD_LSB+:5];
  assign cfg_nbr_quiet = csr_act[32*GDF_CW_GUARD+GDF_GUARD_NBR_QUIET_LSB+:5];
  assign cfg_onset_wait = csr_act[32*GDF_CW_GUARD+GDF_GUARD_ONSET_WAIT_LSB+:3];
  assign cfg_rise_wait = csr_act[32*GDF_CW_GUARD+GDF_GUARD_RISE_WAIT_LSB+:7];
  assign cfg_onset_drop = csr_act[32*GDF_CW_MARGIN+GDF_MARGIN_ONSET_DROP_LSB+:8];
  assign cfg_ign_drop = csr_act[32*GDF_CW_MARGIN+GDF_MARGIN_IGN_DROP_LSB+:8];
  assign cfg_cap_margin = csr_act[32*GDF_CW_MARGIN+GDF_MARGIN_CAP_MARGIN_LSB+:8];
  assign cfg_lock_deadline = csr_act[32*GDF_CW_LOCK_TIME+GDF_LOCK_TIME_DEADLINE_LSB+:12];
  assign cfg_hist_wait = csr_act[32*GDF_CW_LOCK_TIME+GDF_LOCK_TIME_HIST_WAIT_LSB+:8];
  assign cfg_dc_acq_len = csr_act[32*GDF_CW_DC_ACQ_LEN+:4];
  assign cfg_fine_wait = csr_act[32*GDF_CW_SAMPLES+GDF_SAMPLES_FINE_WAIT_LSB+:5];
  assign cfg_rifs_win = csr_act[32*GDF_CW_SAMPLES+GDF_SAMPLES_RIFS_WIN_LSB+:5];
  assign cfg_tmpl_miss = csr_act[32*GDF_CW_SAMPLES+GDF_SAMPLES_TMPL_MISS_LSB+:5];

endmodule
