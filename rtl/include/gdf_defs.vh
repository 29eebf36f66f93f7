// Shared widths, encodings and fixed timing of the receive front end.
// Included inside module bodies, so it carries no include guard.
// Every module sees the whole set, so unused constants are expected here.
/* verilator lint_off UNUSEDPARAM */

// CLOCK AND SAMPLE RATES
localparam integer GDF_CYCLES_PER_US = 320;
localparam integer GDF_CYCLES_PER_S20 = 16;  // one 20 Msps sample
localparam integer GDF_CYCLES_PER_BLOCK = 32;  // power block, 0.1 us

// SAMPLE WIDTHS
localparam integer GDF_ADC_W = 12;
localparam integer GDF_LEG_W = 16;
localparam integer GDF_LANE_W = 2 * GDF_LEG_W;
localparam integer GDF_LEGS = 8;  // 20 MHz subchannels of 160 MHz
localparam integer GDF_MAX_CHAINS = 4;

// TIME
localparam integer GDF_TS_W = 24;
localparam integer GDF_RXNUM_W = 4;

// POWER AND GAIN (dB quantities are signed, 0.25 dB per LSB)
localparam integer GDF_DB_W = 12;
localparam integer GDF_THETA_W = 10;
localparam integer GDF_GAIN_W = 7;
localparam integer GDF_LNA_W = 2;
localparam integer GDF_RHO_W = 8;  // gain index + LNA gain, whole dB, unsigned
localparam integer GDF_CLIPCNT_W = 8;

// FIXED LATENCIES (cycles)
// ADC port to the conditioned sample out of gdf_adc
localparam integer GDF_ADC_LAT = 2;
// ADC port to the output of a measurement 20 MHz leg, for the ADC time of its output centre.
// The centre is 96 cycles before the beat timestamp, the group delay of the prototype rounded up.
localparam integer GDF_MEAS_LAT = 130;
// ADC port to the FIFO input of every data leg: the common latency L
localparam integer GDF_DATA_LAT = 1216;

// BANDWIDTH CODES
localparam [1:0] GDF_BW_20 = 2'd0;
localparam [1:0] GDF_BW_40 = 2'd1;
localparam [1:0] GDF_BW_80 = 2'd2;
localparam [1:0] GDF_BW_160 = 2'd3;

// BAND CODES
localparam GDF_BAND_2G4 = 1'b0;
localparam GDF_BAND_5G = 1'b1;

// STREAMS
localparam integer GDF_STREAMS = 5;
localparam integer GDF_STREAM_P20 = 0;
localparam integer GDF_STREAM_S20 = 1;
localparam integer GDF_STREAM_P40 = 2;
localparam integer GDF_STREAM_P80 = 3;
localparam integer GDF_STREAM_W160 = 4;
localparam integer GDF_TDATA_W = GDF_MAX_CHAINS * GDF_LANE_W;

// TUSER FIELDS
localparam integer GDF_TUSER_TS_LSB = 0;
localparam integer GDF_TUSER_RXNUM_LSB = 24;
localparam integer GDF_TUSER_START = 28;
localparam integer GDF_TUSER_RELOCK = 29;
localparam integer GDF_TUSER_GAP = 30;
localparam integer GDF_TUSER_ABORT = 31;
localparam integer GDF_TUSER_OFDM_EN = 32;
localparam integer GDF_TUSER_DSSS_EN = 33;
localparam integer GDF_TUSER_W = 34;

// RECEIVE STATES
localparam integer GDF_STATE_W = 4;
localparam [3:0] GDF_ST_INIT = 4'd0;
localparam [3:0] GDF_ST_SETTLE = 4'd1;
localparam [3:0] GDF_ST_LISTEN = 4'd2;
localparam [3:0] GDF_ST_COARSE = 4'd3;
localparam [3:0] GDF_ST_FINE = 4'd4;
localparam [3:0] GDF_ST_CLASSIFY = 4'd5;
localparam [3:0] GDF_ST_OFDM_SIG = 4'd6;
localparam [3:0] GDF_ST_RX_HOLD = 4'd7;
localparam [3:0] GDF_ST_DSSS_SFD = 4'd8;
localparam [3:0] GDF_ST_DSSS_HDR = 4'd9;
localparam [3:0] GDF_ST_RIFS = 4'd10;
localparam [3:0] GDF_ST_IGNORE = 4'd11;

