// Register addresses, field positions and reset values of the APB4 map.
// Included inside module bodies, so it carries no include guard.

// REGION BASES
localparam [11:0] GDF_REG_ID = 12'h000;
localparam [11:0] GDF_REG_VERSION = 12'h004;
localparam [11:0] GDF_REG_CTRL = 12'h008;
localparam [11:0] GDF_REG_STATUS = 12'h00C;
localparam [11:0] GDF_REG_RX_STATUS = 12'h010;
localparam [11:0] GDF_REG_TIMESTAMP = 12'h014;
localparam [11:0] GDF_REG_CCA_STATUS = 12'h018;
localparam [11:0] GDF_REG_P20_POWER = 12'h01C;
localparam [11:0] GDF_REG_CHAIN_GAIN0 = 12'h020;  // 4 chains
localparam [11:0] GDF_REG_CHAIN_POWER0 = 12'h030;  // 4 chains
localparam [11:0] GDF_REG_ED_POWER0 = 12'h040;  // 8 subchannels
localparam [11:0] GDF_REG_CFG_BASE = 12'h100;
localparam [11:0] GDF_REG_COUNTER0 = 12'h200;
localparam [11:0] GDF_REG_ACTIVE_BASE = 12'h300;

// FIXED VALUES
localparam [31:0] GDF_ID_VALUE = 32'h4744_4645;
localparam [31:0] GDF_VERSION_VALUE = 32'h0001_0000;

// CTRL AND STATUS BITS
localparam integer GDF_CTRL_ENABLE = 0;
localparam integer GDF_CTRL_COMMIT = 1;
localparam integer GDF_CTRL_CNT_CLEAR = 2;
localparam integer GDF_STATUS_PENDING = 0;
localparam integer GDF_STATUS_REFUSED = 1;
localparam integer GDF_STATUS_SWAPPED = 2;
localparam integer GDF_STATUS_OVF_LSB = 3;  // 5 streams, 7:3

// RX_STATUS FIELDS
localparam integer GDF_RXS_STATE_LSB = 0;
localparam integer GDF_RXS_RX_NUM_LSB = 4;
localparam integer GDF_RXS_RX_OPEN = 8;
localparam integer GDF_RXS_SETTLED = 9;
localparam integer GDF_RXS_OFDM_EN = 10;
localparam integer GDF_RXS_DSSS_EN = 11;
localparam integer GDF_RXS_PD_BUSY = 12;

// CCA_STATUS FIELDS
localparam integer GDF_CCAS_PRIMARY = 0;
localparam integer GDF_CCAS_SEC_LSB = 1;  // sec20, sec40, sec80
localparam integer GDF_CCAS_BITMAP_LSB = 8;

// CHAIN_GAIN AND CHAIN_POWER FIELDS
localparam integer GDF_CG_INDEX_LSB = 0;
localparam integer GDF_CG_LNA_LSB = 8;
localparam integer GDF_CG_THETA_LSB = 16;
localparam integer GDF_CP_ADC_LSB = 0;
localparam integer GDF_CP_P20_LSB = 16;

