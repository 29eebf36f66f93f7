// Minimum-phase decimator by two on time-shared multipliers.
module gdf_chz_meas_fir #(
    parameter integer N = 4,  // taps
    parameter integer PERIOD = 4,  // cycles per output, a power of two
    parameter integer MULS = 1,  // multipliers per rail
    parameter integer IN_W = 16,
    parameter integer SHIFT = 16,
    parameter integer COEF_W = 18,
    parameter [N*COEF_W-1:0] COEF = {N * COEF_W{1'b0}}
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   in_valid,
    input  wire                   in_last,    // newest sample of an output
    input  wire signed [IN_W-1:0] in_i,
    input  wire signed [IN_W-1:0] in_q,
    output reg                    out_valid,
    output wire        [    15:0] out_i,
    output wire        [    15:0] out_q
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

  localparam integer SLOTS = (N + MULS - 1) / MULS;
  localparam integer LEVELS = levels(MULS);
  localparam integer SLOT_W = (PERIOD > 1) ? clog2(PERIOD) : 1;
  localparam integer PROD_W = IN_W + COEF_W;
  localparam integer ACC_W = PROD_W + clog2(N) + 1;
  localparam integer LINE = N + 1;
  localparam integer N1 = (MULS + 3) / 4;
  localparam integer N2 = (N1 + 3) / 4;
  localparam integer FLAG_DEPTH = 1 + LEVELS;
  localparam integer SLOT_LAST_I = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_I[SLOT_W-1:0];
  localparam signed [ACC_W-1:0] ROUND = {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
  localparam signed [ACC_W-SHIFT-1:0] SAT_HI = {{(ACC_W - SHIFT - 16) {1'b0}}, 16'h7fff};
  localparam signed [ACC_W-SHIFT-1:0] SAT_LO = {{(ACC_W - SHIFT - 16) {1'b1}}, 16'h8001};

  integer n;

  // DELAY LINE
  reg signed [IN_W-1:0] fir_line_i[0:LINE-1];
  reg signed [IN_W-1:0] fir_line_q[0:LINE-1];

  always @(posedge clk) begin
    if (clear) begin
      for (n = 0; n < LINE; n = n + 1) begin
        fir_line_i[n] <= {IN_W{1'b0}};
        fir_line_q[n] <= {IN_W{1'b0}};
      end
    end else if (in_valid) begin
      fir_line_i[0] <= in_i;
      fir_line_q[0] <= in_q;
      for (n = 1; n < LINE; n = n + 1) begin
        fir_line_i[n] <= fir_line_i[n-1];
        fir_line_q[n] <= fir_line_q[n-1];
      end
    end
  end

  // SLOT SEQUENCE
  // The slots of an output start in the cycle after its newest sample enters.
  // The next input arrives half a period later and shifts the line under the
  // running slots, so from then on every tap is read one place further down.
  reg [SLOT_W-1:0] fir_slot;
  reg              fir_primed;
  reg              fir_shifted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_slot    <= {SLOT_W{1'b0}};
      fir_primed  <= 1'b0;
      fir_shifted <= 1'b0;
    end else if (in_valid && in_last) begin
      fir_slot    <= {SLOT_W{1'b0}};
      fir_primed  <= 1'b1;
      fir_shifted <= 1'b0;
    end else begin
      fir_slot    <= fir_slot + 1'b1;
      fir_shifted <= fir_shifted | in_valid;
    end
  end

  wire fir_active;

  generate
    if (SLOTS == PERIOD) begin : g_busy
      assign fir_active = fir_primed;
    end else begin : g_idle
      assign fir_active = fir_primed && (fir_slot <= SLOT_LAST);
    end
  endgenerate
  wire fir_first = fir_active && (fir_slot == {SLOT_W{1'b0}});
  wire fir_last = fir_active && (fir_slot == SLOT_LAST);

  // {active, first, last} per pipeline stage, index 0 is the product register
  reg [2:0] fir_flags[0:FLAG_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < FLAG_DEPTH; n = n + 1) fir_flags[n] <= 3'b000;
    end else begin
      fir_flags[0] <= {fir_active, fir_first, fir_last};
      for (n = 1; n < FLAG_DEPTH; n = n + 1) fir_flags[n] <= fir_flags[n-1];
    end
  end

  // SELECT AND MULTIPLY
  reg signed  [PROD_W-1:0] fir_prod_i[0:MULS-1];
  reg signed  [PROD_W-1:0] fir_prod_q[0:MULS-1];
  wire signed [ ACC_W-1:0] fir_term_i[0:4*N1-1];
  wire signed [ ACC_W-1:0] fir_term_q[0:4*N1-1];

  genvar m;
  genvar s;
  generate
    for (m = 0; m < MULS; m = m + 1) begin : g_mul
      // Taps past N carry a zero coefficient and read a valid place.
      wire signed [  IN_W-1:0] tap_i    [0:2*PERIOD-1];
      wire signed [  IN_W-1:0] tap_q    [0:2*PERIOD-1];
      wire signed [COEF_W-1:0] slot_coef[  0:PERIOD-1];

      for (s = 0; s < PERIOD; s = s + 1) begin : g_slot
        localparam integer TAP = m * SLOTS + ((s < SLOTS) ? s : 0);
        localparam integer TAP_USED = (TAP > N - 1) ? N - 1 : TAP;

        assign tap_i[2*s] = fir_line_i[TAP_USED];
        assign tap_q[2*s] = fir_line_q[TAP_USED];
        assign tap_i[2*s+1] = fir_line_i[TAP_USED+1];
        assign tap_q[2*s+1] = fir_line_q[TAP_USED+1];
        assign slot_coef[s] = (s < SLOTS && TAP < N) ? COEF[TAP_USED*COEF_W+:COEF_W] : {COEF_W{1'b0}};
      end

      wire [SLOT_W:0] place = {fir_slot, fir_shifted};

      always @(posedge clk) begin
        if (clear) begin
          fir_prod_i[m] <= {PROD_W{1'b0}};
          fir_prod_q[m] <= {PROD_W{1'b0}};
        end else if (fir_active) begin
          fir_prod_i[m] <= tap_i[place] * slot_coef[fir_slot];
          fir_prod_q[m] <= tap_q[place] * slot_coef[fir_slot];
        end
      end
    end

    for (m = 0; m < 4 * N1; m = m + 1) begin : g_term
      if (m < MULS) begin : g_used
        assign fir_term_i[m] = {{(ACC_W - PROD_W) {fir_prod_i[m][PROD_W-1]}}, fir_prod_i[m]};
        assign fir_term_q[m] = {{(ACC_W - PROD_W) {fir_prod_q[m][PROD_W-1]}}, fir_prod_q[m]};
      end else begin : g_pad
        assign fir_term_i[m] = {ACC_W{1'b0}};
        assign fir_term_q[m] = {ACC_W{1'b0}};
      end
    end
  endgenerate

  // ADDER TREE
  // Four terms per level, two adds deep, up to 16 multipliers.
  wire signed [ACC_W-1:0] fir_tree_i;
  wire signed [ACC_W-1:0] fir_tree_q;

  generate
    if (LEVELS == 0) begin : g_tree0
      assign fir_tree_i = fir_term_i[0];
      assign fir_tree_q = fir_term_q[0];
    end else begin : g_tree
      reg signed [ACC_W-1:0] lvl1_i[0:N1-1];
      reg signed [ACC_W-1:0] lvl1_q[0:N1-1];

      always @(posedge clk) begin
        for (n = 0; n < N1; n = n + 1) begin
          if (clear) begin
            lvl1_i[n] <= {ACC_W{1'b0}};
            lvl1_q[n] <= {ACC_W{1'b0}};
          end else if (fir_flags[0][2]) begin
            lvl1_i[n] <= (fir_term_i[4*n] + fir_term_i[4*n+1]) + (fir_term_i[4*n+2] + fir_term_i[4*n+3]);
            lvl1_q[n] <= (fir_term_q[4*n] + fir_term_q[4*n+1]) + (fir_term_q[4*n+2] + fir_term_q[4*n+3]);
          end
        end
      end

      if (LEVELS == 1) begin : g_out1
        assign fir_tree_i = lvl1_i[0];
        assign fir_tree_q = lvl1_q[0];
      end else begin : g_up2
        wire signed [ACC_W-1:0] pad1_i [0:4*N2-1];
        wire signed [ACC_W-1:0] pad1_q [0:4*N2-1];
        reg signed  [ACC_W-1:0] lvl2_i;
        reg signed  [ACC_W-1:0] lvl2_q;

        for (m = 0; m < 4 * N2; m = m + 1) begin : g_pad1
          if (m < N1) begin : g_used
            assign pad1_i[m] = lvl1_i[m];
            assign pad1_q[m] = lvl1_q[m];
          end else begin : g_zero
            assign pad1_i[m] = {ACC_W{1'b0}};
            assign pad1_q[m] = {ACC_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          if (clear) begin
            lvl2_i <= {ACC_W{1'b0}};
            lvl2_q <= {ACC_W{1'b0}};
          end else if (fir_flags[1][2]) begin
            lvl2_i <= (pad1_i[0] + pad1_i[1]) + (pad1_i[2] + pad1_i[3]);
            lvl2_q <= (pad1_q[0] + pad1_q[1]) + (pad1_q[2] + pad1_q[3]);
          end
        end

        assign fir_tree_i = lvl2_i;
        assign fir_tree_q = lvl2_q;
      end
    end
  endgenerate

  // ACCUMULATE
  wire [2:0] fir_flags_acc = fir_flags[FLAG_DEPTH-1];
  reg signed [ACC_W-1:0] fir_acc_i;
  reg signed [ACC_W-1:0] fir_acc_q;
  reg fir_done;

  always @(posedge clk) begin
    if (clear) begin
      fir_acc_i <= {ACC_W{1'b0}};
      fir_acc_q <= {ACC_W{1'b0}};
    end else if (fir_flags_acc[1]) begin
      fir_acc_i <= fir_tree_i + ROUND;
      fir_acc_q <= fir_tree_q + ROUND;
    end else if (fir_flags_acc[2]) begin
      fir_acc_i <= fir_acc_i + fir_tree_i;
      fir_acc_q <= fir_acc_q + fir_tree_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_done  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      fir_done  <= fir_flags_acc[0];
      out_valid <= fir_done;
    end
  end

  // ROUND AND SATURATE
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the shift only carry the rounding.
  wire signed [      ACC_W-1:0] fir_acc_i_w = fir_acc_i;
  wire signed [      ACC_W-1:0] fir_acc_q_w = fir_acc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ACC_W-SHIFT-1:0] fir_res_i = fir_acc_i_w[ACC_W-1:SHIFT];
  wire signed [ACC_W-SHIFT-1:0] fir_res_q = fir_acc_q_w[ACC_W-1:SHIFT];
  reg signed  [           15:0] fir_out_i;
  reg signed  [           15:0] fir_out_q;

  always @(posedge clk) begin
    if (clear) begin
      fir_out_i <= 16'sd0;
      fir_out_q <= 16'sd0;
    end else if (fir_done) begin
      fir_out_i <= (fir_res_i > SAT_HI) ? 16'sd32767 : (fir_res_i < SAT_LO) ? -16'sd32767 : fir_res_i[15:0];
      fir_out_q <= (fir_res_q > SAT_HI) ? 16'sd32767 : (fir_res_q < SAT_LO) ? -16'sd32767 : fir_res_q[15:0];
    end
  end

  assign out_i = fir_out_i;
  assign out_q = fir_out_q;

endmodule
