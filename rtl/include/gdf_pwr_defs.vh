// Shared constants of the power unit and its engines.
// Included inside module bodies after gdf_defs.vh, gdf_chz_lat.vh and gdf_pwr_tab.vh.

// FILL LATENCY
// Cycles from the ADC port to the first leg sample whose oldest tap is at a given ADC time.
localparam integer PWR_FILL_LAT = GDF_ADC_LAT + GDF_MEAS_TREE_LAT + PWR_SPAN_OLD;