// CONFIGURATION WORDS (offset from 0x100 in words)
localparam integer GDF_CFG_WORDS = 42;
localparam integer GDF_CW_MODE = 0;
localparam integer GDF_CW_ADC = 1;
localparam integer GDF_CW_RFIC = 2;
localparam integer GDF_CW_LNA_GAIN = 3;
localparam integer GDF_CW_STEP0 = 4;  // 4 steps
localparam integer GDF_CW_CAL0 = 8;  // 4 chains
localparam integer GDF_CW_WINDOW = 12;
localparam integer GDF_CW_DETECT = 13;
localparam integer GDF_CW_LOSS = 14;
localparam integer GDF_CW_NEIGHBOR = 15;
localparam integer GDF_CW_TARGET = 16;
localparam integer GDF_CW_LOOP = 17;
localparam integer GDF_CW_OFDM = 18;
localparam integer GDF_CW_OFDM_X = 19;
localparam integer GDF_CW_TEMPLATE0 = 20;  // 4 words
localparam integer GDF_CW_DSSS = 24;
localparam integer GDF_CW_WATCHDOG = 25;
localparam integer GDF_CW_SIG_TIMEOUT = 26;
localparam integer GDF_CW_SFD_TIMEOUT = 27;
localparam integer GDF_CW_HDR_TIMEOUT = 28;
localparam integer GDF_CW_IGNORE_MAX = 29;
localparam integer GDF_CW_RIFS = 30;
localparam integer GDF_CW_FLUSH = 31;
localparam integer GDF_CW_DECODE = 32;
localparam integer GDF_CW_CCA_ED = 33;
localparam integer GDF_CW_CCA_SEC = 34;
localparam integer GDF_CW_CCA_SEC80 = 35;
localparam integer GDF_CW_OBSS_PD = 36;
localparam integer GDF_CW_GUARD = 37;
localparam integer GDF_CW_MARGIN = 38;
localparam integer GDF_CW_LOCK_TIME = 39;
localparam integer GDF_CW_DC_ACQ_LEN = 40;
localparam integer GDF_CW_SAMPLES = 41;

// MODE FIELDS
localparam integer GDF_MODE_CHAIN_MASK_LSB = 0;
localparam integer GDF_MODE_BW_LSB = 4;
localparam integer GDF_MODE_BAND = 6;
localparam integer GDF_MODE_PRIMARY_LSB = 8;
localparam integer GDF_MODE_DSSS_EN = 11;
localparam integer GDF_MODE_RIFS_EN = 12;
localparam integer GDF_MODE_TRACK_EN = 13;
localparam integer GDF_MODE_COLOR_EN = 14;
localparam integer GDF_MODE_OBSS_EN = 15;
localparam integer GDF_MODE_BSS_COLOR_LSB = 16;

// ADC FIELDS
localparam integer GDF_ADC_DC_EN = 0;
localparam integer GDF_ADC_DC_ACQ = 1;
localparam integer GDF_ADC_DC_SHIFT_LSB = 4;
localparam integer GDF_ADC_CLIP_WIN_LSB = 8;
localparam integer GDF_ADC_SAT_THRESH_LSB = 16;

// STEP FIELDS
localparam integer GDF_STEP_INDEX_LSB = 0;
localparam integer GDF_STEP_LNA_LSB = 8;

// TWO-FIELD WORDS (WINDOW, DETECT, LOSS, TARGET, RIFS, CCA_SEC)
localparam integer GDF_LO_FIELD_LSB = 0;
localparam integer GDF_HI_FIELD_LSB = 16;
localparam integer GDF_WINDOW_LONG_LSB = 8;

// LOOP FIELDS
localparam integer GDF_LOOP_N_LSB = 0;
localparam integer GDF_LOOP_DEV_LSB = 8;
localparam integer GDF_LOOP_LARGE_LSB = 16;
localparam integer GDF_LOOP_SMALL_LSB = 20;

// OFDM FIELDS
localparam integer GDF_OFDM_WIN_LSB = 0;
localparam integer GDF_OFDM_PLATEAU_LSB = 8;
localparam integer GDF_OFDM_PEAKS_LSB = 16;
localparam integer GDF_OFDM_THRESH_LSB = 24;

// DSSS FIELDS
localparam integer GDF_DSSS_THRESH_LSB = 0;
localparam integer GDF_DSSS_SYMS_LSB = 8;

// CCA_ED FIELDS
localparam integer GDF_CCA_ED_HYST_LSB = 16;

// GUARD FIELDS
localparam integer GDF_GUARD_NBR_HOLD_LSB = 0;
localparam integer GDF_GUARD_NBR_QUIET_LSB = 8;
localparam integer GDF_GUARD_ONSET_WAIT_LSB = 16;
localparam integer GDF_GUARD_RISE_WAIT_LSB = 24;

