// Saturation, absolute detect, relative rise and loss events.
module gdf_evt #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    clear,
    input  wire [             3:0] cfg_chain_mask,
    input  wire [             1:0] cfg_bw,
    input  wire [             2:0] cfg_primary,
    input  wire [             7:0] cfg_sat_thresh,
    input  wire [             7:0] cfg_clip_win,
    input  wire [            11:0] cfg_det_thresh,
    input  wire [            11:0] cfg_rise_thresh,
    input  wire [             3:0] cfg_rise_one,
    input  wire [            11:0] cfg_loss_thresh,
    input  wire [            15:0] cfg_loss_hold,
    input  wire [            11:0] cfg_nbr_margin,
    input  wire [             4:0] cfg_nbr_hold,
    input  wire [             4:0] cfg_nbr_quiet,
    input  wire [             6:0] cfg_rise_wait,
    input  wire [             7:0] cfg_onset_drop,
    input  wire [             2:0] cfg_onset_wait,
    input  wire                    ign_loss_en,
    input  wire [            11:0] ign_loss_dbm,
    input  wire [NUM_CHAINS*8-1:0] clip_count,
    input  wire                    gain_write,
    input  wire                    settling,
    input  wire                    dc_load,
    input  wire                    short_valid,
    input  wire [             5:0] short_win,
    input  wire [            11:0] p20_dbm,
    input  wire [            11:0] loss_dbm,
    input  wire [            11:0] p20_old_dbm,
    input  wire [            95:0] sub_dbm,
    input  wire                    short_full,
    output wire                    sat,
    output wire                    detect,
    output wire                    rise,
    output wire                    loss,
    output wire                    nbr_block,
    output wire                    nbr_quiet,
    output wire [            11:0] nbr_level,
    output wire                    nbr_take,
    output wire [             3:0] cnt_inc
);

  // The shared includes hold constants for every unit and the power unit's latencies.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_pwr_tab.vh"
  `include "gdf_pwr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DB_W = GDF_DB_W;
  localparam integer SUM_W = GDF_DB_W + 1;
  localparam integer MASK_W = 9;  // clip window + ADC lag
  localparam integer HOLD_W = 16;
  localparam [HOLD_W-1:0] HOLD_MAX = {HOLD_W{1'b1}};
  localparam integer NBR_HOLD_W = 5;
  // The updates in flight in gdf_pwr at a gain write leave it after the write with windows of the
  // old gain, so the rise waits at least two updates beyond the 4 us history.
  localparam integer RISE_WAIT_MIN = 82;
  localparam integer RISE_WAIT_W = 7;
  localparam integer NEAR_W = GDF_DB_W + 2;
  localparam integer ONSET_W = 3;
  localparam integer FLIGHT = PWR_SHORT_LAT;
  localparam integer FLIGHT_W = 5;
  localparam integer LOAD_SPAN = 15;  // updates from a DC load to the first leg sample after it
  localparam integer LOAD_W = 6;
  localparam [DB_W-1:0] DB_MIN = 12'h800;

  wire evt_ok = enable & ~clear;

  // WRITE BLANK
  // The updates in flight at a gain write leave gdf_pwr up to FLIGHT cycles after it with windows
  // of the old gain. After the settle the windows restart, so no window holds both gains.
  reg [FLIGHT_W-1:0] evt_flight_cnt;
  wire evt_write_blank = gain_write | settling | (evt_flight_cnt != {FLIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_flight_cnt <= {FLIGHT_W{1'b0}};
    end else if (gain_write | settling) begin
      evt_flight_cnt <= FLIGHT[FLIGHT_W-1:0];
    end else if (evt_flight_cnt != {FLIGHT_W{1'b0}}) begin
      evt_flight_cnt <= evt_flight_cnt - 1'b1;
    end
  end

  // LOAD BLANK
  // A DC load of gdf_adc steps the conditioned samples without restarting the windows. The step
  // stays in the window until the window holds only leg samples whose oldest tap follows it,
  // that is for the window length plus LOAD_SPAN updates. The blank counts them down.
  reg [LOAD_W-1:0] evt_load_cnt;
  wire [LOAD_W-1:0] evt_win = short_win;
  wire evt_load_blank = dc_load | (evt_load_cnt != {LOAD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_load_cnt <= {LOAD_W{1'b0}};
    end else if (clear) begin
      evt_load_cnt <= {LOAD_W{1'b0}};
    end else if (dc_load) begin
      evt_load_cnt <= evt_win + LOAD_SPAN[LOAD_W-1:0];
    end else if (short_valid & (evt_load_cnt != {LOAD_W{1'b0}})) begin
      evt_load_cnt <= evt_load_cnt - 1'b1;
    end
  end

  // SATURATION MASK
  reg  [MASK_W-1:0] evt_mask_cnt;
  wire              evt_mask = gain_write | settling | (|evt_mask_cnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_mask_cnt <= {MASK_W{1'b0}};
    end else if (clear) begin
      evt_mask_cnt <= {MASK_W{1'b0}};
    end else if (gain_write | settling) begin
      evt_mask_cnt <= {1'b0, cfg_clip_win} + GDF_ADC_LAT[MASK_W-1:0];
    end else if (|evt_mask_cnt) begin
      evt_mask_cnt <= evt_mask_cnt - 1'b1;
    end
  end

  // SATURATION HIT PER CHAIN
  reg [NUM_CHAINS-1:0] evt_clip_hit;
  integer n;

  always @* begin
    for (n = 0; n < NUM_CHAINS; n = n + 1) begin
      evt_clip_hit[n] = cfg_chain_mask[n] & (clip_count[8*n+:8] >= cfg_sat_thresh);
    end
  end

  reg evt_sat_s1;
  reg evt_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_sat_s1 <= 1'b0;
    end else begin
      evt_sat_s1 <= evt_ok & (|evt_clip_hit) & ~evt_mask;
    end
  end

  // RISE WAIT
  // The reference 4 us back must be a window taken after the last gain write, settle and DC load,
  // or a settle transient, a load step and the gain step itself read as a rise.
  reg [RISE_WAIT_W-1:0] evt_rise_wait;
  wire [RISE_WAIT_W-1:0] evt_rise_load = (cfg_rise_wait < RISE_WAIT_MIN[RISE_WAIT_W-1:0]) ?
      RISE_WAIT_MIN[RISE_WAIT_W-1:0] : cfg_rise_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_rise_wait <= RISE_WAIT_MIN[RISE_WAIT_W-1:0];
    end else if (!evt_ok | gain_write | settling | evt_load_blank) begin
      evt_rise_wait <= evt_rise_load;
    end else if (short_valid & (evt_rise_wait != {RISE_WAIT_W{1'b0}})) begin
      evt_rise_wait <= evt_rise_wait - 1'b1;
    end
  end

  // OTHER SUBCHANNELS
  // The highest of up to seven levels is split over both stages, two compares in stage 1 and one
  // in stage 2. Legs outside the channel and the primary read as the lowest value.
  reg [GDF_LEGS-1:0] evt_in_channel;
  reg [GDF_LEGS*DB_W-1:0] evt_other;
  integer j;

  function [DB_W-1:0] db_max;
    input [DB_W-1:0] a;
    input [DB_W-1:0] b;
    begin
      db_max = ($signed(a) > $signed(b)) ? a : b;
    end
  endfunction

  always @* begin
    case (cfg_bw)
      GDF_BW_20: evt_in_channel = 8'h01;
      GDF_BW_40: evt_in_channel = 8'h03;
      GDF_BW_80: evt_in_channel = 8'h0F;
      default:   evt_in_channel = 8'hFF;
    endcase
  end

  always @* begin
    for (j = 0; j < GDF_LEGS; j = j + 1) begin
      evt_other[DB_W*j+:DB_W] = (evt_in_channel[j] & (cfg_primary != j[2:0])) ?
          sub_dbm[DB_W*j+:DB_W] : DB_MIN;
    end
  end

  wire        [  DB_W-1:0] evt_max_01 = db_max(evt_other[0+:DB_W], evt_other[DB_W+:DB_W]);
  wire        [  DB_W-1:0] evt_max_23 = db_max(evt_other[2*DB_W+:DB_W], evt_other[3*DB_W+:DB_W]);
  wire        [  DB_W-1:0] evt_max_45 = db_max(evt_other[4*DB_W+:DB_W], evt_other[5*DB_W+:DB_W]);
  wire        [  DB_W-1:0] evt_max_67 = db_max(evt_other[6*DB_W+:DB_W], evt_other[7*DB_W+:DB_W]);

  // SHORT-WINDOW SAMPLE, STAGE 1
  reg                      evt_valid_s1;
  reg                      evt_full_s1;
  reg                      evt_fresh_s1;
  reg                      evt_qual_s1;
  reg                      evt_ready_s1;
  reg                      evt_det_s1;
  reg                      evt_low_s1;
  reg signed  [ SUM_W-1:0] evt_diff_s1;
  reg signed  [ SUM_W-1:0] evt_ref_s1;
  reg signed  [ SUM_W-1:0] evt_old_ref_s1;
  reg signed  [NEAR_W-1:0] evt_near_ref_s1;
  reg         [      95:0] evt_sub_s1;
  reg         [  DB_W-1:0] evt_low_max_s1;
  reg         [  DB_W-1:0] evt_high_max_s1;

  wire signed [  DB_W-1:0] p20_now = p20_dbm;
  wire signed [  DB_W-1:0] p20_old = p20_old_dbm;
  wire signed [  DB_W-1:0] loss_now = loss_dbm;  // P20 less its part at the ADC zero frequency
  wire signed [  DB_W-1:0] det_thresh = cfg_det_thresh;
  wire signed [  DB_W-1:0] loss_thresh = cfg_loss_thresh;
  wire signed [  DB_W-1:0] ign_thresh = ign_loss_dbm;
  wire signed [  DB_W-1:0] nbr_margin = cfg_nbr_margin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_s1 <= 1'b0;
      evt_full_s1 <= 1'b0;
      evt_fresh_s1 <= 1'b0;
      evt_qual_s1 <= 1'b0;
      evt_ready_s1 <= 1'b0;
      evt_det_s1 <= 1'b0;
      evt_low_s1 <= 1'b0;
      evt_diff_s1 <= {SUM_W{1'b0}};
      evt_ref_s1 <= {SUM_W{1'b0}};
      evt_old_ref_s1 <= {SUM_W{1'b0}};
      evt_near_ref_s1 <= {NEAR_W{1'b0}};
      evt_sub_s1 <= 96'd0;
      evt_low_max_s1 <= DB_MIN;
      evt_high_max_s1 <= DB_MIN;
    end else begin
      evt_valid_s1 <= short_valid & evt_ok;
      if (short_valid) begin
        evt_full_s1 <= short_full;
        evt_fresh_s1 <= ~evt_write_blank;
        evt_qual_s1 <= short_full & ~evt_write_blank & ~evt_load_blank;
        evt_ready_s1 <= ~gain_write & ~settling & (evt_rise_wait == {RISE_WAIT_W{1'b0}});
        evt_det_s1 <= p20_now >= det_thresh;
        evt_low_s1 <= (loss_now < loss_thresh) | (ign_loss_en & (loss_now < ign_thresh));
        evt_diff_s1 <= {p20_now[DB_W-1], p20_now} - {p20_old[DB_W-1], p20_old};
        evt_ref_s1 <= {p20_now[DB_W-1], p20_now} + {nbr_margin[DB_W-1], nbr_margin};
        evt_old_ref_s1 <= {p20_old[DB_W-1], p20_old} + {nbr_margin[DB_W-1], nbr_margin};
        evt_near_ref_s1 <= {{2{p20_old[DB_W-1]}}, p20_old} +
            {{2{nbr_margin[DB_W-1]}}, nbr_margin} - {{(NEAR_W - 8) {1'b0}}, cfg_onset_drop};
        evt_sub_s1 <= sub_dbm;
        evt_low_max_s1 <= db_max(evt_max_01, evt_max_23);
        evt_high_max_s1 <= db_max(evt_max_45, evt_max_67);
      end
    end
  end

  // NEIGHBOUR COMPARE, STAGE 2
  reg [GDF_LEGS-1:0] evt_nbr_hit;
  reg [GDF_LEGS-1:0] evt_old_hit;
  reg [GDF_LEGS-1:0] evt_near_hit;
  reg signed [NEAR_W-1:0] evt_sub_wide;
  integer k;

  always @* begin
    for (k = 0; k < GDF_LEGS; k = k + 1) begin
      evt_sub_wide = {{2{evt_sub_s1[12*k+11]}}, evt_sub_s1[12*k+:12]};
      evt_nbr_hit[k] = evt_in_channel[k] & (cfg_primary != k[2:0]) &
          ($signed(evt_sub_wide[SUM_W-1:0]) > evt_ref_s1);
      evt_old_hit[k] = evt_in_channel[k] & (cfg_primary != k[2:0]) &
          ($signed(evt_sub_wide[SUM_W-1:0]) > evt_old_ref_s1);
      evt_near_hit[k] = evt_in_channel[k] & (cfg_primary != k[2:0]) &
          (evt_sub_wide > evt_near_ref_s1);
    end
  end

  // ONE-CHAIN RISE MARGIN
  // A single chain's window rests on a quarter of the samples of four, so two readings 4 us apart
  // spread further on noise. The rise threshold is raised by cfg_rise_one for that case only.
  reg [2:0] evt_chains;
  integer c;

  always @* begin
    evt_chains = 3'd0;
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin
      evt_chains = evt_chains + {2'd0, cfg_chain_mask[c]};
    end
  end

  wire [3:0] evt_rise_add = (evt_chains == 3'd1) ? cfg_rise_one : 4'd0;
  wire signed [SUM_W-1:0] rise_thresh = {cfg_rise_thresh[DB_W-1], cfg_rise_thresh} +
      {{(SUM_W - 4) {1'b0}}, evt_rise_add};
  wire evt_nbr_now = evt_full_s1 & (|evt_nbr_hit);

  // NEIGHBOUR HOLD
  // The block outlasts the neighbour by NBR_HOLD updates, because the primary window still
  // holds the neighbour's leakage and edge splatter after the neighbour's own window has emptied.
  // A refilling window is too short to start a hold, but it counts one down so that a hold raised
  // before a gain write has ended by the lock decision after it. A neighbour that still leads in
  // the refilling window restarts a running hold, because it may end before the window is full.
  reg [NBR_HOLD_W-1:0] evt_nbr_hold;
  wire evt_nbr_again = ~evt_full_s1 & (|evt_nbr_hit) & (evt_nbr_hold != {NBR_HOLD_W{1'b0}});
  wire evt_nbr_running = (evt_nbr_hold != {NBR_HOLD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_nbr_hold <= {NBR_HOLD_W{1'b0}};
    end else if (!evt_ok) begin
      evt_nbr_hold <= {NBR_HOLD_W{1'b0}};
    end else if (evt_valid_s1) begin
      if (evt_nbr_now | evt_nbr_again) begin
        evt_nbr_hold <= cfg_nbr_hold;
      end else if (evt_nbr_hold != {NBR_HOLD_W{1'b0}}) begin
        evt_nbr_hold <= evt_nbr_hold - 1'b1;
      end
    end
  end

  // A quiet count above the hold acts as the hold.
  wire [NBR_HOLD_W-1:0] evt_quiet_level = (cfg_nbr_quiet >= cfg_nbr_hold) ? {NBR_HOLD_W{1'b0}} :
      cfg_nbr_hold - cfg_nbr_quiet;
  wire evt_nbr = evt_nbr_now | (evt_nbr_hold != {NBR_HOLD_W{1'b0}});
  wire evt_quiet = ~evt_nbr_now & (evt_nbr_hold <= evt_quiet_level);
  wire evt_rise_hit = evt_diff_s1 >= rise_thresh;
  wire evt_old_now = |evt_old_hit;
  wire evt_near_now = |evt_near_hit;

  // ONSET WAIT
  // A neighbour's turn-on splatters into the primary window before its own window has filled,
  // so a rise next to a neighbour that has risen over the primary's reference waits ONSET_WAIT
  // updates, and any guard hit in that time drops it.
  reg [ONSET_W-1:0] evt_onset_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_onset_cnt <= {ONSET_W{1'b0}};
    end else if (!evt_ok) begin
      evt_onset_cnt <= {ONSET_W{1'b0}};
    end else if (evt_valid_s1) begin
      if (evt_nbr | evt_old_now | ~evt_near_now) begin
        evt_onset_cnt <= {ONSET_W{1'b0}};
      end else if (evt_onset_cnt != cfg_onset_wait) begin
        evt_onset_cnt <= evt_onset_cnt + 1'b1;
      end
    end
  end

  wire evt_rise_guard = evt_nbr | evt_old_now | (evt_near_now & (evt_onset_cnt != cfg_onset_wait));

  reg evt_detect_s2;
  reg evt_rise_s2;
  reg evt_nbr_s2;
  reg evt_quiet_s2;
  reg evt_take_s2;  // an update the level rule acts on, outside the write blank
  reg [DB_W-1:0] evt_level_s2;

  wire evt_detect_d = evt_valid_s1 ? evt_det_s1 & evt_qual_s1 & ~evt_nbr : evt_detect_s2;
  wire evt_rise_d = evt_valid_s1 ? evt_rise_hit & evt_qual_s1 & evt_ready_s1 & ~evt_rise_guard :
      evt_rise_s2;
  wire evt_nbr_d = evt_valid_s1 ? evt_nbr : evt_nbr_s2;
  wire evt_quiet_d = evt_valid_s1 ? evt_quiet : evt_quiet_s2;

  // LOSS HOLD
  // A gain write restarts the measurement, because a low verdict taken at the old gain says nothing
  // about the signal at the new one. Loss judges only the windows that detect may use.
  reg evt_below;
  reg [HOLD_W-1:0] evt_hold_cnt;
  reg evt_loss_s2;

  wire evt_arm = evt_valid_s1 & evt_qual_s1 & evt_low_s1;
  wire evt_restart = evt_valid_s1 & evt_qual_s1 & ~evt_low_s1;
  wire evt_count_en = ~settling & short_full & (evt_hold_cnt != HOLD_MAX);
  wire evt_loss_d = ~evt_restart & ~gain_write & evt_below & (evt_hold_cnt >= cfg_loss_hold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_below    <= 1'b0;
      evt_hold_cnt <= {HOLD_W{1'b0}};
    end else if (!evt_ok | evt_restart | gain_write) begin
      evt_below    <= 1'b0;
      evt_hold_cnt <= {HOLD_W{1'b0}};
    end else begin
      if (evt_arm) begin
        evt_below <= 1'b1;
      end
      if (!evt_below) begin
        evt_hold_cnt <= {HOLD_W{1'b0}};
      end else if (evt_count_en) begin
        evt_hold_cnt <= evt_hold_cnt + 1'b1;
      end
    end
  end

  // LEVELS AND COUNTER PULSES
  // A pulse is registered with the level it belongs to, so both rise in the same cycle.
  wire [GDF_EVT_CNT_N-1:0] evt_level = {evt_loss_s2, evt_rise_s2, evt_detect_s2, evt_sat_s2};
  wire [GDF_EVT_CNT_N-1:0] evt_level_d = {evt_loss_d, evt_rise_d, evt_detect_d, evt_sat_s1};
  reg  [GDF_EVT_CNT_N-1:0] evt_inc_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_sat_s2    <= 1'b0;
      evt_detect_s2 <= 1'b0;
      evt_rise_s2   <= 1'b0;
      evt_nbr_s2    <= 1'b0;
      evt_quiet_s2  <= 1'b0;
      evt_take_s2   <= 1'b0;
      evt_level_s2  <= DB_MIN;
      evt_loss_s2   <= 1'b0;
      evt_inc_s2    <= {GDF_EVT_CNT_N{1'b0}};
    end else if (!evt_ok) begin
      evt_sat_s2    <= 1'b0;
      evt_detect_s2 <= 1'b0;
      evt_rise_s2   <= 1'b0;
      evt_nbr_s2    <= 1'b0;
      evt_quiet_s2  <= 1'b0;
      evt_take_s2   <= 1'b0;
      evt_level_s2  <= DB_MIN;
      evt_loss_s2   <= 1'b0;
      evt_inc_s2    <= {GDF_EVT_CNT_N{1'b0}};
    end else begin
      evt_sat_s2    <= evt_sat_s1;
      evt_detect_s2 <= evt_detect_d;
      evt_rise_s2   <= evt_rise_d;
      evt_nbr_s2    <= evt_nbr_d;
      evt_quiet_s2  <= evt_quiet_d;
      evt_take_s2   <= evt_valid_s1 & evt_fresh_s1 & (evt_full_s1 | evt_nbr_running);
      evt_level_s2  <= evt_valid_s1 ? db_max(evt_low_max_s1, evt_high_max_s1) : evt_level_s2;
      evt_loss_s2   <= evt_loss_d;
      evt_inc_s2    <= evt_level_d & ~evt_level;
    end
  end

  assign sat = evt_sat_s2;
  assign detect = evt_detect_s2;
  assign rise = evt_rise_s2;
  assign loss = evt_loss_s2;
  assign nbr_block = evt_nbr_s2;
  assign nbr_quiet = evt_quiet_s2;
  assign nbr_level = evt_level_s2;
  assign nbr_take = evt_take_s2;
  assign cnt_inc = evt_inc_s2;

endmodule
