// Single-port RAM wrapper with a registered read.
module gdf_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output reg  [ WIDTH-1:0] rd_data
);

`ifdef GDF_SYNTH_MACROS

  // MACRO TILING
  localparam integer TILE_DEPTH = 256;
  localparam integer TILE_WIDTH = 32;
  localparam integer TILE_AW = 8;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer ROW_W = (ADDR_W > TILE_AW) ? ADDR_W - TILE_AW : 1;
  localparam integer PAD_W = COLS * TILE_WIDTH - WIDTH;
  localparam integer ADDR_PAD_W = TILE_AW + ROW_W - ADDR_W;

  wire [COLS*TILE_WIDTH-1:0] ram_wr_data;
  wire [  TILE_AW+ROW_W-1:0] ram_addr;
  wire [COLS*TILE_WIDTH-1:0] ram_tile_data[0:ROWS-1];

  generate
    if (PAD_W > 0) begin : g_data_pad
      assign ram_wr_data = {{PAD_W{1'b0}}, wr_data};
    end else begin : g_data_exact
      assign ram_wr_data = wr_data;
    end

    if (ADDR_PAD_W > 0) begin : g_addr_pad
      assign ram_addr = {{ADDR_PAD_W{1'b0}}, addr};
    end else begin : g_addr_exact
      assign ram_addr = addr;
    end
  endgenerate

  wire [ROW_W-1:0] ram_row = ram_addr[TILE_AW+:ROW_W];

  // The macro also reads during a write and leaves its output undefined
  // without an access, so rd_data is held here except after a read.
  reg              ram_rd_q;
  reg  [ROW_W-1:0] ram_row_q;
  reg  [WIDTH-1:0] ram_hold_q;
  wire [WIDTH-1:0] ram_rd_word = ram_tile_data[ram_row_q][WIDTH-1:0];

  always @(posedge clk) begin
    ram_rd_q <= en && !wr_en;
    if (en) begin
      ram_row_q <= ram_row;
    end
  end

  always @(posedge clk) begin
    ram_hold_q <= rd_data;
  end

  always @(*) begin
    rd_data = ram_rd_q ? ram_rd_word : ram_hold_q;
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire ram_row_en = en && (ram_row == row);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ram_row_en),
            .we_in  (wr_en),
            .addr_in(ram_addr[TILE_AW-1:0]),
            .wd_in  (ram_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (ram_tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

`else

  // Behavioural model. A write cycle leaves the read data unchanged.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

`endif

endmodule