// MARGIN FIELDS
localparam integer GDF_MARGIN_ONSET_DROP_LSB = 0;
localparam integer GDF_MARGIN_IGN_DROP_LSB = 8;
localparam integer GDF_MARGIN_CAP_MARGIN_LSB = 16;

// LOCK_TIME FIELDS
localparam integer GDF_LOCK_TIME_DEADLINE_LSB = 0;
localparam integer GDF_LOCK_TIME_HIST_WAIT_LSB = 16;

// SAMPLES FIELDS
localparam integer GDF_SAMPLES_FINE_WAIT_LSB = 0;
localparam integer GDF_SAMPLES_RIFS_WIN_LSB = 8;
localparam integer GDF_SAMPLES_TMPL_MISS_LSB = 16;

// WRITABLE BITS OF EACH CONFIGURATION WORD
localparam [31:0] GDF_MSK_MODE = 32'h003F_FF7F;
localparam [31:0] GDF_MSK_ADC = 32'h00FF_FFF3;
localparam [31:0] GDF_MSK_RFIC = 32'h0000_03FF;
localparam [31:0] GDF_MSK_LNA_GAIN = 32'hFFFF_FFFF;
localparam [31:0] GDF_MSK_STEP = 32'h0000_037F;
localparam [31:0] GDF_MSK_CAL = 32'h0000_0FFF;
localparam [31:0] GDF_MSK_WINDOW = 32'h0000_3F3F;
localparam [31:0] GDF_MSK_DETECT = 32'h0FFF_0FFF;
localparam [31:0] GDF_MSK_LOSS = 32'hFFFF_0FFF;
localparam [31:0] GDF_MSK_NEIGHBOR = 32'h0000_0FFF;
localparam [31:0] GDF_MSK_TARGET = 32'h0FFF_0FFF;
localparam [31:0] GDF_MSK_LOOP = 32'h00FF_FF3F;
localparam [31:0] GDF_MSK_OFDM = 32'hFF0F_3F3F;
localparam [31:0] GDF_MSK_OFDM_X = 32'h0000_00FF;
localparam [31:0] GDF_MSK_TEMPLATE = 32'hFFFF_FFFF;
localparam [31:0] GDF_MSK_DSSS = 32'h0000_0FFF;
localparam [31:0] GDF_MSK_TIMEOUT = 32'h000F_FFFF;  // WATCHDOG and the three timeouts
localparam [31:0] GDF_MSK_IGNORE_MAX = 32'h00FF_FFFF;
localparam [31:0] GDF_MSK_RIFS = 32'h0FFF_0FFF;
localparam [31:0] GDF_MSK_FLUSH = 32'h0000_FFFF;
localparam [31:0] GDF_MSK_DECODE = 32'h0000_FFFF;
localparam [31:0] GDF_MSK_CCA_ED = 32'h00FF_0FFF;
localparam [31:0] GDF_MSK_CCA_SEC = 32'h0FFF_0FFF;
localparam [31:0] GDF_MSK_CCA_SEC80 = 32'h0000_0FFF;
localparam [31:0] GDF_MSK_OBSS_PD = 32'h0000_0FFF;
localparam [31:0] GDF_MSK_GUARD = 32'h7F07_1F1F;
localparam [31:0] GDF_MSK_MARGIN = 32'h00FF_FFFF;
localparam [31:0] GDF_MSK_LOCK_TIME = 32'h00FF_0FFF;
localparam [31:0] GDF_MSK_DC_ACQ_LEN = 32'h0000_000F;
localparam [31:0] GDF_MSK_SAMPLES = 32'h001F_1F1F;

