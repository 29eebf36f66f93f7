// Channelizer tree latencies, phase reference and rotation codes.
// Included inside module bodies, so it carries no include guard.

// PHASE
// Reset value of the tree phase counters, the ADC timestamp of the sample on
// the tree input modulo 32 in the first cycle after reset.
localparam [4:0] GDF_CHZ_PHASE_RESET = 5'd30;

// STAGE LATENCIES (cycles, stage input at the centre tap to stage output)
localparam integer GDF_CHZ_LAT_A = 232;
localparam integer GDF_CHZ_LAT_B = 232;
localparam integer GDF_CHZ_LAT_C = 241;
localparam integer GDF_CHZ_LAT_D = 476;

// TIME-SHARED STAGES (cycles per output, multipliers per rail)
localparam integer GDF_CHZ_B_PERIOD = 4;
localparam integer GDF_CHZ_B_MULS = 14;
localparam integer GDF_CHZ_C_PERIOD = 8;
localparam integer GDF_CHZ_C_MULS = 4;
localparam integer GDF_CHZ_D_PERIOD = 16;
localparam integer GDF_CHZ_D_MULS = 2;

// TREE LATENCIES (cycles, tree input at the centre tap to the leg output)
localparam integer GDF_TREE_LAT_W160 = GDF_CHZ_LAT_A;
localparam integer GDF_TREE_LAT_P80 = GDF_TREE_LAT_W160 + GDF_CHZ_LAT_B;
localparam integer GDF_TREE_LAT_P40 = GDF_TREE_LAT_P80 + GDF_CHZ_LAT_C;
localparam integer GDF_TREE_LAT_P20 = GDF_TREE_LAT_P40 + GDF_CHZ_LAT_D;

// MEASUREMENT BANK LATENCY (cycles, sample tau on the bank input to beat tau)
localparam integer GDF_MEAS_TREE_LAT = 32;

// LEG SCALE
// Fraction bits below the ADC LSB on the w160 word (stage A word 1)
localparam integer GDF_CHZ_A_FINE = 2;

// ROTATION CODES (shift ahead of a stage, in quarters of its input rate)
localparam [1:0] GDF_CHZ_ROT_NONE = 2'b00;
localparam [1:0] GDF_CHZ_ROT_UP = 2'b01;
localparam [1:0] GDF_CHZ_ROT_DOWN = 2'b11;
