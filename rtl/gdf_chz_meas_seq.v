// Phase, slot schedule, rotation index and datapath clear of the measurement bank.
module gdf_chz_meas_seq (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       clear,
    input  wire [1:0] cfg_bw,
    output wire       seq_clear,  // clear of the whole datapath
    output wire [4:0] rot_index,
    output wire [3:0] slot,       // slot of the branch filter
    output wire [3:0] dft_slot    // slot of the branch sum on the DFT input
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_chz_lat.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Cycles from a sample on the bank input to the first line word, and from a
  // multiplier slot to its branch sum.
  localparam [3:0] ROT_DEPTH = 4'd3;
  localparam [3:0] BRANCH_DEPTH = 4'd3;

  // PHASE
  // meas_phase is the ADC timestamp, modulo 32, of the sample on the bank input.
  reg [4:0] meas_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_phase <= GDF_CHZ_PHASE_RESET;
    end else begin
      meas_phase <= meas_phase + 5'd1;
    end
  end

  // Slot t of a beat holds sample tau + t in the first line word.
  assign slot = meas_phase[3:0] - ROT_DEPTH;
  assign dft_slot = slot - BRANCH_DEPTH;

  // DATAPATH CLEAR
  // The datapath is also cleared in the first cycle after reset, so the bank
  // starts from the state of a zero input instead of from unknown words.
  reg meas_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_flush <= 1'b1;
    end else begin
      meas_flush <= 1'b0;
    end
  end

  assign seq_clear = clear || meas_flush;

  // ROTATION INDEX
  assign rot_index = (cfg_bw == GDF_BW_20) ? 5'd0 : meas_phase;

endmodule
