// Stage A on constant multipliers against the time-shared half-band stage with the same table.
module tb_chz_stage_a;

  `include "gdf_defs.vh"
  `include "gdf_chz_coef.vh"
  `include "gdf_chz_lat.vh"
  `include "gdf_chz_a_width.vh"

  localparam integer CYCLES = 40000;
  localparam integer SEGMENT = 2500;
  // Both lines hold only samples taken after reset from this cycle on.
  localparam integer FILLED = 3 * GDF_CHZ_A_K + GDF_CHZ_LAT_A;

  reg clk;
  reg rst_n;
  reg phase;
  reg signed [11:0] in_i;
  reg signed [11:0] in_q;
  wire ref_valid;
  wire [31:0] ref_i;
  wire [31:0] ref_q;
  wire dut_valid;
  wire [31:0] dut_i;
  wire [31:0] dut_q;
  reg [8*32-1:0] name;
  integer seed;
  integer cycle;
  integer outputs;
  integer changes;
  integer errors;
  reg [31:0] last_i;

  // REFERENCE AND DESIGN
  gdf_chz_hb #(
      .K        (GDF_CHZ_A_K),
      .PERIOD   (2),
      .MULS     (56),
      .IN_W     (GDF_ADC_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_A_COEF),
      .WORDS    (2),
      .FINE     (GDF_CHZ_A_FINE)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (1'b1),
      .in_centre(~phase),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(ref_valid),
      .out_i    (ref_i),
      .out_q    (ref_q)
  );

  gdf_chz_hb_const #(
      .K        (GDF_CHZ_A_K),
      .IN_W     (GDF_ADC_W),
      .SHIFT    (GDF_CHZ_COEF_FRAC),
      .COEF_W   (GDF_CHZ_COEF_W),
      .COEF_FRAC(GDF_CHZ_COEF_FRAC),
      .COEF     (GDF_CHZ_A_COEF),
      .NODES    (GDF_CHZ_A_NODES),
      .NODE_W   (GDF_CHZ_A_NODE_W),
      .WORDS    (2),
      .FINE     (GDF_CHZ_A_FINE)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_centre(~phase),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(dut_valid),
      .out_i    (dut_i),
      .out_q    (dut_q)
  );

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "chz_stage_a";
    rst_n = 1'b0;
    #5 rst_n = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= ~phase;
  end

  // STIMULUS
  // Segments of uniform noise, full-scale signs, a small signal on one rail
  // and a full-scale square wave, so that every term and the largest sums
  // are reached.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_i <= 12'sd0;
      in_q <= 12'sd0;
    end else begin
      case ((cycle / SEGMENT) % 4)
        0: begin
          in_i <= $random(seed);
          in_q <= $random(seed);
        end
        1: begin
          in_i <= $random(seed) & 1 ? 12'sd2047 : -12'sd2048;
          in_q <= $random(seed) & 1 ? 12'sd2047 : -12'sd2048;
        end
        2: begin
          in_i <= $random(seed) % 64;
          in_q <= -12'sd2048;
        end
        default: begin
          in_i <= cycle[2] ? 12'sd2047 : -12'sd2048;
          in_q <= cycle[3] ? -12'sd2048 : 12'sd2047;
        end
      endcase
    end
  end

  // COMPARE
  // The strobe is compared from reset, and both words in every cycle once
  // the lines are filled.
  initial begin
    cycle   = 0;
    outputs = 0;
    changes = 0;
    errors  = 0;
    last_i  = 32'd0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (dut_valid !== ref_valid) begin
        errors = errors + 1;
        if (errors <= 10) $display("cycle %0d: valid %b, expected %b", cycle, dut_valid, ref_valid);
      end
      if (cycle > FILLED && (dut_i !== ref_i || dut_q !== ref_q)) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("cycle %0d: output %h %h, expected %h %h", cycle, dut_i, dut_q, ref_i, ref_q);
      end
      if (cycle > FILLED && ref_valid) begin
        outputs = outputs + 1;
        if (ref_i != last_i) changes = changes + 1;
        last_i = ref_i;
      end
      if (cycle == CYCLES) begin
        if (errors == 0 && changes > outputs / 2)
          $display(
              "PASS %0s: %0d outputs equal, %0d changes of the I words", name, outputs, changes
          );
        else
          $display(
              "FAIL %0s: %0d mismatches in %0d outputs, %0d changes", name, errors, outputs, changes
          );
        $finish;
      end
    end
  end

endmodule