// RESET VALUES (negative dB values as 12-bit two's complement)
localparam [31:0] GDF_RST_MODE = 32'h0000_080F;  // 4 chains, 20 MHz, 2.4 GHz, DSSS on
localparam [31:0] GDF_RST_ADC = 32'h0004_20A3;  // DC on, acquisition on, shift 10, clip win 32, sat 4
localparam [31:0] GDF_RST_RFIC = 32'h0000_0040;  // settle 64
localparam [31:0] GDF_RST_LNA_GAIN = 32'h2D1E_0F00;  // 0, 15, 30, 45 dB
localparam [31:0] GDF_RST_STEP0 = 32'h0000_031E;  // index 30, LNA 3
localparam [31:0] GDF_RST_STEP1 = 32'h0000_020F;  // index 15, LNA 2
localparam [31:0] GDF_RST_STEP2 = 32'h0000_0100;  // index 0, LNA 1
localparam [31:0] GDF_RST_STEP3 = 32'h0000_0000;  // index 0, LNA 0
localparam [31:0] GDF_RST_CAL = 32'h0000_0068;  // 104
localparam [31:0] GDF_RST_WINDOW = 32'h0000_2810;  // short 16, long 40
localparam [31:0] GDF_RST_DETECT = 32'h0018_0EAC;  // -340, rise 24
localparam [31:0] GDF_RST_LOSS = 32'h0500_0E98;  // -360, hold 1280
localparam [31:0] GDF_RST_NEIGHBOR = 32'h0000_0040;  // 64, 16 dB
localparam [31:0] GDF_RST_TARGET = 32'h0FC4_0FC4;  // -60, -60
localparam [31:0] GDF_RST_LOOP = 32'h0041_0610;  // N 16, D 6, large 1, small 4
localparam [31:0] GDF_RST_OFDM = 32'h4001_0810;  // W 16, M 8, K 1, thresh 64
localparam [31:0] GDF_RST_OFDM_X = 32'h0000_0040;  // 64
localparam [31:0] GDF_RST_TEMPLATE0 = 32'hF7CF_0A22;
localparam [31:0] GDF_RST_TEMPLATE1 = 32'h0ACF_F705;
localparam [31:0] GDF_RST_TEMPLATE2 = 32'h7FFC_A022;
localparam [31:0] GDF_RST_TEMPLATE3 = 32'hA0FC_7F50;
localparam [31:0] GDF_RST_DSSS = 32'h0000_0430;  // thresh 48, syms 4
localparam [31:0] GDF_RST_WATCHDOG = 32'h0000_1E00;  // 7680
localparam [31:0] GDF_RST_SIG_TIMEOUT = 32'h0000_2800;  // 10240
localparam [31:0] GDF_RST_SFD_TIMEOUT = 32'h0000_C800;  // 51200
localparam [31:0] GDF_RST_HDR_TIMEOUT = 32'h0000_5000;  // 20480
localparam [31:0] GDF_RST_IGNORE_MAX = 32'h001A_DB00;  // 1760000
localparam [31:0] GDF_RST_RIFS = 32'h0280_0028;  // range 40, wait 640
localparam [31:0] GDF_RST_FLUSH = 32'h0000_0A00;  // 2560
localparam [31:0] GDF_RST_DECODE = 32'h0000_0500;  // 1280
localparam [31:0] GDF_RST_CCA_ED = 32'h000C_0F08;  // -248, hyst 12
localparam [31:0] GDF_RST_CCA_SEC = 32'h0F14_0F08;  // -248, -236
localparam [31:0] GDF_RST_CCA_SEC80 = 32'h0000_0F20;  // -224
localparam [31:0] GDF_RST_OBSS_PD = 32'h0000_0EB8;  // -328
localparam [31:0] GDF_RST_GUARD = 32'h5204_0818;  // hold 24, quiet 8, onset wait 4, rise wait 82
localparam [31:0] GDF_RST_MARGIN = 32'h0018_502C;  // onset drop 44, ignore drop 80, capture 24
localparam [31:0] GDF_RST_LOCK_TIME = 32'h00FF_07FF;  // deadline 2047, history wait 255
localparam [31:0] GDF_RST_DC_ACQ_LEN = 32'h0000_0008;  // 256 samples
localparam [31:0] GDF_RST_SAMPLES = 32'h0004_1C10;  // fine wait 16, RIFS window 28, miss 4

