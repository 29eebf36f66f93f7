// Slot sequence and pipeline strobes of the time-shared half-band stage.
module gdf_chz_hb_seq #(
    parameter integer K = 4,  // side coefficient pairs
    parameter integer PERIOD = 2,  // cycles per output, a power of two
    parameter integer MULS = 1  // multipliers per rail
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire                     in_centre,
    output reg  [clog2(PERIOD)-1:0] slot,
    output wire                     active,
    output wire                     first,
    output wire [ levels(MULS)+1:0] stage_active,  // bit n for pipeline stage n + 1
    output wire                     acc_first,     // first slot in the accumulator stage
    output reg                      done,
    output reg                      out_valid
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

  localparam integer SLOTS = (K + MULS - 1) / MULS;
  localparam integer LEVELS = levels(MULS);
  localparam integer SLOT_W = clog2(PERIOD);
  localparam integer FLAG_DEPTH = 2 + LEVELS;
  localparam integer SLOT_LAST_I = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_I[SLOT_W-1:0];

  integer n;

  // SLOT SEQUENCE
  // The side line shifts once per output, and the slots of that output run
  // from the cycle after the shift while the line holds still.
  wire seq_side_in = in_valid && !in_centre;
  reg seq_primed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot       <= {SLOT_W{1'b0}};
      seq_primed <= 1'b0;
    end else if (seq_side_in) begin
      slot       <= {SLOT_W{1'b0}};
      seq_primed <= 1'b1;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  generate
    if (SLOTS == PERIOD) begin : g_busy
      assign active = seq_primed;
    end else begin : g_idle
      assign active = seq_primed && (slot <= SLOT_LAST);
    end
  endgenerate
  assign first = active && (slot == {SLOT_W{1'b0}});
  wire seq_last = active && (slot == SLOT_LAST);

  // {active, first, last} per pipeline stage, index 0 is stage 1
  reg [2:0] seq_flags[0:FLAG_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < FLAG_DEPTH; n = n + 1) seq_flags[n] <= 3'b000;
    end else begin
      seq_flags[0] <= {active, first, seq_last};
      for (n = 1; n < FLAG_DEPTH; n = n + 1) seq_flags[n] <= seq_flags[n-1];
    end
  end

  genvar s;
  generate
    for (s = 0; s < FLAG_DEPTH; s = s + 1) begin : g_stage
      assign stage_active[s] = seq_flags[s][2];
    end
  endgenerate

  assign acc_first = seq_flags[FLAG_DEPTH-1][1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done      <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      done      <= seq_flags[FLAG_DEPTH-1][0];
      out_valid <= done;
    end
  end

endmodule
