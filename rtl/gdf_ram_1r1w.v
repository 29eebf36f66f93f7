// Simple dual-port RAM wrapper, one write and one registered read port.
module gdf_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

`ifdef GDF_SYNTH_MACROS

  // MACRO TILING
  localparam integer TILE_DEPTH = (DEPTH > 64) ? 128 : ((DEPTH > 32) ? 64 : 32);
  localparam integer TILE_WIDTH = (DEPTH > 32) ? 64 : 46;
  localparam integer TILE_AW = (DEPTH > 64) ? 7 : ((DEPTH > 32) ? 6 : 5);
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer ROW_W = (ADDR_W > TILE_AW) ? ADDR_W - TILE_AW : 1;
  localparam integer PAD_W = COLS * TILE_WIDTH - WIDTH;
  localparam integer ADDR_PAD_W = TILE_AW + ROW_W - ADDR_W;

  wire [COLS*TILE_WIDTH-1:0] ram_wr_data;
  wire [  TILE_AW+ROW_W-1:0] ram_wr_addr;
  wire [  TILE_AW+ROW_W-1:0] ram_rd_addr;
  wire [COLS*TILE_WIDTH-1:0] ram_tile_data[0:ROWS-1];

  generate
    if (PAD_W > 0) begin : g_data_pad
      assign ram_wr_data = {{PAD_W{1'b0}}, wr_data};
    end else begin : g_data_exact
      assign ram_wr_data = wr_data;
    end

    if (ADDR_PAD_W > 0) begin : g_addr_pad
      assign ram_wr_addr = {{ADDR_PAD_W{1'b0}}, wr_addr};
      assign ram_rd_addr = {{ADDR_PAD_W{1'b0}}, rd_addr};
    end else begin : g_addr_exact
      assign ram_wr_addr = wr_addr;
      assign ram_rd_addr = rd_addr;
    end
  endgenerate

  wire [ROW_W-1:0] ram_wr_row = ram_wr_addr[TILE_AW+:ROW_W];
  wire [ROW_W-1:0] ram_rd_row = ram_rd_addr[TILE_AW+:ROW_W];

  // The regfile output is undefined after a cycle without a read, so the
  // wrapper keeps its own copy to hold rd_data like the behavioural model.
  reg              ram_rd_en_q;
  reg  [ROW_W-1:0] ram_rd_row_q;
  reg  [WIDTH-1:0] ram_hold_q;
  wire [WIDTH-1:0] ram_rd_word = ram_tile_data[ram_rd_row_q][WIDTH-1:0];

  always @(posedge clk) begin
    ram_rd_en_q <= rd_en;
    if (rd_en) begin
      ram_rd_row_q <= ram_rd_row;
    end
  end

  always @(posedge clk) begin
    ram_hold_q <= rd_data;
  end

  always @(*) begin
    rd_data = ram_rd_en_q ? ram_rd_word : ram_hold_q;
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire ram_row_wr = wr_en && (ram_wr_row == row);
      wire ram_row_rd = rd_en && (ram_rd_row == row);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (TILE_DEPTH == 128) begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_row_rd),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(ram_tile_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_row_wr),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (ram_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_row_rd),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(ram_tile_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_row_wr),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (ram_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ram_row_rd),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(ram_tile_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_row_wr),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (ram_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

`else

  // Behavioural model. A read of the address written in the same cycle returns the old word.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

`endif

endmodule
