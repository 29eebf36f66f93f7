// Fixed delay of a leg that carries one beat every SPACING cycles.
module gdf_chz_delay #(
    parameter integer WIDTH   = 128,
    parameter integer DELAY   = 64,
    parameter integer SPACING = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    output wire [WIDTH-1:0] out_data
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      v = value - 1;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
    end
  endfunction

  // RING SIZE
  // A beat written in cycle w is read in w + DELAY - 1, after LAG more writes.
  localparam integer LAG = (DELAY - 1 + SPACING - 1) / SPACING;
  localparam integer SLOTS = LAG + 1;
  localparam integer ADDR_W = (clog2(SLOTS) < 1) ? 1 : clog2(SLOTS);
  localparam integer PHASE = (DELAY - 1) % SPACING;
  localparam integer RAM_BITS_MAX = 4096;
  localparam [ADDR_W-1:0] LAST_SLOT = SLOTS[ADDR_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] FILL_SLOT = LAG[ADDR_W-1:0] - 1'b1;

  reg  [ADDR_W-1:0] wr_ptr;
  reg               filled;
  wire              rd_en;
  wire [ADDR_W-1:0] rd_addr;

  // WRITE POINTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      filled <= 1'b0;
    end else if (in_valid) begin
      wr_ptr <= (wr_ptr == LAST_SLOT) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
      if (wr_ptr == FILL_SLOT) begin
        filled <= 1'b1;
      end
    end
  end

  // READ STROBE
  // The input is periodic, so the read strobe is the write strobe delayed by
  // the remainder of the delay over the spacing.
  generate
    if (PHASE == 0) begin : g_phase0
      assign rd_en = in_valid;
    end else if (PHASE == 1) begin : g_phase1
      reg strobe_pipe;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          strobe_pipe <= 1'b0;
        end else begin
          strobe_pipe <= in_valid;
        end
      end
      assign rd_en = strobe_pipe;
    end else begin : g_phase
      reg [PHASE-1:0] strobe_pipe;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          strobe_pipe <= {PHASE{1'b0}};
        end else begin
          strobe_pipe <= {strobe_pipe[PHASE-2:0], in_valid};
        end
      end
      assign rd_en = strobe_pipe[PHASE-1];
    end
  endgenerate

  assign rd_addr = (wr_ptr == LAST_SLOT) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= rd_en & filled;
    end
  end

  // STORAGE
  generate
    if (SLOTS * WIDTH > RAM_BITS_MAX) begin : g_ram
      gdf_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (in_valid),
          .wr_addr(wr_ptr),
          .wr_data(in_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(out_data)
      );
    end else begin : g_regs
      reg [WIDTH-1:0] mem     [0:SLOTS-1];
      reg [WIDTH-1:0] rd_data;
      always @(posedge clk) begin
        if (in_valid) begin
          mem[wr_ptr] <= in_data;
        end
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
      assign out_data = rd_data;
    end
  endgenerate

endmodule
