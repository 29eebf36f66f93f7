// Pipelined 10log10 converter to 0.25 dB with a subtracted offset.
module gdf_pwr_log #(
    parameter integer IN_W  = 38,
    parameter integer TAG_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [ IN_W-1:0] in_x,
    input  wire [     20:0] in_off,
    input  wire [TAG_W-1:0] in_tag,
    output reg              out_valid,
    output reg  [     11:0] out_db,
    output reg              out_zero,
    output reg  [TAG_W-1:0] out_tag
);

  // The table include holds every power table, not all used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_pwr_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 6;
  localparam integer SUM_W = 23;
  localparam signed [SUM_W-1:0] DB_MAX = 2047;
  localparam signed [SUM_W-1:0] DB_MIN = -2048;

  // STAGE 1: LEADING ONE AND BIAS
  reg [EXP_W-1:0] log_lead;
  integer bit_index;
  always @(*) begin
    log_lead = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_x[bit_index]) begin
        log_lead = bit_index[EXP_W-1:0];
      end
    end
  end

  reg                    log_valid_s1;
  reg        [ IN_W-1:0] log_x_s1;
  reg        [EXP_W-1:0] log_exp_s1;
  reg                    log_zero_s1;
  reg signed [SUM_W-1:0] log_bias_s1;  // rounding half minus the offset
  reg        [TAG_W-1:0] log_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_s1 <= 1'b0;
      log_x_s1 <= {IN_W{1'b0}};
      log_exp_s1 <= {EXP_W{1'b0}};
      log_zero_s1 <= 1'b0;
      log_bias_s1 <= {SUM_W{1'b0}};
      log_tag_s1 <= {TAG_W{1'b0}};
    end else begin
      log_valid_s1 <= in_valid;
      log_x_s1 <= in_x;
      log_exp_s1 <= log_lead;
      log_zero_s1 <= (in_x == {IN_W{1'b0}});
      log_bias_s1 <= 23'sd512 - $signed({2'b00, in_off});
      log_tag_s1 <= in_tag;
    end
  end

  // STAGE 2: NORMALIZE
  // Only the eight bits below the leading one are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ IN_W-1:0] log_norm = log_x_s1 << (IN_W[EXP_W-1:0] - 1'b1 - log_exp_s1);
  /* verilator lint_on UNUSEDSIGNAL */

  reg                    log_valid_s2;
  reg        [      7:0] log_frac_s2;
  reg        [EXP_W-1:0] log_exp_s2;
  reg                    log_zero_s2;
  reg signed [SUM_W-1:0] log_bias_s2;
  reg        [TAG_W-1:0] log_tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_s2 <= 1'b0;
      log_frac_s2  <= 8'd0;
      log_exp_s2   <= {EXP_W{1'b0}};
      log_zero_s2  <= 1'b0;
      log_bias_s2  <= {SUM_W{1'b0}};
      log_tag_s2   <= {TAG_W{1'b0}};
    end else begin
      log_valid_s2 <= log_valid_s1;
      log_frac_s2  <= log_norm[IN_W-2-:8];
      log_exp_s2   <= log_exp_s1;
      log_zero_s2  <= log_zero_s1;
      log_bias_s2  <= log_bias_s1;
      log_tag_s2   <= log_tag_s1;
    end
  end

  // STAGE 3: MANTISSA TABLE AND OCTAVES
  reg                    log_valid_s3;
  reg        [     13:0] log_mant_s3;
  reg        [     20:0] log_oct_s3;
  reg                    log_zero_s3;
  reg signed [SUM_W-1:0] log_bias_s3;
  reg        [TAG_W-1:0] log_tag_s3;

  wire       [     20:0] log_oct_full = {15'd0, log_exp_s2} * PWR_LOG2_Q10[20:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_s3 <= 1'b0;
      log_mant_s3  <= 14'd0;
      log_oct_s3   <= 21'd0;
      log_zero_s3  <= 1'b0;
      log_bias_s3  <= {SUM_W{1'b0}};
      log_tag_s3   <= {TAG_W{1'b0}};
    end else begin
      log_valid_s3 <= log_valid_s2;
      log_mant_s3  <= pwr_tab_mant(log_frac_s2);
      log_oct_s3   <= log_oct_full;
      log_zero_s3  <= log_zero_s2;
      log_bias_s3  <= log_bias_s2;
      log_tag_s3   <= log_tag_s2;
    end
  end

  // STAGE 4: OFFSET
  reg                    log_valid_s4;
  reg signed [SUM_W-1:0] log_sum_s4;
  reg                    log_zero_s4;
  reg        [TAG_W-1:0] log_tag_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_s4 <= 1'b0;
      log_sum_s4   <= {SUM_W{1'b0}};
      log_zero_s4  <= 1'b0;
      log_tag_s4   <= {TAG_W{1'b0}};
    end else begin
      log_valid_s4 <= log_valid_s3;
      log_sum_s4   <= $signed({2'b00, log_oct_s3}) + $signed({9'd0, log_mant_s3}) + log_bias_s3;
      log_zero_s4  <= log_zero_s3;
      log_tag_s4   <= log_tag_s3;
    end
  end

  // STAGE 5: ROUND AND SATURATE
  wire signed [SUM_W-1:0] log_round = log_sum_s4 >>> 10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_db <= 12'd0;
      out_zero <= 1'b0;
      out_tag <= {TAG_W{1'b0}};
    end else begin
      out_valid <= log_valid_s4;
      out_zero  <= log_zero_s4;
      out_tag   <= log_tag_s4;
      if (log_zero_s4 || (log_round < DB_MIN)) begin
        out_db <= DB_MIN[11:0];
      end else if (log_round > DB_MAX) begin
        out_db <= DB_MAX[11:0];
      end else begin
        out_db <= log_round[11:0];
      end
    end
  end

endmodule
