// Sliding-window power of the ADC and the measurement legs, in dB.
module gdf_pwr #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      enable,
    input  wire                      clear,
    input  wire [               3:0] cfg_chain_mask,
    input  wire [               1:0] cfg_bw,
    input  wire [               2:0] cfg_primary,
    input  wire [               5:0] cfg_short_win,
    input  wire [               5:0] cfg_long_win,
    input  wire [ NUM_CHAINS*12-1:0] cfg_cal,
    input  wire [              23:0] ts_now,
    input  wire [ NUM_CHAINS*12-1:0] adc_i,
    input  wire [ NUM_CHAINS*12-1:0] adc_q,
    input  wire                      meas_valid,
    input  wire [NUM_CHAINS*128-1:0] meas_i,
    input  wire [NUM_CHAINS*128-1:0] meas_q,
    input  wire [  NUM_CHAINS*8-1:0] rho,
    input  wire [    NUM_CHAINS-1:0] settling,
    input  wire [    NUM_CHAINS-1:0] settle_end,
    input  wire                      gain_write,
    input  wire                      gain_init,
    input  wire                      hist_req,
    input  wire [               1:0] hist_bw,
    input  wire [              23:0] hist_ts,
    output wire                      hist_done,
    output wire [ NUM_CHAINS*12-1:0] hist_dbfs,
    output wire [               5:0] short_win,
    output wire                      short_valid,
    output wire [ NUM_CHAINS*12-1:0] adc_dbfs,
    output wire [ NUM_CHAINS*12-1:0] p20_dbfs,
    output wire [              11:0] p20_dbm,
    output wire [              11:0] loss_dbm,
    output wire [              11:0] p20_old_dbm,
    output wire [              95:0] sub_dbm,
    output wire                      short_full,
    output wire [    NUM_CHAINS-1:0] short_fill,
    output wire                      long_valid,
    output wire [              95:0] ed_dbm,
    output wire [              11:0] s40_dbm,
    output wire [              11:0] s80_dbm,
    output wire                      long_full
);

  // The shared include holds constants for every unit. Verilator reports the
  // table functions as hiding those of the converter instances below.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off VARHIDDEN */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_pwr_tab.vh"
  `include "gdf_pwr_defs.vh"
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDPARAM */

  // The ring is shortened by the latency to the first leg sample that holds no ADC sample from
  // before a step, plus two blocks for the block alignment and the pipeline, so a full flush of
  // the ring still lands within one window.
  localparam integer LAT_BLOCKS = (PWR_FILL_LAT + GDF_CYCLES_PER_BLOCK - 1) /
      GDF_CYCLES_PER_BLOCK + 2;
  localparam integer LONG_GUARD_N = GDF_MEAS_LAT - 1;
  localparam integer BLOCK_TS_N = GDF_MEAS_LAT + GDF_CYCLES_PER_S20 / 2;
  localparam integer OLD_DEPTH = 80;  // 4 us of short updates
  localparam [7:0] LONG_GUARD = LONG_GUARD_N[7:0];
  localparam [23:0] BLOCK_TS_BACK = BLOCK_TS_N[23:0];
  localparam integer OLD_LAST_N = OLD_DEPTH - 1;
  localparam [6:0] OLD_LAST = OLD_LAST_N[6:0];
  localparam [11:0] DB_FLOOR = 12'h800;
  localparam [11:0] DB_CEIL = 12'h7FF;
  localparam integer CHAIN_ALL_N = (1 << NUM_CHAINS) - 1;
  localparam [3:0] CHAIN_ALL = CHAIN_ALL_N[3:0];
  localparam integer SIDE_SHORT_W = 4 + 8 + 48;
  localparam [3:0] LOSS_SLOT = 4'd9;
  localparam integer SIDE_LONG_W = 3 + 6 + 1 + 1;

  integer k;

  // CONFIGURATION
  wire [5:0] pwr_win = (cfg_short_win < 6'd4) ? 6'd4 :
      (cfg_short_win > 6'd32) ? 6'd32 : cfg_short_win;
  assign short_win = pwr_win;
  wire [5:0] pwr_long_win = (cfg_long_win < LAT_BLOCKS[5:0] + 6'd2) ? LAT_BLOCKS[5:0] + 6'd2 :
      cfg_long_win;
  wire [5:0] pwr_ring = pwr_long_win - LAT_BLOCKS[5:0];
  wire [3:0] pwr_active = cfg_chain_mask & CHAIN_ALL;
  wire pwr_alternate = (cfg_bw != 2'd0);

  // SCHEDULE
  reg pwr_enable_d;
  reg pwr_seq_run;
  reg [3:0] pwr_seq_index;
  reg [4:0] pwr_short_ptr;

  wire pwr_long_restart = clear || (enable && !pwr_enable_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_enable_d  <= 1'b0;
      pwr_seq_run   <= 1'b0;
      pwr_seq_index <= 4'd0;
      pwr_short_ptr <= 5'd0;
    end else begin
      pwr_enable_d <= enable;
      if (meas_valid) begin
        pwr_seq_run   <= 1'b1;
        pwr_seq_index <= 4'd0;
        pwr_short_ptr <= pwr_short_ptr + 5'd1;
      end else if (pwr_seq_run) begin
        if (pwr_seq_index == 4'd8) begin
          pwr_seq_run <= 1'b0;
        end else begin
          pwr_seq_index <= pwr_seq_index + 4'd1;
        end
      end
    end
  end

  // LONG BLOCK PAIRING
  reg [7:0] pwr_long_guard;
  reg pwr_long_half;
  reg [5:0] pwr_long_count;
  reg [5:0] pwr_long_ptr;
  reg pwr_per_first;
  reg pwr_per_close;
  reg [5:0] pwr_per_count;
  reg [5:0] pwr_per_count_new;
  reg [23:0] pwr_block_ts;

  wire pwr_long_accept = meas_valid && (pwr_long_guard == 8'd0) && !pwr_long_restart;
  wire pwr_long_close = pwr_long_accept && pwr_long_half;
  wire [5:0] pwr_long_count_next = (pwr_long_count >= pwr_ring) ? pwr_ring : pwr_long_count + 6'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_long_guard <= LONG_GUARD;
      pwr_long_half <= 1'b0;
      pwr_long_count <= 6'd0;
      pwr_long_ptr <= 6'd0;
      pwr_per_first <= 1'b0;
      pwr_per_close <= 1'b0;
      pwr_per_count <= 6'd0;
      pwr_per_count_new <= 6'd0;
      pwr_block_ts <= 24'd0;
    end else begin
      if (pwr_long_restart) begin
        pwr_long_guard <= LONG_GUARD;
        pwr_long_half  <= 1'b0;
        pwr_long_count <= 6'd0;
      end else begin
        if (pwr_long_guard != 8'd0) begin
          pwr_long_guard <= pwr_long_guard - 8'd1;
        end
        if (pwr_long_accept) begin
          pwr_long_half <= !pwr_long_half;
        end
        if (pwr_long_close) begin
          pwr_long_count <= pwr_long_count_next;
        end
      end
      if (meas_valid) begin
        pwr_per_first <= pwr_long_accept && !pwr_long_half;
        pwr_per_close <= pwr_long_close;
      end
      if (pwr_long_close) begin
        pwr_long_ptr <= pwr_long_ptr + 6'd1;
        pwr_per_count <= pwr_long_count;
        pwr_per_count_new <= pwr_long_count_next;
        pwr_block_ts <= ts_now - BLOCK_TS_BACK;
      end
    end
  end

  // SETTLES OF ACQUISITION STEPS
  // The write in the cycle after gain_init restores coarse step 0 at INIT, and any other write is a
  // step of an acquisition. Settle cycles take the kind of the latest write, and their groups mark
  // a closing block like the drop of the engines does, one flag for all active chains.
  reg pwr_init_d;
  reg pwr_step_write;  // the latest gain write was an acquisition step
  reg pwr_step_seen;
  reg [PWR_TAINT_LAST-1:0] pwr_step_line;
  reg pwr_per_step;

  wire pwr_step_kind = gain_write ? !pwr_init_d : pwr_step_write;
  wire pwr_step_settling = pwr_step_kind && |(settling & pwr_active[NUM_CHAINS-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_init_d <= 1'b0;
      pwr_step_write <= 1'b1;
      pwr_step_seen <= 1'b0;
      pwr_step_line <= {PWR_TAINT_LAST{1'b0}};
      pwr_per_step <= 1'b0;
    end else begin
      pwr_init_d <= gain_init;
      pwr_step_write <= pwr_step_kind;
      if (meas_valid) begin
        pwr_step_seen <= 1'b0;
        pwr_step_line <= {pwr_step_line[PWR_TAINT_LAST-2:0], pwr_step_seen || pwr_step_settling};
      end else if (pwr_step_settling) begin
        pwr_step_seen <= 1'b1;
      end
      // The line is read before its shift, so group j - i sits at index i - 1.
      if (pwr_long_close) begin
        pwr_per_step <= |pwr_step_line[PWR_TAINT_LAST-1:PWR_TAINT_FIRST-1];
      end
    end
  end

  // ENGINES
  wire [NUM_CHAINS-1:0] eng_short_valid;
  wire [NUM_CHAINS*4-1:0] eng_short_index;
  wire [NUM_CHAINS*12-1:0] eng_short_db;
  wire [NUM_CHAINS-1:0] eng_short_zero;
  wire [NUM_CHAINS-1:0] eng_short_fill;
  wire [NUM_CHAINS-1:0] eng_short_full;
  wire [NUM_CHAINS-1:0] eng_long_valid;
  wire [NUM_CHAINS*3-1:0] eng_long_index;
  wire [NUM_CHAINS*12-1:0] eng_long_db;
  wire [NUM_CHAINS-1:0] eng_long_zero;
  wire [NUM_CHAINS-1:0] eng_long_empty;
  wire [NUM_CHAINS-1:0] eng_hist_wr;
  wire [NUM_CHAINS*84-1:0] eng_hist_word;

  genvar gchain;
  generate
    for (gchain = 0; gchain < NUM_CHAINS; gchain = gchain + 1) begin : g_engine
      gdf_pwr_engine u_engine (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .cfg_win      (pwr_win),
          .cfg_ring     (pwr_ring),
          .cfg_primary  (cfg_primary),
          .cfg_alternate(pwr_alternate),
          .meas_valid   (meas_valid),
          .leg_i        (meas_i[128*gchain+:128]),
          .leg_q        (meas_q[128*gchain+:128]),
          .adc_i        (adc_i[12*gchain+:12]),
          .adc_q        (adc_q[12*gchain+:12]),
          .rho          (rho[8*gchain+:8]),
          .settling     (settling[gchain]),
          .settle_end   (settle_end[gchain]),
          .seq_valid    (pwr_seq_run),
          .seq_index    (pwr_seq_index),
          .short_ptr    (pwr_short_ptr),
          .long_restart (pwr_long_restart),
          .long_first   (pwr_per_first),
          .long_close   (pwr_per_close),
          .long_ptr     (pwr_long_ptr),
          .long_count   (pwr_per_count),
          .short_valid  (eng_short_valid[gchain]),
          .short_index  (eng_short_index[4*gchain+:4]),
          .short_db     (eng_short_db[12*gchain+:12]),
          .short_zero   (eng_short_zero[gchain]),
          .short_fill   (eng_short_fill[gchain]),
          .short_full   (eng_short_full[gchain]),
          .long_valid   (eng_long_valid[gchain]),
          .long_index   (eng_long_index[3*gchain+:3]),
          .long_db      (eng_long_db[12*gchain+:12]),
          .long_zero    (eng_long_zero[gchain]),
          .long_empty   (eng_long_empty[gchain]),
          .hist_wr      (eng_hist_wr[gchain]),
          .hist_word    (eng_hist_word[84*gchain+:84])
      );
    end
  endgenerate

  // RHO OF THE UPDATE
  // The short terms are referred with the rho of the meas_valid cycle, the gain of the samples in
  // the window. A gain write later in the update belongs to the next one, whose window it empties.
  // The loss terms enter in m + 18, after the next meas_valid, so they take a second copy.
  reg [NUM_CHAINS*8-1:0] pwr_update_rho;
  reg [NUM_CHAINS*8-1:0] pwr_loss_rho;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_update_rho <= {(NUM_CHAINS * 8) {1'b0}};
      pwr_loss_rho   <= {(NUM_CHAINS * 8) {1'b0}};
    end else if (meas_valid) begin
      pwr_update_rho <= rho;
      pwr_loss_rho   <= pwr_update_rho;
    end
  end

  // COMBINER INPUTS
  function automatic [17:0] pwr_term;
    input [11:0] db;
    input [7:0] gain;
    input [11:0] cal;
    input use_gain;
    reg signed [13:0] value;
    begin
      value = $signed({{2{db[11]}}, db}) + $signed({{2{cal[11]}}, cal}) -
          (use_gain ? $signed({4'd0, gain, 2'd0}) : 14'sd0);
      pwr_term = {value, 4'd0};
    end
  endfunction

  // The loss terms follow the ADC stream in a tenth slot, which keeps the side band of the ADC
  // stream, because the commit reads its full flags from that slot.
  wire pwr_sc_loss = (eng_short_index[3:0] == LOSS_SLOT);
  wire [NUM_CHAINS*8-1:0] pwr_sc_rho = pwr_sc_loss ? pwr_loss_rho : pwr_update_rho;

  reg pwr_sc_valid;
  reg [71:0] pwr_sc_term;
  reg [3:0] pwr_sc_nz;
  reg [3:0] pwr_sc_include;
  reg [SIDE_SHORT_W-1:0] pwr_sc_side;
  reg pwr_lc_valid;
  reg [71:0] pwr_lc_term;
  reg [3:0] pwr_lc_nz;
  reg [3:0] pwr_lc_include;
  reg [SIDE_LONG_W-1:0] pwr_lc_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_sc_valid <= 1'b0;
      pwr_sc_term <= 72'd0;
      pwr_sc_nz <= 4'd0;
      pwr_sc_include <= 4'd0;
      pwr_sc_side <= {SIDE_SHORT_W{1'b0}};
      pwr_lc_valid <= 1'b0;
      pwr_lc_term <= 72'd0;
      pwr_lc_nz <= 4'd0;
      pwr_lc_include <= 4'd0;
      pwr_lc_side <= {SIDE_LONG_W{1'b0}};
    end else begin
      pwr_sc_valid <= eng_short_valid[0];
      pwr_lc_valid <= eng_long_valid[0];
      pwr_sc_term <= 72'd0;
      pwr_sc_nz <= 4'd0;
      pwr_sc_include <= 4'd0;
      if (!pwr_sc_loss) begin
        pwr_sc_side <= {SIDE_SHORT_W{1'b0}};
      end
      pwr_lc_term <= 72'd0;
      pwr_lc_nz <= 4'd0;
      pwr_lc_include <= 4'd0;
      pwr_lc_side <= {SIDE_LONG_W{1'b0}};
      pwr_sc_side[3:0] <= eng_short_index[3:0];
      pwr_lc_side[2:0] <= eng_long_index[2:0];
      pwr_lc_side[8:3] <= pwr_per_count_new;
      pwr_lc_side[9] <= |(pwr_active[NUM_CHAINS-1:0] & ~eng_long_empty);
      pwr_lc_side[10] <= pwr_per_step;
      for (k = 0; k < NUM_CHAINS; k = k + 1) begin
        pwr_sc_term[18*k+:18] <= pwr_term(
            eng_short_db[12*k+:12], pwr_sc_rho[8*k+:8], cfg_cal[12*k+:12], 1'b1
        );
        pwr_sc_nz[k] <= !eng_short_zero[k];
        pwr_sc_include[k] <= pwr_active[k] && eng_short_fill[k];
        if (!pwr_sc_loss) begin
          pwr_sc_side[4+k] <= eng_short_fill[k];
          pwr_sc_side[8+k] <= eng_short_full[k];
          pwr_sc_side[12+12*k+:12] <= eng_short_db[12*k+:12];
        end
        pwr_lc_term[18*k+:18] <= pwr_term(
            eng_long_db[12*k+:12], rho[8*k+:8], cfg_cal[12*k+:12], 1'b0
        );
        pwr_lc_nz[k] <= !eng_long_zero[k];
        pwr_lc_include[k] <= pwr_active[k] && !eng_long_empty[k];
      end
    end
  end

  // SHORT COMBINER
  wire pwr_sco_valid;
  wire [11:0] pwr_sco_db;
  wire [SIDE_SHORT_W-1:0] pwr_sco_side;

  gdf_pwr_comb #(
      .SIDE_W(SIDE_SHORT_W)
  ) u_short_comb (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pwr_sc_valid),
      .in_term   (pwr_sc_term),
      .in_nz     (pwr_sc_nz),
      .in_include(pwr_sc_include),
      .in_side   (pwr_sc_side),
      .out_valid (pwr_sco_valid),
      .out_db    (pwr_sco_db),
      .out_side  (pwr_sco_side)
  );

  // SHORT STAGING
  wire [3:0] pwr_sco_index = pwr_sco_side[3:0];
  reg [11:0] pwr_sub_stage[0:GDF_LEGS-1];
  reg [11:0] pwr_p20_stage;
  reg [47:0] pwr_p20_dbfs_stage;
  reg [47:0] pwr_adc_stage;
  reg [3:0] pwr_fill_stage;
  reg [3:0] pwr_meas_full_stage;
  reg pwr_commit;  // the loss mean leaves the combiner in this cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        pwr_sub_stage[k] <= DB_FLOOR;
      end
      pwr_p20_stage <= DB_FLOOR;
      pwr_p20_dbfs_stage <= 48'd0;
      pwr_adc_stage <= 48'd0;
      pwr_fill_stage <= 4'd0;
      pwr_meas_full_stage <= 4'd0;
      pwr_commit <= 1'b0;
    end else begin
      pwr_commit <= pwr_sco_valid && (pwr_sco_index == 4'd8);
      if (pwr_sco_valid) begin
        if (pwr_sco_index < 4'd8) begin
          pwr_sub_stage[pwr_sco_index[2:0]] <= pwr_sco_db;
        end
        if (pwr_sco_index == {1'b0, cfg_primary}) begin
          pwr_p20_stage <= pwr_sco_db;
          pwr_p20_dbfs_stage <= pwr_sco_side[59:12];
        end
        if (pwr_sco_index == 4'd0) begin
          pwr_fill_stage <= pwr_sco_side[7:4];
          pwr_meas_full_stage <= pwr_sco_side[11:8];
        end
        if (pwr_sco_index == 4'd8) begin
          pwr_adc_stage <= pwr_sco_side[59:12];
        end
      end
    end
  end

  // P20 HISTORY RING
  reg [6:0] pwr_old_ptr;
  reg [6:0] pwr_old_count;
  wire [11:0] pwr_old_rd_data;
  wire pwr_old_rd = pwr_sco_valid && (pwr_sco_index == 4'd0);
  wire pwr_update_full;

  // An update from a window that is not full is stored as the largest value, so that no rise can
  // be taken against it 4 us later.
  wire [11:0] pwr_old_wr_data = pwr_update_full ? pwr_p20_stage : DB_CEIL;

  gdf_ram_1r1w #(
      .DEPTH (128),
      .WIDTH (12),
      .ADDR_W(7)
  ) u_old_ring (
      .clk    (clk),
      .wr_en  (pwr_commit),
      .wr_addr(pwr_old_ptr),
      .wr_data(pwr_old_wr_data),
      .rd_en  (pwr_old_rd),
      .rd_addr(pwr_old_ptr),
      .rd_data(pwr_old_rd_data)
  );

  // SHORT OUTPUTS
  reg pwr_short_valid_q;
  // Sized for four chains; the layout build with fewer chains reads only its own lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [47:0] pwr_adc_dbfs_q;
  reg [47:0] pwr_p20_dbfs_q;
  reg [3:0] pwr_short_fill_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [11:0] pwr_p20_dbm_q;
  reg [11:0] pwr_loss_dbm_q;
  reg [11:0] pwr_p20_old_q;
  reg [95:0] pwr_sub_dbm_q;
  reg pwr_short_full_q;

  reg [4:0] pwr_restart_age;  // cycles since the last clear or settle end, saturating

  // An update committed up to PWR_COMMIT_LAT cycles after a clear had its meas_valid before the
  // clear, so it is stored and reported as not full. A settle end restarts the windows of its
  // chain in the same way, and is treated alike, because with a settle count shorter than the
  // pipeline the window in flight was measured at the gain before the write.
  wire pwr_settle_restart = |(settle_end & pwr_active[NUM_CHAINS-1:0]);
  wire pwr_restart = clear || pwr_settle_restart;
  wire pwr_restart_recent = pwr_restart || (pwr_restart_age < PWR_COMMIT_LAT[4:0]);
  wire [3:0] pwr_chain_full = pwr_meas_full_stage & pwr_sco_side[11:8];
  assign pwr_update_full = ((pwr_chain_full & pwr_active) == pwr_active) && !pwr_restart_recent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_restart_age <= 5'h1F;
    end else if (pwr_restart) begin
      pwr_restart_age <= 5'd0;
    end else if (pwr_restart_age != 5'h1F) begin
      pwr_restart_age <= pwr_restart_age + 5'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_old_ptr <= 7'd0;
      pwr_old_count <= 7'd0;
      pwr_short_valid_q <= 1'b0;
      pwr_adc_dbfs_q <= {4{DB_FLOOR}};
      pwr_p20_dbfs_q <= {4{DB_FLOOR}};
      pwr_p20_dbm_q <= DB_FLOOR;
      pwr_loss_dbm_q <= DB_FLOOR;
      pwr_p20_old_q <= DB_CEIL;
      pwr_sub_dbm_q <= {8{DB_FLOOR}};
      pwr_short_full_q <= 1'b0;
      pwr_short_fill_q <= 4'd0;
    end else begin
      pwr_short_valid_q <= pwr_commit;
      if (clear) begin
        pwr_old_count <= 7'd0;
      end else if (pwr_commit && (pwr_old_count != OLD_DEPTH[6:0])) begin
        pwr_old_count <= pwr_old_count + 7'd1;
      end
      if (pwr_commit) begin
        pwr_old_ptr <= (pwr_old_ptr == OLD_LAST) ? 7'd0 : pwr_old_ptr + 7'd1;
        pwr_adc_dbfs_q <= pwr_adc_stage;
        pwr_p20_dbfs_q <= pwr_p20_dbfs_stage;
        pwr_p20_dbm_q <= pwr_p20_stage;
        pwr_loss_dbm_q <= pwr_sco_db;
        pwr_p20_old_q <= (pwr_old_count == OLD_DEPTH[6:0]) ? pwr_old_rd_data : DB_CEIL;
        for (k = 0; k < GDF_LEGS; k = k + 1) begin
          pwr_sub_dbm_q[12*k+:12] <= pwr_sub_stage[k];
        end
        pwr_short_fill_q <= pwr_fill_stage;
        pwr_short_full_q <= pwr_update_full;
      end else if (pwr_restart) begin
        pwr_short_full_q <= 1'b0;
      end
    end
  end

  // LONG COMBINER
  wire pwr_lco_valid;
  wire [11:0] pwr_lco_db;
  wire [SIDE_LONG_W-1:0] pwr_lco_side;

  gdf_pwr_comb #(
      .SIDE_W(SIDE_LONG_W)
  ) u_long_comb (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pwr_lc_valid),
      .in_term   (pwr_lc_term),
      .in_nz     (pwr_lc_nz),
      .in_include(pwr_lc_include),
      .in_side   (pwr_lc_side),
      .out_valid (pwr_lco_valid),
      .out_db    (pwr_lco_db),
      .out_side  (pwr_lco_side)
  );

  // LONG STAGING
  reg [11:0] pwr_ed_stage[0:GDF_LEGS-1];
  reg [5:0] pwr_count_stage;
  reg pwr_counted_stage;  // an active chain has a counted block
  reg pwr_step_stage;  // the block was dropped for an acquisition step
  reg pwr_sec_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < GDF_LEGS; k = k + 1) begin
        pwr_ed_stage[k] <= DB_FLOOR;
      end
      pwr_count_stage <= 6'd0;
      pwr_counted_stage <= 1'b0;
      pwr_step_stage <= 1'b0;
      pwr_sec_start <= 1'b0;
    end else begin
      pwr_sec_start <= pwr_lco_valid && (pwr_lco_side[2:0] == 3'd7);
      if (pwr_lco_valid) begin
        pwr_ed_stage[pwr_lco_side[2:0]] <= pwr_lco_db;
        if (pwr_lco_side[2:0] == 3'd7) begin
          pwr_count_stage <= pwr_lco_side[8:3];
          pwr_counted_stage <= pwr_lco_side[9];
          pwr_step_stage <= pwr_lco_side[10];
        end
      end
    end
  end

  // SECONDARY SUMS
  // Two log-adds serve the three sums of a long update. In the sec_start cycle they take the low
  // and high pairs of the S80 half, in the next cycle the first takes the S40 pair, and three
  // cycles after sec_start the second adds the two pair sums. The ED legs hold for 24 cycles
  // after sec_start, and the S40 pair is chosen with the primary of the sec_start cycle.
  reg [5:0] pwr_sec_delay;  // cycles since sec_start
  reg [2:0] pwr_s40_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_s40_base_q <= 3'd0;
    end else if (pwr_sec_start) begin
      pwr_s40_base_q <= (cfg_primary ^ 3'd2) & 3'd6;
    end
  end

  wire [2:0] pwr_s80_base = (cfg_primary ^ 3'd4) & 3'd4;
  wire pwr_sec_take_s40 = pwr_sec_delay[0];
  wire pwr_sec_take_top = pwr_sec_delay[2];
  wire [2:0] pwr_sec_a_index = pwr_sec_take_s40 ? pwr_s40_base_q : pwr_s80_base;
  wire [2:0] pwr_sec_b_index = pwr_sec_take_s40 ? pwr_s40_base_q | 3'd1 : pwr_s80_base | 3'd1;
  wire [11:0] pwr_sec_a = pwr_ed_stage[pwr_sec_a_index];
  wire [11:0] pwr_sec_b = pwr_ed_stage[pwr_sec_b_index];
  wire [11:0] pwr_s80_c = pwr_ed_stage[pwr_s80_base|3'd2];
  wire [11:0] pwr_s80_d = pwr_ed_stage[pwr_s80_base|3'd3];
  wire [17:0] pwr_pair_sum;
  wire pwr_pair_nz;
  wire [17:0] pwr_hi_sum;
  wire pwr_hi_nz;

  gdf_pwr_ladd u_sec_pair (
      .clk   (clk),
      .rst_n (rst_n),
      .a     ({{2{pwr_sec_a[11]}}, pwr_sec_a, 4'd0}),
      .a_nz  (pwr_sec_a != DB_FLOOR),
      .b     ({{2{pwr_sec_b[11]}}, pwr_sec_b, 4'd0}),
      .b_nz  (pwr_sec_b != DB_FLOOR),
      .sum   (pwr_pair_sum),
      .sum_nz(pwr_pair_nz)
  );

  gdf_pwr_ladd u_sec_hi (
      .clk   (clk),
      .rst_n (rst_n),
      .a     (pwr_sec_take_top ? pwr_pair_sum : {{2{pwr_s80_c[11]}}, pwr_s80_c, 4'd0}),
      .a_nz  (pwr_sec_take_top ? pwr_pair_nz : pwr_s80_c != DB_FLOOR),
      .b     (pwr_sec_take_top ? pwr_hi_sum : {{2{pwr_s80_d[11]}}, pwr_s80_d, 4'd0}),
      .b_nz  (pwr_sec_take_top ? pwr_hi_nz : pwr_s80_d != DB_FLOOR),
      .sum   (pwr_hi_sum),
      .sum_nz(pwr_hi_nz)
  );

  function automatic [11:0] pwr_round;
    input [17:0] value;
    input nz;
    reg signed [18:0] rounded;
    begin
      rounded = ($signed({value[17], value}) + 19'sd8) >>> 4;
      if (!nz || (rounded < -19'sd2048)) begin
        pwr_round = DB_FLOOR;
      end else if (rounded > 19'sd2047) begin
        pwr_round = 12'h7ff;
      end else begin
        pwr_round = rounded[11:0];
      end
    end
  endfunction

  // LONG OUTPUTS
  reg [11:0] pwr_s40_hold;
  reg pwr_long_valid_q;
  reg [95:0] pwr_ed_dbm_q;
  reg [11:0] pwr_s40_q;
  reg [11:0] pwr_s80_q;
  reg pwr_long_full_q;
  reg [11:0] pwr_refill_cnt;  // cycles since the last long restart, saturating
  reg [5:0] pwr_step_age;  // blocks since the last one dropped for an acquisition step, saturating

  // The ring is shorter than the window by the measurement latency, so the ring refills before a
  // whole window of samples under the new configuration exists. Full also waits for that window.
  // The count reads the cycles since the restart as of the long_valid cycle, one ahead of the
  // cycle that decides the flag, so a restart loads 2 and reset loads 1.
  wire pwr_refill_done = pwr_refill_cnt >= {1'b0, pwr_long_win, 5'd0};

  // A whole window whose every block was dropped for INIT settles keeps the last outputs and the
  // full flag, so the gain restore does not read as a refilling window. A block dropped for an
  // acquisition step anywhere in the window lets it fall to busy, because a signal has arrived.
  wire pwr_window_whole = (pwr_count_stage == pwr_ring) && (pwr_long_count == pwr_ring) &&
      pwr_refill_done;
  wire pwr_init_only = !pwr_step_stage && (pwr_step_age >= pwr_ring - 6'd1);
  wire pwr_long_hold = enable && !pwr_long_restart && pwr_long_full_q && pwr_window_whole &&
      !pwr_counted_stage && pwr_init_only;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_refill_cnt <= 12'd1;
    end else if (pwr_long_restart) begin
      pwr_refill_cnt <= 12'd2;
    end else if (pwr_refill_cnt != 12'hFFF) begin
      pwr_refill_cnt <= pwr_refill_cnt + 12'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_sec_delay <= 6'd0;
      pwr_s40_hold <= DB_FLOOR;
      pwr_long_valid_q <= 1'b0;
      pwr_ed_dbm_q <= {8{DB_FLOOR}};
      pwr_s40_q <= DB_FLOOR;
      pwr_s80_q <= DB_FLOOR;
      pwr_long_full_q <= 1'b0;
      pwr_step_age <= 6'd63;
    end else begin
      pwr_sec_delay <= {pwr_sec_delay[4:0], pwr_sec_start};
      if (pwr_sec_delay[3]) begin
        pwr_s40_hold <= pwr_round(pwr_pair_sum, pwr_pair_nz);
      end
      pwr_long_valid_q <= pwr_sec_delay[5];
      if (pwr_sec_delay[5] && !pwr_long_hold) begin
        for (k = 0; k < GDF_LEGS; k = k + 1) begin
          pwr_ed_dbm_q[12*k+:12] <= pwr_ed_stage[k];
        end
        pwr_s40_q <= pwr_s40_hold;
        pwr_s80_q <= pwr_round(pwr_hi_sum, pwr_hi_nz);
      end
      if (pwr_sec_delay[5]) begin
        pwr_step_age <= pwr_step_stage ? 6'd0 : (pwr_step_age == 6'd63) ? 6'd63 :
            pwr_step_age + 6'd1;
      end
      if (!enable || pwr_long_restart) begin
        pwr_long_full_q <= 1'b0;
      end else if (pwr_sec_delay[5]) begin
        // A block closed before a long restart is still in flight for up to 37 cycles after it and
        // carries the old count, so the live count must be full as well.
        pwr_long_full_q <= pwr_window_whole && (pwr_counted_stage || pwr_long_hold);
      end
    end
  end

  // RELOCK HISTORY
  wire pwr_hist_busy;

  gdf_pwr_hist #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_hist (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(pwr_long_restart),
      .wr     (eng_hist_wr[0]),
      .wr_word(eng_hist_word),
      .wr_ts  (pwr_block_ts),
      .req    (hist_req),
      .req_bw (hist_bw),
      .req_ts (hist_ts),
      .done   (hist_done),
      .dbfs   (hist_dbfs),
      .busy   (pwr_hist_busy)
  );

  // OUTPUTS
  assign short_valid = pwr_short_valid_q;
  assign adc_dbfs = pwr_adc_dbfs_q[NUM_CHAINS*12-1:0];
  assign p20_dbfs = pwr_p20_dbfs_q[NUM_CHAINS*12-1:0];
  assign p20_dbm = pwr_p20_dbm_q;
  assign loss_dbm = pwr_loss_dbm_q;
  assign p20_old_dbm = pwr_p20_old_q;
  assign sub_dbm = pwr_sub_dbm_q;
  assign short_full = pwr_short_full_q;
  assign short_fill = pwr_short_fill_q[NUM_CHAINS-1:0];
  assign long_valid = pwr_long_valid_q;
  assign ed_dbm = pwr_ed_dbm_q;
  assign s40_dbm = pwr_s40_q;
  assign s80_dbm = pwr_s80_q;
  assign long_full = pwr_long_full_q;

  // The history answer is signalled by its own pulse, and the engines run in lockstep.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pwr_unused = ^{pwr_hist_busy, eng_short_valid, eng_long_valid, eng_hist_wr, eng_short_index,
      eng_long_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
