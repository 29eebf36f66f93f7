// Input conditioning of one ADC chain: DC-offset loop and clip counting.
module gdf_adc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        clear,
    input  wire        cfg_dc_en,
    input  wire [ 3:0] cfg_dc_shift,
    input  wire [ 7:0] cfg_clip_win,
    input  wire        adc_valid,
    input  wire [11:0] adc_i,
    input  wire [11:0] adc_q,
    input  wire        dc_freeze,
    output wire [11:0] cond_i,
    output wire [11:0] cond_q,
    output wire        clip,
    output wire [ 7:0] clip_count,
    output wire        clip_inc,
    output wire        invalid_inc
);
endmodule
