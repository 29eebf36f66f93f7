// Theta gain of one chain, one leg sample per cycle, dB index to linear through a mantissa table and a shift.
module gdf_chz_theta (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [ 2:0] in_leg,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    input  wire [ 9:0] in_theta,
    output reg         out_valid,
    output reg  [ 2:0] out_leg,
    output reg  [15:0] out_i,
    output reg  [15:0] out_q
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "gdf_chz_theta_tab.vh"

  localparam integer INDEX_W = 11;  // theta plus leg offset, quarter dB
  localparam integer SHIFT_W = 6;
  localparam integer OCTAVE_W = 6;
  localparam integer STEP_W = 5;
  localparam integer PROD_W = GDF_LEG_W + CHZ_THETA_MANT_W + 1;
  localparam integer FRAC_X = 17;  // headroom bits below the product before the shift
  localparam integer WIDE_W = PROD_W + FRAC_X;
  localparam integer RECIP = 2731;  // 2^16 / 24, exact floor for indices below 2048
  localparam integer RECIP_SHIFT = 16;
  localparam integer RECIP_W = 12;
  localparam integer OCTAVE_BIAS = 22;  // keeps the index positive
  localparam integer OFFSET_40 = 12;
  localparam integer OFFSET_80 = 24;
  // The w160 word is four times the ADC scale. Its offset is 48 steps, exactly
  // two octaves of the table, below the +36 that a word at ADC scale would take.
  localparam integer OFFSET_160 = -12;
  localparam integer SHIFT_BASE = 53;  // 15 fraction bits + bias + 16 headroom
  localparam integer SHIFT_MAX = 48;  // every larger shift rounds to 0
  localparam signed [WIDE_W-1:0] SAMPLE_MAX = 50'sd32767;
  localparam signed [WIDE_W-1:0] SAMPLE_MIN = -50'sd32768;

  // LEG OFFSETS PLUS THE OCTAVE BIAS
  localparam integer BIAS = CHZ_THETA_STEPS * OCTAVE_BIAS;
  localparam [INDEX_W-1:0] BIAS_20 = BIAS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] BIAS_40 = BIAS_20 + OFFSET_40[INDEX_W-1:0];
  localparam [INDEX_W-1:0] BIAS_80 = BIAS_20 + OFFSET_80[INDEX_W-1:0];
  localparam [INDEX_W-1:0] BIAS_160 = BIAS_20 + OFFSET_160[INDEX_W-1:0];

  // STAGE 1: INDEX
  reg                 valid_s1;
  reg [          2:0] leg_s1;
  reg [GDF_LEG_W-1:0] i_s1;
  reg [GDF_LEG_W-1:0] q_s1;
  reg [  INDEX_W-1:0] index_s1;
  reg [  INDEX_W-1:0] bias;

  always @(*) begin
    case (in_leg)
      GDF_STREAM_P40[2:0]:  bias = BIAS_40;
      GDF_STREAM_P80[2:0]:  bias = BIAS_80;
      GDF_STREAM_W160[2:0]: bias = BIAS_160;
      default:              bias = BIAS_20;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      leg_s1   <= 3'd0;
    end else begin
      valid_s1 <= in_valid;
      leg_s1   <= in_leg;
    end
  end

  always @(posedge clk) begin
    i_s1     <= in_i;
    q_s1     <= in_q;
    index_s1 <= {in_theta[9], in_theta} + bias;
  end

  // STAGE 2: OCTAVE
  // Only the bits above the reciprocal's fraction are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W+RECIP_W-1:0] recip_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                        valid_s2;
  reg  [                2:0] leg_s2;
  reg  [      GDF_LEG_W-1:0] i_s2;
  reg  [      GDF_LEG_W-1:0] q_s2;
  reg  [         STEP_W-1:0] index_low_s2;
  reg  [       OCTAVE_W-1:0] octave_s2;

  assign recip_product = index_s1 * RECIP[RECIP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      leg_s2   <= 3'd0;
    end else begin
      valid_s2 <= valid_s1;
      leg_s2   <= leg_s1;
    end
  end

  always @(posedge clk) begin
    i_s2         <= i_s1;
    q_s2         <= q_s1;
    index_low_s2 <= index_s1[STEP_W-1:0];
    octave_s2    <= recip_product[RECIP_SHIFT+:OCTAVE_W];
  end

  // STAGE 3: STEP AND SHIFT
  wire [   STEP_W-1:0] octave_start;
  reg                  valid_s3;
  reg  [          2:0] leg_s3;
  reg  [GDF_LEG_W-1:0] i_s3;
  reg  [GDF_LEG_W-1:0] q_s3;
  reg  [   STEP_W-1:0] step_s3;
  reg  [  SHIFT_W-1:0] shift_s3;

  // The step is below 24, so five bits of 24 x octave are enough.
  assign octave_start = {octave_s2[0], 4'd0} + {octave_s2[1:0], 3'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      leg_s3   <= 3'd0;
    end else begin
      valid_s3 <= valid_s2;
      leg_s3   <= leg_s2;
    end
  end

  always @(posedge clk) begin
    i_s3    <= i_s2;
    q_s3    <= q_s2;
    step_s3 <= index_low_s2 - octave_start;
    if (octave_s2 < SHIFT_BASE[OCTAVE_W-1:0] - SHIFT_MAX[OCTAVE_W-1:0]) begin
      shift_s3 <= SHIFT_MAX[SHIFT_W-1:0];
    end else begin
      shift_s3 <= SHIFT_BASE[SHIFT_W-1:0] - octave_s2;
    end
  end

  // STAGE 4: MANTISSA
  reg                        valid_s4;
  reg [                 2:0] leg_s4;
  reg [       GDF_LEG_W-1:0] i_s4;
  reg [       GDF_LEG_W-1:0] q_s4;
  reg [CHZ_THETA_MANT_W-1:0] mant_s4;
  reg [         SHIFT_W-1:0] shift_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      leg_s4   <= 3'd0;
    end else begin
      valid_s4 <= valid_s3;
      leg_s4   <= leg_s3;
    end
  end

  always @(posedge clk) begin
    i_s4     <= i_s3;
    q_s4     <= q_s3;
    mant_s4  <= CHZ_THETA_MANT[step_s3*CHZ_THETA_MANT_W+:CHZ_THETA_MANT_W];
    shift_s4 <= shift_s3;
  end

  // STAGE 5: PRODUCT
  reg                              valid_s5;
  reg         [               2:0] leg_s5;
  reg signed  [        PROD_W-1:0] prod_i_s5;
  reg signed  [        PROD_W-1:0] prod_q_s5;
  reg         [       SHIFT_W-1:0] shift_s5;
  wire signed [CHZ_THETA_MANT_W:0] mant_signed;

  assign mant_signed = $signed({1'b0, mant_s4});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      leg_s5   <= 3'd0;
    end else begin
      valid_s5 <= valid_s4;
      leg_s5   <= leg_s4;
    end
  end

  always @(posedge clk) begin
    prod_i_s5 <= $signed(i_s4) * mant_signed;
    prod_q_s5 <= $signed(q_s4) * mant_signed;
    shift_s5  <= shift_s4;
  end

  // STAGE 6: SHIFT, ONE FRACTION BIT KEPT
  reg                     valid_s6;
  reg        [       2:0] leg_s6;
  reg signed [WIDE_W-1:0] wide_i_s6;
  reg signed [WIDE_W-1:0] wide_q_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      leg_s6   <= 3'd0;
    end else begin
      valid_s6 <= valid_s5;
      leg_s6   <= leg_s5;
    end
  end

  always @(posedge clk) begin
    wide_i_s6 <= $signed({prod_i_s5, {FRAC_X{1'b0}}}) >>> shift_s5;
    wide_q_s6 <= $signed({prod_q_s5, {FRAC_X{1'b0}}}) >>> shift_s5;
  end

  // STAGE 7: ROUND HALF UP AND SATURATE
  wire signed [WIDE_W-1:0] round_i;
  wire signed [WIDE_W-1:0] round_q;

  assign round_i = (wide_i_s6 + 1) >>> 1;
  assign round_q = (wide_q_s6 + 1) >>> 1;

  function [GDF_LEG_W-1:0] saturate;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > SAMPLE_MAX) begin
        saturate = SAMPLE_MAX[GDF_LEG_W-1:0];
      end else if (value < SAMPLE_MIN) begin
        saturate = SAMPLE_MIN[GDF_LEG_W-1:0];
      end else begin
        saturate = value[GDF_LEG_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_leg   <= 3'd0;
    end else begin
      out_valid <= valid_s6;
      out_leg   <= leg_s6;
    end
  end

  always @(posedge clk) begin
    out_i <= saturate(round_i);
    out_q <= saturate(round_q);
  end

endmodule