// PACKED TABLES, WORD 0 IN BITS 31:0
localparam [GDF_CFG_WORDS*32-1:0] GDF_CFG_MASK = {
  GDF_MSK_SAMPLES,
  GDF_MSK_DC_ACQ_LEN,
  GDF_MSK_LOCK_TIME,
  GDF_MSK_MARGIN,
  GDF_MSK_GUARD,
  GDF_MSK_OBSS_PD,
  GDF_MSK_CCA_SEC80,
  GDF_MSK_CCA_SEC,
  GDF_MSK_CCA_ED,
  GDF_MSK_DECODE,
  GDF_MSK_FLUSH,
  GDF_MSK_RIFS,
  GDF_MSK_IGNORE_MAX,
  GDF_MSK_TIMEOUT,
  GDF_MSK_TIMEOUT,
  GDF_MSK_TIMEOUT,
  GDF_MSK_TIMEOUT,
  GDF_MSK_DSSS,
  GDF_MSK_TEMPLATE,
  GDF_MSK_TEMPLATE,
  GDF_MSK_TEMPLATE,
  GDF_MSK_TEMPLATE,
  GDF_MSK_OFDM_X,
  GDF_MSK_OFDM,
  GDF_MSK_LOOP,
  GDF_MSK_TARGET,
  GDF_MSK_NEIGHBOR,
  GDF_MSK_LOSS,
  GDF_MSK_DETECT,
  GDF_MSK_WINDOW,
  GDF_MSK_CAL,
  GDF_MSK_CAL,
  GDF_MSK_CAL,
  GDF_MSK_CAL,
  GDF_MSK_STEP,
  GDF_MSK_STEP,
  GDF_MSK_STEP,
  GDF_MSK_STEP,
  GDF_MSK_LNA_GAIN,
  GDF_MSK_RFIC,
  GDF_MSK_ADC,
  GDF_MSK_MODE
};

localparam [GDF_CFG_WORDS*32-1:0] GDF_CFG_RESET = {
  GDF_RST_SAMPLES,
  GDF_RST_DC_ACQ_LEN,
  GDF_RST_LOCK_TIME,
  GDF_RST_MARGIN,
  GDF_RST_GUARD,
  GDF_RST_OBSS_PD,
  GDF_RST_CCA_SEC80,
  GDF_RST_CCA_SEC,
  GDF_RST_CCA_ED,
  GDF_RST_DECODE,
  GDF_RST_FLUSH,
  GDF_RST_RIFS,
  GDF_RST_IGNORE_MAX,
  GDF_RST_HDR_TIMEOUT,
  GDF_RST_SFD_TIMEOUT,
  GDF_RST_SIG_TIMEOUT,
  GDF_RST_WATCHDOG,
  GDF_RST_DSSS,
  GDF_RST_TEMPLATE3,
  GDF_RST_TEMPLATE2,
  GDF_RST_TEMPLATE1,
  GDF_RST_TEMPLATE0,
  GDF_RST_OFDM_X,
  GDF_RST_OFDM,
  GDF_RST_LOOP,
  GDF_RST_TARGET,
  GDF_RST_NEIGHBOR,
  GDF_RST_LOSS,
  GDF_RST_DETECT,
  GDF_RST_WINDOW,
  GDF_RST_CAL,
  GDF_RST_CAL,
  GDF_RST_CAL,
  GDF_RST_CAL,
  GDF_RST_STEP3,
  GDF_RST_STEP2,
  GDF_RST_STEP1,
  GDF_RST_STEP0,
  GDF_RST_LNA_GAIN,
  GDF_RST_RFIC,
  GDF_RST_ADC,
  GDF_RST_MODE
};
