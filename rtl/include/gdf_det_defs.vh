// Shared constants of the OFDM and DSSS detectors.
// Included inside module bodies, so it carries no include guard.

// SETTLE MASK
// Step error of the measurement legs above -20 dB of the step, from scripts/meas_step_span.py.
localparam integer DET_STEP_PRE = 41;  // output centre before the first new-gain sample
localparam integer DET_STEP_POST = 39;  // output centre after it
localparam integer DET_LEAD = GDF_MEAS_LAT - DET_STEP_PRE;  // first event to first tainted arrival
localparam integer DET_TAIL = GDF_MEAS_LAT + DET_STEP_POST + 1;  // last event to last tainted arrival
localparam integer DET_SPAN_W = 9;
localparam integer DET_FRESH = 15;  // restart to first event, cycles, that blanks the lead
localparam integer DET_RUN_W = 7;
localparam [DET_RUN_W-1:0] DET_RUN_MAX = 7'd127;

// SCHEDULE
localparam integer DET_STAGES = 18;  // cycles 0 to 17 after meas_valid

// OFDM WIDTHS
localparam integer OFD_LAG = 16;
localparam integer OFD_TAPS = 16;
localparam integer OFD_S_W = 16;  // referred sample
localparam integer OFD_PROD_W = 32;  // one real product
localparam integer OFD_C_W = 39;  // per-chain lag sum
localparam integer OFD_P_W = 37;  // per-chain power sums
localparam integer OFD_P16_W = 36;
localparam integer OFD_X_W = 25;
localparam integer OFD_TAP_W = 21;  // one template tap product
localparam integer OFD_WIN_W = 6;
localparam integer OFD_HIST = 63;
localparam integer OFD_RAM_AW = 7;
localparam integer OFD_RAM_DEPTH = 128;
localparam integer OFD_SCALE_W = 16;  // mantissa operand
localparam integer OFD_SHIFT_W = 5;

// OFDM COMBINE
localparam integer OFD_CS_W = 41;
localparam integer OFD_PS_W = 39;
localparam integer OFD_P16S_W = 38;
localparam integer OFD_X2_W = 49;
localparam integer OFD_NORM_P = 16;  // plateau operands after normalizing
localparam integer OFD_NORM_X = 18;  // template power after normalizing
localparam integer OFD_ET_W = 12;
localparam integer OFD_KX_W = 20;
localparam integer OFD_RUN_W = 6;
localparam integer OFD_CHAIN_W = 4;
localparam integer OFD_AGE_W = 5;
localparam [OFD_AGE_W-1:0] OFD_AGE_MAX = 5'd31;
localparam [OFD_AGE_W-1:0] OFD_AGE_OK = 5'd15;

// DSSS WIDTHS
localparam integer DSS_TAPS = 20;
localparam integer DSS_LAG = 20;
localparam [DSS_TAPS-1:0] DSS_BARKER20 = 20'b00000111111001110011;  // tap j in bit j, 1 is +1
localparam integer DSS_Y_W = 21;
localparam integer DSS_YT_W = 18;
localparam integer DSS_YT_SHIFT = 3;
localparam integer DSS_Z_W = 37;
localparam integer DSS_M_W = 36;
localparam integer DSS_MT_W = 38;
localparam integer DSS_BIN_W = 40;
localparam integer DSS_SUM_W = 45;
localparam integer DSS_LEAK = 2;
localparam integer DSS_BINS = 20;
localparam integer DSS_BIN_IW = 5;
localparam integer DSS_VALID_FROM = 2 * DSS_LAG;
localparam integer DSS_RUN_W = 4;
