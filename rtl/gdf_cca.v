// Clear-channel assessment per 20 MHz subchannel.
module gdf_cca (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        clear,
    input  wire [ 1:0] cfg_bw,
    input  wire [ 2:0] cfg_primary,
    input  wire [11:0] cfg_ed_thresh,
    input  wire [ 7:0] cfg_cca_hyst,
    input  wire [11:0] cfg_s20_thresh,
    input  wire [11:0] cfg_s40_thresh,
    input  wire [11:0] cfg_s80_thresh,
    input  wire        long_valid,
    input  wire [95:0] ed_dbm,
    input  wire [11:0] s40_dbm,
    input  wire [11:0] s80_dbm,
    input  wire        long_full,
    input  wire        pd_busy,
    output wire        primary_busy,
    output wire [ 7:0] ed_bitmap,
    output wire        sec20_busy,
    output wire        sec40_busy,
    output wire        sec80_busy
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DB_W = GDF_DB_W;
  localparam integer DIFF_W = GDF_DB_W + 1;
  localparam integer HYST_W = GDF_DB_W + 2;
  localparam integer STATES = GDF_LEGS + 3;  // eight subchannels, s20, s40, s80
  localparam integer ST_S20 = GDF_LEGS;
  localparam integer ST_S40 = GDF_LEGS + 1;
  localparam integer ST_S80 = GDF_LEGS + 2;

  wire cca_ok = enable & ~clear;

  // POWER AND THRESHOLD PER STATE
  reg [STATES*DB_W-1:0] cca_power;
  reg [STATES*DB_W-1:0] cca_thresh;
  integer k;

  always @* begin
    for (k = 0; k < GDF_LEGS; k = k + 1) begin
      cca_power[DB_W*k+:DB_W]  = ed_dbm[DB_W*k+:DB_W];
      cca_thresh[DB_W*k+:DB_W] = cfg_ed_thresh;
    end
    cca_power[DB_W*ST_S20+:DB_W]  = ed_dbm[DB_W*{cfg_primary[2:1], ~cfg_primary[0]}+:DB_W];
    cca_thresh[DB_W*ST_S20+:DB_W] = cfg_s20_thresh;
    cca_power[DB_W*ST_S40+:DB_W]  = s40_dbm;
    cca_thresh[DB_W*ST_S40+:DB_W] = cfg_s40_thresh;
    cca_power[DB_W*ST_S80+:DB_W]  = s80_dbm;
    cca_thresh[DB_W*ST_S80+:DB_W] = cfg_s80_thresh;
  end

  // DIFFERENCE TO THRESHOLD, STAGE 1
  reg                         cca_valid_s1;
  reg     [STATES*DIFF_W-1:0] cca_diff_s1;
  integer                     i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cca_valid_s1 <= 1'b0;
      cca_diff_s1  <= {(STATES * DIFF_W) {1'b0}};
    end else begin
      cca_valid_s1 <= long_valid & long_full & cca_ok;
      if (long_valid) begin
        for (i = 0; i < STATES; i = i + 1) begin
          cca_diff_s1[DIFF_W*i+:DIFF_W] <=
              $signed({cca_power[DB_W*i+DB_W-1], cca_power[DB_W*i+:DB_W]}) -
              $signed({cca_thresh[DB_W*i+DB_W-1], cca_thresh[DB_W*i+:DB_W]});
        end
      end
    end
  end

  // HYSTERESIS, STAGE 2
  reg     [STATES-1:0] cca_state_s2;
  reg                  cca_fresh_s2;
  reg     [STATES-1:0] cca_state_d;
  reg     [HYST_W-1:0] cca_low_sum;
  wire    [HYST_W-1:0] cca_hyst = {{(HYST_W - 8) {1'b0}}, cfg_cca_hyst};
  integer              j;

  always @* begin
    for (j = 0; j < STATES; j = j + 1) begin
      cca_low_sum = {cca_diff_s1[DIFF_W*j+DIFF_W-1], cca_diff_s1[DIFF_W*j+:DIFF_W]} + cca_hyst;
      if (!cca_diff_s1[DIFF_W*j+DIFF_W-1]) begin
        cca_state_d[j] = 1'b1;
      end else if (cca_low_sum[HYST_W-1]) begin
        cca_state_d[j] = 1'b0;
      end else begin
        cca_state_d[j] = cca_state_s2[j];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cca_state_s2 <= {STATES{1'b0}};
      cca_fresh_s2 <= 1'b0;
    end else if (!cca_ok | !long_full) begin
      cca_state_s2 <= {STATES{1'b0}};
      cca_fresh_s2 <= 1'b0;
    end else if (cca_valid_s1) begin
      cca_state_s2 <= cca_state_d;
      cca_fresh_s2 <= 1'b1;
    end
  end

  // OUTPUTS
  reg  [GDF_LEGS-1:0] cca_in_channel;
  wire                cca_force = ~cca_ok | ~long_full | ~cca_fresh_s2;
  wire                cca_has_s20 = cfg_bw != GDF_BW_20;
  wire                cca_has_s40 = cfg_bw[1];
  wire                cca_has_s80 = cfg_bw == GDF_BW_160;
  wire [GDF_LEGS-1:0] cca_ed_state = cca_state_s2[GDF_LEGS-1:0];

  always @* begin
    case (cfg_bw)
      GDF_BW_20: cca_in_channel = 8'h01;
      GDF_BW_40: cca_in_channel = 8'h03;
      GDF_BW_80: cca_in_channel = 8'h0F;
      default:   cca_in_channel = 8'hFF;
    endcase
  end

  reg                cca_primary_s3;
  reg [GDF_LEGS-1:0] cca_bitmap_s3;
  reg                cca_sec20_s3;
  reg                cca_sec40_s3;
  reg                cca_sec80_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cca_primary_s3 <= 1'b1;
      cca_bitmap_s3  <= {GDF_LEGS{1'b0}};
      cca_sec20_s3   <= 1'b0;
      cca_sec40_s3   <= 1'b0;
      cca_sec80_s3   <= 1'b0;
    end else if (cca_force) begin
      cca_primary_s3 <= 1'b1;
      cca_bitmap_s3  <= cca_in_channel;
      cca_sec20_s3   <= cca_has_s20;
      cca_sec40_s3   <= cca_has_s40;
      cca_sec80_s3   <= cca_has_s80;
    end else begin
      cca_primary_s3 <= cca_ed_state[cfg_primary] | pd_busy;
      cca_bitmap_s3  <= cca_ed_state & cca_in_channel;
      cca_sec20_s3   <= cca_state_s2[ST_S20] & cca_has_s20;
      cca_sec40_s3   <= cca_state_s2[ST_S40] & cca_has_s40;
      cca_sec80_s3   <= cca_state_s2[ST_S80] & cca_has_s80;
    end
  end

  assign primary_busy = cca_primary_s3;
  assign ed_bitmap = cca_bitmap_s3;
  assign sec20_busy = cca_sec20_s3;
  assign sec40_busy = cca_sec40_s3;
  assign sec80_busy = cca_sec80_s3;

endmodule
