// Shared constants of the power unit and its engines.
// Included inside module bodies after gdf_defs.vh, gdf_chz_lat.vh and gdf_pwr_tab.vh.

// FILL LATENCY
// Cycles from the ADC port to the first leg sample whose oldest tap is at a given ADC time.
localparam integer PWR_FILL_LAT = GDF_ADC_LAT + GDF_MEAS_TREE_LAT + PWR_SPAN_OLD;

// SHORT UPDATE LATENCY
// Cycles from meas_valid to the commit of a short update in gdf_pwr: the sequencer start, the
// eight leg slots ahead of the ADC stream, engine stages s1 to s3, the log converter, the combiner
// input register, the combiner and the staging register. short_valid follows one cycle later.
localparam integer PWR_LOG_LAT = 5;  // gdf_pwr_log
localparam integer PWR_COMB_LAT = 7;  // gdf_pwr_comb, two log-adds and the mean
localparam integer PWR_COMMIT_LAT = 1 + GDF_LEGS + 3 + PWR_LOG_LAT + 1 + PWR_COMB_LAT + 1;
localparam integer PWR_SHORT_LAT = PWR_COMMIT_LAT + 1;

// SETTLE GROUPS OF A BLOCK
// A block whose second sample closes update j is dropped when a settle reaches any of the 16-cycle
// groups j - PWR_TAINT_LAST to j - PWR_TAINT_FIRST, from the oldest tap of its first sample to the
// newest tap of its second.
localparam integer PWR_TAINT_FIRST = (GDF_ADC_LAT + GDF_MEAS_TREE_LAT - PWR_SPAN_NEW) /
    GDF_CYCLES_PER_S20;
localparam integer PWR_TAINT_LAST = (GDF_CYCLES_PER_S20 + GDF_ADC_LAT + GDF_MEAS_TREE_LAT +
    PWR_SPAN_OLD) / GDF_CYCLES_PER_S20;
