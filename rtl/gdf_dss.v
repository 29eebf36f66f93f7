// DSSS detector: Barker-11 matched filter and 1 us peak tracking.
module gdf_dss #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire                     clear,
    input  wire                     restart,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [              7:0] cfg_dss_thresh,
    input  wire [              3:0] cfg_dss_syms,
    input  wire                     meas_valid,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_i,
    input  wire [NUM_CHAINS*16-1:0] meas_p20_q,
    input  wire [ NUM_CHAINS*8-1:0] rho,
    input  wire [   NUM_CHAINS-1:0] settling,
    output wire                     detect
);

  // The shared includes hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DSS_STAGES = 17;  // cycles 0 to 16 after meas_valid
  localparam [DSS_BIN_IW-1:0] DSS_LAST_BIN = 5'd19;

  // SAMPLE SCHEDULE
  wire                  dss_flush = restart | clear | !enable;
  reg  [DSS_STAGES-1:1] dss_stage_q;
  wire [DSS_STAGES-1:0] dss_stage = {dss_stage_q, meas_valid & !dss_flush};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_stage_q <= {(DSS_STAGES - 1) {1'b0}};
    end else if (dss_flush) begin
      dss_stage_q <= {(DSS_STAGES - 1) {1'b0}};
    end else begin
      dss_stage_q <= dss_stage[DSS_STAGES-2:0];
    end
  end

  // CHAIN ENGINES
  wire [        GDF_MAX_CHAINS-1:0] dss_active;
  wire [        GDF_MAX_CHAINS-1:0] dss_mag_ok;
  wire [GDF_MAX_CHAINS*DSS_M_W-1:0] dss_mag;

  genvar c;
  generate
    for (c = 0; c < GDF_MAX_CHAINS; c = c + 1) begin : g_chain
      if (c < NUM_CHAINS) begin : g_on
        assign dss_active[c] = cfg_chain_mask[c];

        gdf_dss_chain u_chain (
            .clk     (clk),
            .rst_n   (rst_n),
            .flush   (dss_flush),
            .stage   (dss_stage[11:0]),
            .in_i    (meas_p20_i[16*c+:16]),
            .in_q    (meas_p20_q[16*c+:16]),
            .rho     (rho[8*c+:8]),
            .settling(settling[c]),
            .mag     (dss_mag[DSS_M_W*c+:DSS_M_W]),
            .mag_ok  (dss_mag_ok[c])
        );
      end else begin : g_off
        assign dss_active[c]               = 1'b0;
        assign dss_mag_ok[c]               = 1'b0;
        assign dss_mag[DSS_M_W*c+:DSS_M_W] = {DSS_M_W{1'b0}};
      end
    end
  endgenerate

  // Chains outside the build hold constant zero, so the upper mask bits are not needed there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] dss_mask_unused = cfg_chain_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // CHAIN SUM (cycle 12)
  function automatic [DSS_MT_W-1:0] dss_zext;
    input [DSS_M_W-1:0] value;
    input on;
    begin
      dss_zext = on ? {{(DSS_MT_W - DSS_M_W) {1'b0}}, value} : {DSS_MT_W{1'b0}};
    end
  endfunction

  wire [3:0] dss_on = dss_active;
  reg [DSS_MT_W-1:0] dss_mt;
  reg dss_visit_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_mt       <= {DSS_MT_W{1'b0}};
      dss_visit_ok <= 1'b0;
    end else if (dss_stage[12]) begin
      dss_mt <= (dss_zext(
          dss_mag[0+:DSS_M_W], dss_on[0]
      ) + dss_zext(
          dss_mag[DSS_M_W+:DSS_M_W], dss_on[1]
      )) + (dss_zext(
          dss_mag[2*DSS_M_W+:DSS_M_W], dss_on[2]
      ) + dss_zext(
          dss_mag[3*DSS_M_W+:DSS_M_W], dss_on[3]
      ));
      dss_visit_ok <= (dss_on != 4'd0) & ((dss_mag_ok & dss_on) == dss_on);
    end
  end

  // BINS (cycle 13)
  // The bins rotate by one at every visit, so the bin of the visit is always in place 0. A flush
  // zeroes every bin along with the index, so the ring needs no position of its own.
  reg [DSS_BIN_W-1:0] dss_bin[0:DSS_BINS-1];
  reg [DSS_BIN_IW-1:0] dss_index;
  reg [DSS_BIN_W-1:0] dss_visit;
  reg [DSS_BIN_IW-1:0] dss_visit_index;
  reg dss_visit_ok_s13;
  wire [DSS_BIN_W-1:0] dss_bin_old = dss_bin[0];
  wire [DSS_BIN_W-1:0] dss_bin_new = (dss_bin_old - (dss_bin_old >> DSS_LEAK))
      + {{(DSS_BIN_W - DSS_MT_W) {1'b0}}, dss_mt};
  wire [DSS_BIN_W-1:0] dss_bin_next = dss_visit_ok ? dss_bin_new : dss_bin_old;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < DSS_BINS; b = b + 1) begin
        dss_bin[b] <= {DSS_BIN_W{1'b0}};
      end
      dss_index        <= {DSS_BIN_IW{1'b0}};
      dss_visit        <= {DSS_BIN_W{1'b0}};
      dss_visit_index  <= {DSS_BIN_IW{1'b0}};
      dss_visit_ok_s13 <= 1'b0;
    end else if (dss_flush) begin
      for (b = 0; b < DSS_BINS; b = b + 1) begin
        dss_bin[b] <= {DSS_BIN_W{1'b0}};
      end
      dss_index <= {DSS_BIN_IW{1'b0}};
    end else if (dss_stage[13]) begin
      for (b = 0; b < DSS_BINS - 1; b = b + 1) begin
        dss_bin[b] <= dss_bin[b+1];
      end
      dss_bin[DSS_BINS-1] <= dss_bin_next;
      dss_visit           <= dss_bin_next;
      dss_visit_index     <= dss_index;
      dss_visit_ok_s13    <= dss_visit_ok;
      dss_index           <= (dss_index == DSS_LAST_BIN) ? {DSS_BIN_IW{1'b0}} : dss_index + 1'b1;
    end
  end

  // RUNNING PEAK AND SUM (cycle 14)
  wire dss_first = dss_visit_index == {DSS_BIN_IW{1'b0}};
  reg [DSS_BIN_W-1:0] dss_peak;
  reg [DSS_BIN_IW-1:0] dss_peak_index;
  reg [DSS_SUM_W-1:0] dss_sum;
  reg dss_sym_ok;
  reg dss_sym_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_peak       <= {DSS_BIN_W{1'b0}};
      dss_peak_index <= {DSS_BIN_IW{1'b0}};
      dss_sum        <= {DSS_SUM_W{1'b0}};
      dss_sym_ok     <= 1'b0;
      dss_sym_end    <= 1'b0;
    end else if (dss_stage[14]) begin
      if (dss_first | (dss_visit > dss_peak)) begin
        dss_peak       <= dss_visit;
        dss_peak_index <= dss_visit_index;
      end
      dss_sum <= (dss_first ? {DSS_SUM_W{1'b0}} : dss_sum)
          + {{(DSS_SUM_W - DSS_BIN_W) {1'b0}}, dss_visit};
      dss_sym_ok <= (dss_first | dss_sym_ok) & dss_visit_ok_s13;
      dss_sym_end <= dss_visit_index == DSS_LAST_BIN;
    end
  end

  // THRESHOLD PRODUCT (cycles 14 and 15)
  // The product of the threshold and the symbol sum is accumulated visit by visit, one nibble
  // of the threshold a cycle, so it is complete one cycle after the last visit. The threshold
  // only changes with a swap, which clears the detector, so it holds over a symbol.
  wire [3:0] dss_nibble = dss_stage[15] ? cfg_dss_thresh[7:4] : cfg_dss_thresh[3:0];
  wire [DSS_BIN_W+3:0] dss_nibble_prod = dss_nibble * dss_visit;
  reg [DSS_SUM_W+7:0] dss_rhs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_rhs <= {(DSS_SUM_W + 8) {1'b0}};
    end else if (dss_stage[14]) begin
      dss_rhs <= (dss_first ? {(DSS_SUM_W + 8) {1'b0}} : dss_rhs)
          + {{(DSS_SUM_W + 4 - DSS_BIN_W) {1'b0}}, dss_nibble_prod};
    end else if (dss_stage[15]) begin
      dss_rhs <= dss_rhs + {{(DSS_SUM_W - DSS_BIN_W) {1'b0}}, dss_nibble_prod, 4'd0};
    end
  end

  // THRESHOLD (cycle 15)
  reg [DSS_BIN_W+8:0] dss_lhs;
  reg dss_nonzero;
  reg dss_eval;
  reg [DSS_BIN_IW-1:0] dss_peak_index_s15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_lhs            <= {(DSS_BIN_W + 9) {1'b0}};
      dss_nonzero        <= 1'b0;
      dss_eval           <= 1'b0;
      dss_peak_index_s15 <= {DSS_BIN_IW{1'b0}};
    end else if (dss_stage[15]) begin
      dss_lhs            <= {1'b0, dss_peak, 8'd0} + {3'd0, dss_peak, 6'd0};
      dss_nonzero        <= dss_sum != 0;
      dss_eval           <= dss_sym_end & dss_sym_ok;
      dss_peak_index_s15 <= dss_peak_index;
    end
  end

  // DECISION (cycle 16)
  wire [DSS_RUN_W-1:0] dss_syms_eff = (cfg_dss_syms == 0) ? 4'd1 : cfg_dss_syms;
  reg [DSS_RUN_W-1:0] dss_run;
  reg [DSS_BIN_IW-1:0] dss_prev_index;
  reg dss_detect;
  wire dss_pass = dss_nonzero & ({4'd0, dss_lhs} >= dss_rhs);
  wire [DSS_BIN_IW-1:0] dss_step = (dss_peak_index_s15 >= dss_prev_index) ?
      dss_peak_index_s15 - dss_prev_index : dss_prev_index - dss_peak_index_s15;
  wire dss_stable = (dss_step <= 5'd1) | (dss_step == DSS_LAST_BIN);
  wire [DSS_RUN_W-1:0] dss_run_next = !dss_pass ? {DSS_RUN_W{1'b0}} :
      !(dss_stable & (dss_run != 0)) ? {{(DSS_RUN_W - 1) {1'b0}}, 1'b1} :
      (dss_run == {DSS_RUN_W{1'b1}}) ? dss_run : dss_run + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dss_run        <= {DSS_RUN_W{1'b0}};
      dss_prev_index <= {DSS_BIN_IW{1'b0}};
      dss_detect     <= 1'b0;
    end else if (dss_flush) begin
      dss_run        <= {DSS_RUN_W{1'b0}};
      dss_prev_index <= {DSS_BIN_IW{1'b0}};
      dss_detect     <= 1'b0;
    end else if (dss_stage[16] & dss_eval) begin
      dss_run <= dss_run_next;
      if (dss_pass) begin
        dss_prev_index <= dss_peak_index_s15;
      end
      if (dss_run_next >= dss_syms_eff) begin
        dss_detect <= 1'b1;
      end
    end
  end

  assign detect = dss_detect;

endmodule
