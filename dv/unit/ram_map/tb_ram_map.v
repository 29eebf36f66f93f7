// RAM wrapper against its own reference memory, random accesses with read-write collisions and idle reads.
`timescale 1ns / 1ps
module tb_ram_map;

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = 6;
  parameter integer CYCLES = 20000;
  parameter integer SEED = 1;

  localparam integer WATCHDOG = CYCLES + 100;

  reg clk;
  reg wr_en;
  reg rd_en;
  reg [ADDR_W-1:0] wr_addr;
  reg [ADDR_W-1:0] rd_addr;
  reg [WIDTH-1:0] wr_data;
  wire [WIDTH-1:0] rd_data;

  // DEVICE UNDER TEST
  gdf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // REFERENCE MEMORY
  reg [WIDTH-1:0] ref_mem[0:DEPTH-1];
  reg ref_known[0:DEPTH-1];
  reg [WIDTH-1:0] ref_data;
  reg ref_data_known;
  reg ref_from_read;
  reg ref_collision;

  always @(posedge clk) begin
    ref_from_read = 1'b0;
    ref_collision = 1'b0;
    if (rd_en) begin
      ref_data = ref_mem[rd_addr];
      ref_data_known = ref_known[rd_addr];
      ref_from_read = 1'b1;
      ref_collision = wr_en && (wr_addr == rd_addr);
    end
    if (wr_en) begin
      ref_mem[wr_addr] = wr_data;
      ref_known[wr_addr] = 1'b1;
    end
  end

  // STIMULUS
  integer seed;
  integer cycle;
  integer phase;
  integer draw;
  integer fill_addr;
  integer trace;
  integer index;
  reg [1023:0] trace_name;

  function [WIDTH-1:0] random_word;
    input integer dummy;
    integer part;
    begin
      random_word = {WIDTH{1'b0}};
      for (part = 0; part < WIDTH; part = part + 32) begin
        random_word = (random_word << 32) | $unsigned($random(seed));
      end
    end
  endfunction

  function [ADDR_W-1:0] random_addr;
    input integer dummy;
    begin
      random_addr = $unsigned($random(seed)) % DEPTH;
    end
  endfunction

  // Phases: a fill with random reads, random traffic with forced
  // collisions, then sparse reads so that rd_data must hold for many cycles.
  task drive;
    begin
      phase = (cycle < DEPTH) ? 0 : ((cycle < CYCLES / 2) ? 1 : 2);
      wr_data = random_word(0);
      draw = $unsigned($random(seed)) % 100;
      case (phase)
        0: begin
          wr_en   = 1'b1;
          wr_addr = fill_addr;
          rd_en   = (draw < 50);
          rd_addr = random_addr(0);
          fill_addr = fill_addr + 1;
        end
        1: begin
          wr_en   = (draw % 4) != 0;
          rd_en   = (draw < 70);
          wr_addr = random_addr(0);
          rd_addr = (draw < 25) ? wr_addr : random_addr(0);
        end
        default: begin
          wr_en   = (draw < 30);
          rd_en   = (draw < 8);
          wr_addr = random_addr(0);
          rd_addr = (draw < 4) ? wr_addr : random_addr(0);
        end
      endcase
    end
  endtask

  // CHECK
  integer errors;
  integer checked;
  integer collisions;
  integer holds;
  integer x_words;
  reg [WIDTH-1:0] ref_now;
  reg ref_now_known;
  reg after_read;
  reg after_collision;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    if ($value$plusargs("trace=%s", trace_name)) begin
      trace = $fopen(trace_name, "w");
    end else begin
      trace = 0;
    end
    errors = 0;
    checked = 0;
    collisions = 0;
    holds = 0;
    x_words = 0;
    fill_addr = 0;
    ref_now_known = 1'b0;
    ref_data_known = 1'b0;
    ref_from_read = 1'b0;
    ref_collision = 1'b0;
    for (index = 0; index < DEPTH; index = index + 1) ref_known[index] = 1'b0;
    clk = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = {ADDR_W{1'b0}};
    rd_addr = {ADDR_W{1'b0}};
    wr_data = {WIDTH{1'b0}};

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      drive;
      #5 clk = 1'b1;
      #1;
      after_read = ref_from_read;
      after_collision = ref_collision;
      if (ref_from_read) begin
        ref_now = ref_data;
        ref_now_known = ref_data_known;
      end
      if (trace != 0) $fdisplay(trace, "%0d %h", cycle, rd_data);
      if (ref_now_known) begin
        if (rd_data !== ref_now) begin
          errors = errors + 1;
          if (errors <= 10) begin
            $display("FAIL cycle %0d rd_data %h expected %h (%s)", cycle, rd_data, ref_now,
                     after_read ? "read" : "hold");
          end
        end
        checked = checked + 1;
        if (after_collision) collisions = collisions + 1;
        if (!after_read) holds = holds + 1;
      end else if (after_read) begin
        x_words = x_words + 1;
      end
      #4 clk = 1'b0;
    end

    if (trace != 0) $fclose(trace);
    $display("checked %0d words, %0d after a collision, %0d held, %0d reads of unwritten words",
             checked, collisions, holds, x_words);
    if (checked < CYCLES / 4) begin
      $display("FAIL too few checked words");
      errors = errors + 1;
    end
    if (collisions < 100) begin
      $display("FAIL too few read-write collisions");
      errors = errors + 1;
    end
    if (holds < CYCLES / 10) begin
      $display("FAIL too few held words");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("OK");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish(0);
  end

  // WATCHDOG
  initial begin
    #(WATCHDOG * 10);
    $display("FAIL watchdog");
    $finish(0);
  end

endmodule
