// Netlist check from X: reset values, known control outputs, APB registers, commit and stream timing.
`timescale 1ns / 1ps
module tb_gate;

  parameter integer NUM_CHAINS = 1;
  parameter integer RUN_CYCLES = 4000;  // after ENABLE, past the common latency
  // Beats from this TS on come from filters that hold post-reset samples only.
  // The filter span on each side of the centre tap is the tree latency, at
  // most 1181 cycles on p20 and s20.
  parameter integer FILLED_TS = 2600;

  localparam integer LATENCY = 1216;
  localparam integer RESET_CYCLES = 8;
  localparam integer APB_WAIT_MAX = 4;
  localparam integer SWAP_WAIT_MAX = 1200;
  localparam integer STREAMS = 5;
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_VERSION = 12'h004;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_STATUS = 12'h00C;
  localparam [11:0] ADDR_TIMESTAMP = 12'h014;
  localparam [11:0] ADDR_MODE = 12'h100;
  localparam [11:0] ADDR_CCA_SEC80 = 12'h18C;
  localparam [11:0] ADDR_ACTIVE_MODE = 12'h300;
  localparam [11:0] ADDR_UNMAPPED = 12'h0FC;

  reg clk;
  reg rst_n;
  reg [NUM_CHAINS-1:0] adc_valid;
  reg [NUM_CHAINS*12-1:0] adc_i;
  reg [NUM_CHAINS*12-1:0] adc_q;
  wire [NUM_CHAINS*7-1:0] rfic_gain_index;
  wire [NUM_CHAINS*2-1:0] rfic_lna_state;
  wire [NUM_CHAINS-1:0] rfic_gain_strobe;
  wire [STREAMS-1:0] tvalid;
  reg tready;
  wire [STREAMS*128-1:0] tdata;
  wire [STREAMS*34-1:0] tuser;
  wire [STREAMS-1:0] tlast;
  wire ofdm_en;
  wire dsss_en;
  wire cca_primary_busy;
  wire [7:0] cca_ed_bitmap;
  wire cca_sec20_busy;
  wire cca_sec40_busy;
  wire cca_sec80_busy;
  wire rx_start;
  wire rx_end;
  wire [2:0] rx_end_reason;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // DEVICE UNDER TEST
  // Stream index: 0 p20, 1 s20, 2 p40, 3 p80, 4 w160
`ifdef GATE_RTL
  gdf_top #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