// RX_END REASONS
localparam integer GDF_REASON_W = 3;
localparam [2:0] GDF_REASON_END = 3'd0;
localparam [2:0] GDF_REASON_LOSS = 3'd1;
localparam [2:0] GDF_REASON_OBSS = 3'd2;
localparam [2:0] GDF_REASON_SIG_ERR = 3'd3;
localparam [2:0] GDF_REASON_TIMEOUT = 3'd4;
localparam [2:0] GDF_REASON_DISABLE = 3'd5;

// RECEPTION KINDS (stream lock)
localparam GDF_KIND_OFDM = 1'b0;
localparam GDF_KIND_DSSS = 1'b1;

// FEEDBACK REPORT KINDS
localparam integer GDF_FB_KIND_W = 3;
localparam [2:0] GDF_FB_LSIG = 3'd0;
localparam [2:0] GDF_FB_HTSIG = 3'd1;
localparam [2:0] GDF_FB_VHTSIGA = 3'd2;
localparam [2:0] GDF_FB_HESIGA = 3'd3;
localparam [2:0] GDF_FB_HESIGB = 3'd4;
localparam [2:0] GDF_FB_SFD = 3'd5;
localparam [2:0] GDF_FB_HDR = 3'd6;

// FEEDBACK FORMATS
localparam integer GDF_FMT_W = 3;
localparam [2:0] GDF_FMT_LEGACY = 3'd0;
localparam [2:0] GDF_FMT_HT_MF = 3'd1;
localparam [2:0] GDF_FMT_HT_GF = 3'd2;
localparam [2:0] GDF_FMT_VHT = 3'd3;
localparam [2:0] GDF_FMT_HE_SU = 3'd4;
localparam [2:0] GDF_FMT_HE_ER_SU = 3'd5;
localparam [2:0] GDF_FMT_HE_MU = 3'd6;
localparam [2:0] GDF_FMT_DSSS = 3'd7;

localparam integer GDF_COLOR_W = 6;

// COUNTERS
localparam integer GDF_CNT_SAT = 0;
localparam integer GDF_CNT_DETECT = 1;
localparam integer GDF_CNT_RISE = 2;
localparam integer GDF_CNT_LOSS = 3;
localparam integer GDF_CNT_LEGACY = 4;
localparam integer GDF_CNT_HT = 5;
localparam integer GDF_CNT_VHT = 6;
localparam integer GDF_CNT_HE = 7;
localparam integer GDF_CNT_DSSS = 8;
localparam integer GDF_CNT_DSSS_5G = 9;
localparam integer GDF_CNT_WATCHDOG = 10;
localparam integer GDF_CNT_SIG_FAIL = 11;
localparam integer GDF_CNT_TIMEOUT = 12;
localparam integer GDF_CNT_OBSS = 13;
localparam integer GDF_CNT_STALE = 14;
localparam integer GDF_CNT_LATE_RELOCK = 15;
localparam integer GDF_CNT_SAT_STEP3 = 16;
localparam integer GDF_CNT_RX_START = 17;
localparam integer GDF_CNT_RX_ABORT = 18;
localparam integer GDF_CNT_RIFS = 19;
localparam integer GDF_CNT_OVF0 = 20;  // five streams, 20..24
localparam integer GDF_CNT_CLIP0 = 25;  // four chains, 25..28
localparam integer GDF_CNT_INVALID0 = 29;  // four chains, 29..32
localparam integer GDF_CNT_REFUSED = 33;
localparam integer GDF_CNT_SWAP = 34;
localparam integer GDF_CNT_LOCK_DEFER = 35;
localparam integer GDF_CNT_LOCK_LATE = 36;
localparam integer GDF_COUNTERS = 37;
localparam integer GDF_CNT_EXT = 33;  // counters 0..32 are pulsed by the units
localparam integer GDF_EVT_CNT_N = 4;  // 0..3 from gdf_evt
localparam integer GDF_FSM_CNT_LSB = 4;
localparam integer GDF_FSM_CNT_N = 16;  // 4..19 from gdf_fsm
/* verilator lint_on UNUSEDPARAM */
