// Half-band decimator by two with pre-added symmetric pairs on time-shared multipliers.
module gdf_chz_hb #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer PERIOD = 2,  // cycles per output, a power of two
    parameter integer MULS = 1,  // multipliers per rail
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_W = 18,
    parameter integer COEF_FRAC = 17,
    parameter [2*K*COEF_W-1:0] COEF = {2 * K * COEF_W{1'b0}},
    parameter integer WORDS = 1,  // output words per rail, word 1 above word 0
    parameter integer FINE = 0  // extra fraction bits of word 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       in_valid,
    input  wire                       in_centre,
    input  wire signed [    IN_W-1:0] in_i,
    input  wire signed [    IN_W-1:0] in_q,
    output wire                       out_valid,
    output wire        [16*WORDS-1:0] out_i,
    output wire        [16*WORDS-1:0] out_q
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  function integer levels;
    input integer count;
    integer remaining;
    begin
      levels = 0;
      for (remaining = count; remaining > 1; remaining = (remaining + 3) / 4) levels = levels + 1;
    end
  endfunction

  localparam integer SLOT_W = clog2(PERIOD);
  localparam integer FLAG_DEPTH = 2 + levels(MULS);

  // SEQUENCE
  // One sequence drives both rails, each of which is mapped and laid out alone.
  wire [    SLOT_W-1:0] hb_slot;
  wire                  hb_active;
  wire                  hb_first;
  wire [FLAG_DEPTH-1:0] hb_stage_active;
  wire                  hb_acc_first;
  wire                  hb_done;

  gdf_chz_hb_seq #(
      .K     (K),
      .PERIOD(PERIOD),
      .MULS  (MULS)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_centre   (in_centre),
      .slot        (hb_slot),
      .active      (hb_active),
      .first       (hb_first),
      .stage_active(hb_stage_active),
      .acc_first   (hb_acc_first),
      .done        (hb_done),
      .out_valid   (out_valid)
  );

  // RAILS
  gdf_chz_hb_rail #(
      .K        (K),
      .PERIOD   (PERIOD),
      .MULS     (MULS),
      .IN_W     (IN_W),
      .SHIFT    (SHIFT),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .COEF     (COEF),
      .WORDS    (WORDS),
      .FINE     (FINE)
  ) u_rail_i (
      .clk         (clk),
      .clear       (clear),
      .in_valid    (in_valid),
      .in_centre   (in_centre),
      .in          (in_i),
      .slot        (hb_slot),
      .active      (hb_active),
      .first       (hb_first),
      .stage_active(hb_stage_active),
      .acc_first   (hb_acc_first),
      .done        (hb_done),
      .out         (out_i)
  );

  gdf_chz_hb_rail #(
      .K        (K),
      .PERIOD   (PERIOD),
      .MULS     (MULS),
      .IN_W     (IN_W),
      .SHIFT    (SHIFT),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .COEF     (COEF),
      .WORDS    (WORDS),
      .FINE     (FINE)
  ) u_rail_q (
      .clk         (clk),
      .clear       (clear),
      .in_valid    (in_valid),
      .in_centre   (in_centre),
      .in          (in_q),
      .slot        (hb_slot),
      .active      (hb_active),
      .first       (hb_first),
      .stage_active(hb_stage_active),
      .acc_first   (hb_acc_first),
      .done        (hb_done),
      .out         (out_q)
  );

endmodule
