// Channelizer output stage: leg delay lines, theta multipliers, event cursor and the five streams.
module gdf_chz_streams #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [             23:0] ts_now,
    input  wire [NUM_CHAINS*10-1:0] theta,
    input  wire                     relock_valid,
    input  wire [             23:0] relock_ts,
    input  wire                     rx_lock,
    input  wire                     rx_lock_kind,
    input  wire [             23:0] rx_lock_ts,
    input  wire [              3:0] rx_lock_num,
    input  wire                     rx_close,
    input  wire                     rx_close_abort,
    input  wire [             23:0] rx_close_ts,
    // The chains run in lockstep, so chain 0 gives every strobe and the
    // strobes of the other chains are only checked by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   NUM_CHAINS-1:0] meas_chain_valid,
    input  wire [   NUM_CHAINS-1:0] w160_valid,
    input  wire [   NUM_CHAINS-1:0] p80_valid,
    input  wire [   NUM_CHAINS-1:0] p40_valid,
    input  wire [   NUM_CHAINS-1:0] p20_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_CHAINS*32-1:0] w160_word,         // chain c at bits [32c+31:32c], Q above I
    input  wire [NUM_CHAINS*32-1:0] p80_word,
    input  wire [NUM_CHAINS*32-1:0] p40_word,
    input  wire [NUM_CHAINS*32-1:0] p20_word,
    input  wire [NUM_CHAINS*32-1:0] s20_word,
    output wire                     meas_valid,
    output wire                     streams_idle,
    output wire                     evq_room,
    output wire                     p20_tvalid,
    input  wire                     p20_tready,
    output wire [            127:0] p20_tdata,
    output wire [             33:0] p20_tuser,
    output wire                     p20_tlast,
    output wire                     s20_tvalid,
    input  wire                     s20_tready,
    output wire [            127:0] s20_tdata,
    output wire [             33:0] s20_tuser,
    output wire                     s20_tlast,
    output wire                     p40_tvalid,
    input  wire                     p40_tready,
    output wire [            127:0] p40_tdata,
    output wire [             33:0] p40_tuser,
    output wire                     p40_tlast,
    output wire                     p80_tvalid,
    input  wire                     p80_tready,
    output wire [            127:0] p80_tdata,
    output wire [             33:0] p80_tuser,
    output wire                     p80_tlast,
    output wire                     w160_tvalid,
    input  wire                     w160_tready,
    output wire [            127:0] w160_tdata,
    output wire [             33:0] w160_tuser,
    output wire                     w160_tlast,
    output wire                     ofdm_en,
    output wire                     dsss_en,
    output wire [              4:0] ovf_inc
);

  // The shared includes hold constants for every unit and for the whole tree.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NC = NUM_CHAINS;
  localparam integer LEG_DATA_W = NC * GDF_LANE_W;
  localparam integer THETA_W = NC * GDF_THETA_W;

  // OUTPUT STAGE TIMING (cycles)
  localparam integer MUL_LAT = 7;  // gdf_chz_theta
  localparam integer TAG_LAT = 2;  // tag register and FIFO write
  localparam integer ALIGN = GDF_DATA_LAT - MUL_LAT - TAG_LAT;
  // Multiplier slot of each leg, so that the 16 beats of 16 cycles never meet.
  localparam integer SKEW_P20 = 0;
  localparam integer SKEW_W160 = 1;
  localparam integer SKEW_P80 = 2;
  localparam integer SKEW_P40 = 4;
  localparam integer SKEW_S20 = 8;
  localparam integer SKEW_MAX = SKEW_S20;
  localparam integer DELAY_P20 = ALIGN - SKEW_P20 - GDF_ADC_LAT - GDF_TREE_LAT_P20;
  localparam integer DELAY_S20 = ALIGN - SKEW_S20 - GDF_ADC_LAT - GDF_TREE_LAT_P20;
  localparam integer DELAY_P40 = ALIGN - SKEW_P40 - GDF_ADC_LAT - GDF_TREE_LAT_P40;
  localparam integer DELAY_P80 = ALIGN - SKEW_P80 - GDF_ADC_LAT - GDF_TREE_LAT_P80;
  localparam integer DELAY_W160 = ALIGN - SKEW_W160 - GDF_ADC_LAT - GDF_TREE_LAT_W160;
  // The theta head leads the unskewed legs by SKEW_MAX, one more cycle for the relock patch.
  localparam integer THETA_DELAY = ALIGN - SKEW_MAX - 1;
  localparam integer MARK_LAT = SKEW_MAX + MUL_LAT;
  localparam integer CURSOR_LAG = GDF_DATA_LAT - TAG_LAT;

  // The chains run in lockstep, so chain 0 gives every strobe.
  assign meas_valid = meas_chain_valid[0];

  // GAIN STROBES
  // The theta multipliers of every chain run in lockstep as well.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NC-1:0] gain_valid;
  wire [NC*3-1:0] gain_leg;
  /* verilator lint_on UNUSEDSIGNAL */

  // DELAY LINES
  wire [GDF_STREAMS-1:0] line_valid;
  wire [LEG_DATA_W-1:0] line_p20;
  wire [LEG_DATA_W-1:0] line_s20;
  wire [LEG_DATA_W-1:0] line_p40;
  wire [LEG_DATA_W-1:0] line_p80;
  wire [LEG_DATA_W-1:0] line_w160;

  gdf_chz_delay #(
      .WIDTH  (LEG_DATA_W),
      .DELAY  (DELAY_P20),
      .SPACING(16)
  ) u_delay_p20 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p20_valid[0]),
      .in_data  (p20_word),
      .out_valid(line_valid[GDF_STREAM_P20]),
      .out_data (line_p20)
  );

  gdf_chz_delay #(
      .WIDTH  (LEG_DATA_W),
      .DELAY  (DELAY_S20),
      .SPACING(16)
  ) u_delay_s20 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p20_valid[0]),
      .in_data  (s20_word),
      .out_valid(line_valid[GDF_STREAM_S20]),
      .out_data (line_s20)
  );

  gdf_chz_delay #(
      .WIDTH  (LEG_DATA_W),
      .DELAY  (DELAY_P40),
      .SPACING(8)
  ) u_delay_p40 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p40_valid[0]),
      .in_data  (p40_word),
      .out_valid(line_valid[GDF_STREAM_P40]),
      .out_data (line_p40)
  );

  gdf_chz_delay #(
      .WIDTH  (LEG_DATA_W),
      .DELAY  (DELAY_P80),
      .SPACING(4)
  ) u_delay_p80 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p80_valid[0]),
      .in_data  (p80_word),
      .out_valid(line_valid[GDF_STREAM_P80]),
      .out_data (line_p80)
  );

  gdf_chz_delay #(
      .WIDTH  (LEG_DATA_W),
      .DELAY  (DELAY_W160),
      .SPACING(2)
  ) u_delay_w160 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w160_valid[0]),
      .in_data  (w160_word),
      .out_valid(line_valid[GDF_STREAM_W160]),
      .out_data (line_w160)
  );

  // DELAYED THETA
  wire    [THETA_W-1:0] head_theta;
  wire                  head_enable;
  wire                  head_relock;
  reg     [THETA_W-1:0] theta_hist  [1:SKEW_MAX];
  integer               hist_index;

  gdf_chz_theta_line #(
      .NUM_CHAINS(NC),
      .DELAY     (THETA_DELAY)
  ) u_theta_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts_now      (ts_now),
      .theta       (theta),
      .enable      (enable),
      .relock_valid(relock_valid),
      .relock_ts   (relock_ts),
      .head_theta  (head_theta),
      .head_enable (head_enable),
      .head_relock (head_relock)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hist_index = 1; hist_index <= SKEW_MAX; hist_index = hist_index + 1) begin
        theta_hist[hist_index] <= {THETA_W{1'b0}};
      end
    end else begin
      theta_hist[1] <= head_theta;
      for (hist_index = 2; hist_index <= SKEW_MAX; hist_index = hist_index + 1) begin
        theta_hist[hist_index] <= theta_hist[hist_index-1];
      end
    end
  end

  // LEG SELECT
  // A leg that leaves its line SKEW cycles early needs the theta of SKEW cycles later.
  reg  [           2:0] mul_leg;
  reg  [LEG_DATA_W-1:0] mul_word;
  reg  [   THETA_W-1:0] mul_theta;
  wire                  mul_valid;

  assign mul_valid = |line_valid;

  always @(*) begin
    case (1'b1)
      line_valid[GDF_STREAM_S20]: begin
        mul_leg   = GDF_STREAM_S20[2:0];
        mul_word  = line_s20;
        mul_theta = head_theta;
      end
      line_valid[GDF_STREAM_P40]: begin
        mul_leg   = GDF_STREAM_P40[2:0];
        mul_word  = line_p40;
        mul_theta = theta_hist[SKEW_MAX-SKEW_P40];
      end
      line_valid[GDF_STREAM_P80]: begin
        mul_leg   = GDF_STREAM_P80[2:0];
        mul_word  = line_p80;
        mul_theta = theta_hist[SKEW_MAX-SKEW_P80];
      end
      line_valid[GDF_STREAM_W160]: begin
        mul_leg   = GDF_STREAM_W160[2:0];
        mul_word  = line_w160;
        mul_theta = theta_hist[SKEW_MAX-SKEW_W160];
      end
      default: begin
        mul_leg   = GDF_STREAM_P20[2:0];
        mul_word  = line_p20;
        mul_theta = theta_hist[SKEW_MAX-SKEW_P20];
      end
    endcase
  end

  // THETA MULTIPLIERS
  wire [LEG_DATA_W-1:0] gain_word;

  genvar chain;
  generate
    for (chain = 0; chain < NC; chain = chain + 1) begin : g_theta
      gdf_chz_theta u_theta (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (mul_valid),
          .in_leg   (mul_leg),
          .in_i     (mul_word[chain*GDF_LANE_W+:GDF_LEG_W]),
          .in_q     (mul_word[chain*GDF_LANE_W+GDF_LEG_W+:GDF_LEG_W]),
          .in_theta (mul_theta[chain*GDF_THETA_W+:GDF_THETA_W]),
          .out_valid(gain_valid[chain]),
          .out_leg  (gain_leg[chain*3+:3]),
          .out_i    (gain_word[chain*GDF_LANE_W+:GDF_LEG_W]),
          .out_q    (gain_word[chain*GDF_LANE_W+GDF_LEG_W+:GDF_LEG_W])
      );
    end
  endgenerate

  // REALIGNMENT
  wire [GDF_STREAMS-1:0] gain_leg_valid;
  wire [GDF_STREAMS-1:0] beat_valid;
  wire [ LEG_DATA_W-1:0] beat_p20;
  wire [ LEG_DATA_W-1:0] beat_s20;
  wire [ LEG_DATA_W-1:0] beat_p40;
  wire [ LEG_DATA_W-1:0] beat_p80;
  wire [ LEG_DATA_W-1:0] beat_w160;

  genvar leg;
  generate
    for (leg = 0; leg < GDF_STREAMS; leg = leg + 1) begin : g_leg_valid
      assign gain_leg_valid[leg] = gain_valid[0] & (gain_leg[2:0] == leg);
    end
  endgenerate

  // The p20 slot has no skew.
  assign beat_valid[GDF_STREAM_P20] = gain_leg_valid[GDF_STREAM_P20];
  assign beat_p20 = gain_word;

  gdf_chz_pipe #(
      .WIDTH (LEG_DATA_W + 1),
      .STAGES(SKEW_S20)
  ) u_align_s20 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({gain_leg_valid[GDF_STREAM_S20], gain_word}),
      .out_data({beat_valid[GDF_STREAM_S20], beat_s20})
  );

  gdf_chz_pipe #(
      .WIDTH (LEG_DATA_W + 1),
      .STAGES(SKEW_P40)
  ) u_align_p40 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({gain_leg_valid[GDF_STREAM_P40], gain_word}),
      .out_data({beat_valid[GDF_STREAM_P40], beat_p40})
  );

  gdf_chz_pipe #(
      .WIDTH (LEG_DATA_W + 1),
      .STAGES(SKEW_P80)
  ) u_align_p80 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({gain_leg_valid[GDF_STREAM_P80], gain_word}),
      .out_data({beat_valid[GDF_STREAM_P80], beat_p80})
  );

  gdf_chz_pipe #(
      .WIDTH (LEG_DATA_W + 1),
      .STAGES(SKEW_W160)
  ) u_align_w160 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({gain_leg_valid[GDF_STREAM_W160], gain_word}),
      .out_data({beat_valid[GDF_STREAM_W160], beat_w160})
  );

  // CURSOR
  wire [   GDF_TS_W-1:0] cursor_ts;
  wire                   cursor_start;
  wire                   cursor_last;
  wire                   cursor_abort;
  wire                   cursor_ofdm;
  wire                   cursor_dsss;
  wire [GDF_RXNUM_W-1:0] cursor_rx_num;
  wire                   cursor_relock;
  wire                   cursor_enable;
  reg                    cursor_enable_prev;
  wire                   cursor_fall;
  wire                   queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   queue_lost;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   rx_open;

  gdf_chz_evq #(
      .CURSOR_LAG(CURSOR_LAG)
  ) u_evq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ts_now        (ts_now),
      .rx_lock       (rx_lock),
      .rx_lock_kind  (rx_lock_kind),
      .rx_lock_ts    (rx_lock_ts),
      .rx_lock_num   (rx_lock_num),
      .rx_close      (rx_close),
      .rx_close_abort(rx_close_abort),
      .rx_close_ts   (rx_close_ts),
      .cursor_ts     (cursor_ts),
      .cursor_start  (cursor_start),
      .cursor_last   (cursor_last),
      .cursor_abort  (cursor_abort),
      .cursor_ofdm   (cursor_ofdm),
      .cursor_dsss   (cursor_dsss),
      .cursor_rx_num (cursor_rx_num),
      .queue_empty   (queue_empty),
      .queue_lost    (queue_lost),
      .queue_room    (evq_room),
      .rx_open       (rx_open),
      .ofdm_en       (ofdm_en),
      .dsss_en       (dsss_en)
  );

  gdf_chz_pipe #(
      .WIDTH (2),
      .STAGES(MARK_LAT)
  ) u_mark_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({head_enable, head_relock}),
      .out_data({cursor_enable, cursor_relock})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_enable_prev <= 1'b0;
    end else begin
      cursor_enable_prev <= cursor_enable;
    end
  end

  assign cursor_fall = cursor_enable_prev & ~cursor_enable;

  // STREAMS
  wire [            GDF_STREAMS-1:0] close_wait;
  wire [ GDF_STREAMS*LEG_DATA_W-1:0] beat_words;
  wire [            GDF_STREAMS-1:0] stream_tvalid;
  wire [            GDF_STREAMS-1:0] stream_tready;
  wire [GDF_STREAMS*GDF_TDATA_W-1:0] stream_tdata;
  wire [GDF_STREAMS*GDF_TUSER_W-1:0] stream_tuser;
  wire [            GDF_STREAMS-1:0] stream_tlast;

  assign beat_words[GDF_STREAM_P20*LEG_DATA_W+:LEG_DATA_W] = beat_p20;
  assign beat_words[GDF_STREAM_S20*LEG_DATA_W+:LEG_DATA_W] = beat_s20;
  assign beat_words[GDF_STREAM_P40*LEG_DATA_W+:LEG_DATA_W] = beat_p40;
  assign beat_words[GDF_STREAM_P80*LEG_DATA_W+:LEG_DATA_W] = beat_p80;
  assign beat_words[GDF_STREAM_W160*LEG_DATA_W+:LEG_DATA_W] = beat_w160;

  assign stream_tready[GDF_STREAM_P20] = p20_tready;
  assign stream_tready[GDF_STREAM_S20] = s20_tready;
  assign stream_tready[GDF_STREAM_P40] = p40_tready;
  assign stream_tready[GDF_STREAM_P80] = p80_tready;
  assign stream_tready[GDF_STREAM_W160] = w160_tready;

  genvar stream;
  generate
    for (stream = 0; stream < GDF_STREAMS; stream = stream + 1) begin : g_out
      gdf_chz_out #(
          .NUM_CHAINS(NC)
      ) u_out (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_chain_mask(cfg_chain_mask),
          .beat_valid    (beat_valid[stream]),
          .beat_data     (beat_words[stream*LEG_DATA_W+:LEG_DATA_W]),
          .cursor_ts     (cursor_ts),
          .cursor_rx_num (cursor_rx_num),
          .cursor_start  (cursor_start),
          .cursor_last   (cursor_last),
          .cursor_abort  (cursor_abort),
          .cursor_relock (cursor_relock),
          .cursor_ofdm   (cursor_ofdm),
          .cursor_dsss   (cursor_dsss),
          .cursor_enable (cursor_enable),
          .cursor_fall   (cursor_fall),
          .close_wait    (close_wait[stream]),
          .tvalid        (stream_tvalid[stream]),
          .tready        (stream_tready[stream]),
          .tdata         (stream_tdata[stream*GDF_TDATA_W+:GDF_TDATA_W]),
          .tuser         (stream_tuser[stream*GDF_TUSER_W+:GDF_TUSER_W]),
          .tlast         (stream_tlast[stream]),
          .ovf_inc       (ovf_inc[stream])
      );
    end
  endgenerate

  assign p20_tvalid = stream_tvalid[GDF_STREAM_P20];
  assign p20_tdata = stream_tdata[GDF_STREAM_P20*GDF_TDATA_W+:GDF_TDATA_W];
  assign p20_tuser = stream_tuser[GDF_STREAM_P20*GDF_TUSER_W+:GDF_TUSER_W];
  assign p20_tlast = stream_tlast[GDF_STREAM_P20];
  assign s20_tvalid = stream_tvalid[GDF_STREAM_S20];
  assign s20_tdata = stream_tdata[GDF_STREAM_S20*GDF_TDATA_W+:GDF_TDATA_W];
  assign s20_tuser = stream_tuser[GDF_STREAM_S20*GDF_TUSER_W+:GDF_TUSER_W];
  assign s20_tlast = stream_tlast[GDF_STREAM_S20];
  assign p40_tvalid = stream_tvalid[GDF_STREAM_P40];
  assign p40_tdata = stream_tdata[GDF_STREAM_P40*GDF_TDATA_W+:GDF_TDATA_W];
  assign p40_tuser = stream_tuser[GDF_STREAM_P40*GDF_TUSER_W+:GDF_TUSER_W];
  assign p40_tlast = stream_tlast[GDF_STREAM_P40];
  assign p80_tvalid = stream_tvalid[GDF_STREAM_P80];
  assign p80_tdata = stream_tdata[GDF_STREAM_P80*GDF_TDATA_W+:GDF_TDATA_W];
  assign p80_tuser = stream_tuser[GDF_STREAM_P80*GDF_TUSER_W+:GDF_TUSER_W];
  assign p80_tlast = stream_tlast[GDF_STREAM_P80];
  assign w160_tvalid = stream_tvalid[GDF_STREAM_W160];
  assign w160_tdata = stream_tdata[GDF_STREAM_W160*GDF_TDATA_W+:GDF_TDATA_W];
  assign w160_tuser = stream_tuser[GDF_STREAM_W160*GDF_TUSER_W+:GDF_TUSER_W];
  assign w160_tlast = stream_tlast[GDF_STREAM_W160];

  // STREAM IDLE
  // An event arriving in this cycle is not queued yet, so it holds idle low itself.
  assign streams_idle = queue_empty & ~rx_open & ~(|close_wait) & ~rx_lock & ~rx_close;

endmodule