`else
  gdf_top u_dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid       (adc_valid),
      .adc_i           (adc_i),
      .adc_q           (adc_q),
      .rfic_gain_index (rfic_gain_index),
      .rfic_lna_state  (rfic_lna_state),
      .rfic_gain_strobe(rfic_gain_strobe),
      .p20_tvalid      (tvalid[0]),
      .p20_tready      (tready),
      .p20_tdata       (tdata[0*128+:128]),
      .p20_tuser       (tuser[0*34+:34]),
      .p20_tlast       (tlast[0]),
      .s20_tvalid      (tvalid[1]),
      .s20_tready      (tready),
      .s20_tdata       (tdata[1*128+:128]),
      .s20_tuser       (tuser[1*34+:34]),
      .s20_tlast       (tlast[1]),
      .p40_tvalid      (tvalid[2]),
      .p40_tready      (tready),
      .p40_tdata       (tdata[2*128+:128]),
      .p40_tuser       (tuser[2*34+:34]),
      .p40_tlast       (tlast[2]),
      .p80_tvalid      (tvalid[3]),
      .p80_tready      (tready),
      .p80_tdata       (tdata[3*128+:128]),
      .p80_tuser       (tuser[3*34+:34]),
      .p80_tlast       (tlast[3]),
      .w160_tvalid     (tvalid[4]),
      .w160_tready     (tready),
      .w160_tdata      (tdata[4*128+:128]),
      .w160_tuser      (tuser[4*34+:34]),
      .w160_tlast      (tlast[4]),
      .ofdm_en         (ofdm_en),
      .dsss_en         (dsss_en),
      .fb_valid        (1'b0),
      .fb_rx_num       (4'd0),
      .fb_kind         (3'd0),
      .fb_ok           (1'b0),
      .fb_format       (3'd0),
      .fb_bw           (2'd0),
      .fb_bss_color    (6'd0),
      .fb_ppdu_end     (24'd0),
      .fb_field_end    (24'd0),
      .cca_primary_busy(cca_primary_busy),
      .cca_ed_bitmap   (cca_ed_bitmap),
      .cca_sec20_busy  (cca_sec20_busy),
      .cca_sec40_busy  (cca_sec40_busy),
      .cca_sec80_busy  (cca_sec80_busy),
      .rx_start        (rx_start),
      .rx_end          (rx_end),
      .rx_end_reason   (rx_end_reason),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (3'd0),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr)
  );

  // CLOCK AND CYCLE COUNT
  // cycle is the index of the current cycle, 0 in the first cycle after reset.
  integer cycle;
  integer errors;
  reg out_of_reset;
  integer run_cycles;
  reg short_run;
  reg progress;

  // RUN LENGTH
  // +run_cycles=N shortens the run after ENABLE for a slow netlist simulation.
  // A run shorter than RUN_CYCLES skips the wait for the swap and the beat
  // counts, keeps every other check and reports PASS gate-short. +progress
  // prints the cycle every 100 cycles.
  initial begin
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = RUN_CYCLES;
    short_run = run_cycles < RUN_CYCLES;
    progress  = $test$plusargs("progress");
  end

  always @(posedge clk) begin
    if (progress && cycle % 100 == 0) begin
      $display("cycle %0d at %0t", cycle, $realtime);
      $fflush;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task fail;
    input [8*80-1:0] text;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d: %0s", cycle, text);
    end
  endtask

  // CONTROL OUTPUTS
  wire [24:0] control = {
    tvalid,
    tlast,
    rfic_gain_strobe[0],
    rx_start,
    rx_end,
    cca_primary_busy,
    cca_ed_bitmap,
    cca_sec20_busy,
    cca_sec40_busy,
    cca_sec80_busy,
    pready,
    pslverr
  };
  wire [NUM_CHAINS+3:0] control_more = {rfic_gain_strobe, ofdm_en, dsss_en, rx_end_reason[0]};

  always @(negedge clk) begin
    if (out_of_reset && ((^control) === 1'bx || (^control_more) === 1'bx || (^rx_end_reason) === 1'bx)) begin
      fail("control output unknown");
      if (errors <= 20) $display("  control %b more %b", control, control_more);
    end
  end

  // STREAM CHECK
  // With tready high and empty FIFOs the beat with timestamp ts is offered in
  // cycle ts + L, TS is a multiple of the beat spacing, and zero ADC samples
  // give zero lanes.
  integer beats[0:STREAMS-1];
  integer data_beats[0:STREAMS-1];
  integer last_ts[0:STREAMS-1];
  integer stream;
  integer enable_cycle;
  reg checking_streams;
  reg [23:0] beat_ts;

  function integer spacing;
    input integer index;
    begin
      case (index)
        0, 1: spacing = 16;
        2: spacing = 8;
        3: spacing = 4;
        default: spacing = 2;
      endcase
    end
  endfunction

  always @(negedge clk) begin
    if (checking_streams) begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (tvalid[stream] === 1'b1) begin
          beat_ts = tuser[stream*34+:24];
          if (cycle - LATENCY < enable_cycle) begin
            fail("beat offered before ENABLE plus L");
          end else if (beat_ts !== (cycle - LATENCY)) begin
            fail("beat TS is not the cycle minus L");
            $display("  stream %0d TS %0d", stream, beat_ts);
          end
          if (beat_ts % spacing(stream) != 0) fail("beat TS off the beat spacing");
          if (beats[stream] > 0 && beat_ts != last_ts[stream] + spacing(stream)) begin
            fail("beats not one spacing apart");
          end
          if (beat_ts >= FILLED_TS) begin
            data_beats[stream] = data_beats[stream] + 1;
            if (tdata[stream*128+:128] !== 128'd0) begin
              fail("nonzero or unknown lane on zero input");
              $display("  stream %0d tdata %h", stream, tdata[stream*128+:128]);
            end
          end
          if (tuser[stream*34+24+:10] !== 10'd0 || tlast[stream] !== 1'b0) begin
            fail("tags or tlast without a reception");
          end
          last_ts[stream] = beat_ts;
          beats[stream]   = beats[stream] + 1;
        end
      end
    end
  end

  // APB
  reg [31:0] read_data;
  reg        read_error;
  integer    wait_cycles;
  integer    access_cycle;

  task apb_access;
    input write;
    input [11:0] address;
    input [31:0] data;
    input [3:0] strobes;
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = data;
      pstrb   = write ? strobes : 4'd0;
      @(negedge clk);
      penable = 1'b1;
      wait_cycles = 0;
      while (pready !== 1'b1 && wait_cycles < APB_WAIT_MAX) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (pready !== 1'b1) fail("pready never rose");
      access_cycle = cycle;
      read_data = prdata;
      read_error = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
    end
  endtask

  task apb_read;
    input [11:0] address;
    input [31:0] expected;
    input expected_error;
    begin
      apb_access(1'b0, address, 32'd0, 4'd0);
      if (read_data !== expected || read_error !== expected_error) begin
        fail("APB read");
        $display("  address %h read %h error %b, expected %h error %b", address, read_data,
                 read_error, expected, expected_error);
      end
    end
  endtask

  task apb_write;
    input [11:0] address;
    input [31:0] data;
    input [3:0] strobes;
    input expected_error;
    begin
      apb_access(1'b1, address, data, strobes);
      if (read_error !== expected_error) begin
        fail("APB write");
        $display("  address %h error %b, expected %b", address, read_error, expected_error);
      end
    end
  endtask

  // SEQUENCE
  integer stamp_cycle;
  reg [31:0] stamp;
  integer reset_index;

  initial begin
    cycle = -RESET_CYCLES - 3;
    errors = 0;
    out_of_reset = 1'b0;
    checking_streams = 1'b0;
    enable_cycle = 0;
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      beats[stream] = 0;
      data_beats[stream] = 0;
      last_ts[stream] = 0;
    end
    rst_n = 1'b0;
    adc_valid = {NUM_CHAINS{1'b0}};
    adc_i = {NUM_CHAINS * 12{1'b0}};
    adc_q = {NUM_CHAINS * 12{1'b0}};
    tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;

    // Reset values while reset is asserted
    for (reset_index = 0; reset_index < RESET_CYCLES; reset_index = reset_index + 1) begin
      @(negedge clk);
      if (tvalid !== 5'd0 || rfic_gain_strobe !== {NUM_CHAINS{1'b0}}) fail("stream or RFIC strobe in reset");
      if (rfic_gain_index !== {NUM_CHAINS * 7{1'b0}} || rfic_lna_state !== {NUM_CHAINS * 2{1'b0}}) begin
        fail("RFIC gain in reset");
      end
      if (rx_start !== 1'b0 || rx_end !== 1'b0 || rx_end_reason !== 3'd0) fail("rx outputs in reset");
      if (cca_primary_busy !== 1'b1 || cca_ed_bitmap !== 8'd0) fail("primary CCA in reset");
      if ({cca_sec20_busy, cca_sec40_busy, cca_sec80_busy} !== 3'd0) fail("secondary CCA in reset");
      if (ofdm_en !== 1'b0 || dsss_en !== 1'b0) fail("enables in reset");
      if (pready !== 1'b0 || pslverr !== 1'b0) fail("APB in reset");
    end

    // Release between edges, three edges through the synchronizer
    rst_n = 1'b1;
    adc_valid = {NUM_CHAINS{1'b1}};
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    if (cycle != 0) begin
      $display("FAIL cycle count %0d in the first cycle after reset", cycle);
      errors = errors + 1;
    end
    out_of_reset = 1'b1;

    // Access in the first cycle after reset, then the register map
    apb_read(ADDR_ID, 32'h47444645, 1'b0);
    apb_read(ADDR_VERSION, 32'h00010000, 1'b0);
    apb_read(ADDR_CTRL, 32'h0, 1'b0);
    apb_read(ADDR_STATUS, 32'h0, 1'b0);
    apb_read(ADDR_MODE, 32'h0000080F, 1'b0);
    apb_read(ADDR_ACTIVE_MODE, 32'h0000080F, 1'b0);
    apb_read(ADDR_CCA_SEC80, 32'h00000F20, 1'b0);
    apb_read(ADDR_UNMAPPED, 32'h0, 1'b1);
    apb_write(ADDR_UNMAPPED, 32'hFFFFFFFF, 4'hF, 1'b1);
    apb_read(ADDR_UNMAPPED, 32'h0, 1'b1);
    apb_write(ADDR_ID, 32'h0, 4'hF, 1'b0);
    apb_read(ADDR_ID, 32'h47444645, 1'b0);

    // TIMESTAMP counts cycles
    apb_access(1'b0, ADDR_TIMESTAMP, 32'd0, 4'd0);
    stamp = read_data;
    stamp_cycle = access_cycle;
    repeat (37) @(negedge clk);
    apb_access(1'b0, ADDR_TIMESTAMP, 32'd0, 4'd0);
    if (read_data !== stamp + (access_cycle - stamp_cycle)) begin
      fail("TIMESTAMP does not count cycles");
      $display("  %0d then %0d, %0d cycles apart", stamp, read_data, access_cycle - stamp_cycle);
    end

    // Byte strobes on a program copy, the active copy unchanged
    apb_write(ADDR_MODE, 32'hFFFFF701, 4'b0001, 1'b0);
    apb_read(ADDR_MODE, 32'h00000801, 1'b0);
    apb_read(ADDR_ACTIVE_MODE, 32'h0000080F, 1'b0);

    // ENABLE and COMMIT, the swap follows once the machine reaches LISTEN
    enable_cycle = cycle + 1;
    checking_streams = 1'b1;
    apb_write(ADDR_CTRL, 32'h3, 4'hF, 1'b0);
    wait_cycles = 0;
    read_data = 32'd0;
    while (!short_run && read_data[2] !== 1'b1 && wait_cycles < SWAP_WAIT_MAX) begin
      apb_access(1'b0, ADDR_STATUS, 32'd0, 4'd0);
      wait_cycles = wait_cycles + 3;
    end
    if (!short_run) begin
      if (read_data[2] !== 1'b1) fail("no swap after COMMIT");
      apb_read(ADDR_ACTIVE_MODE, 32'h00000801, 1'b0);
      apb_write(ADDR_STATUS, 32'h4, 4'hF, 1'b0);
      apb_read(ADDR_STATUS, 32'h0, 1'b0);
    end

    // Streams past the common latency
    while (cycle < enable_cycle + run_cycles) @(negedge clk);
    for (stream = 0; stream < STREAMS && !short_run; stream = stream + 1) begin
      if (beats[stream] < (RUN_CYCLES - LATENCY) / spacing(stream) - 2 || data_beats[stream] < 4) begin
        $display("FAIL stream %0d gave %0d beats, %0d after the filters filled", stream,
                 beats[stream], data_beats[stream]);
        errors = errors + 1;
      end
    end

    $display("beats p20 %0d s20 %0d p40 %0d p80 %0d w160 %0d, zero lanes checked on %0d %0d %0d %0d %0d",
             beats[0], beats[1], beats[2], beats[3], beats[4], data_beats[0], data_beats[1],
             data_beats[2], data_beats[3], data_beats[4]);
    if (errors == 0 && short_run) begin
      $display("swap and beat counts not checked, %0d cycles after ENABLE", run_cycles);
      $display("PASS gate-short");
    end else if (errors == 0) begin
      $display("PASS gate");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish(0);
  end

  // WATCHDOG
  initial begin
    #1;
    #((run_cycles + 2000) * 10);
    $display("FAIL watchdog");
    $finish(0);
  end

endmodule
