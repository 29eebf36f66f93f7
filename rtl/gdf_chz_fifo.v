// Stream FIFO in registers, the oldest word shown at the output.
module gdf_chz_fifo #(
    parameter integer WIDTH  = 163,
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             empty,
    output wire             full
);

  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];
  localparam [ADDR_W-1:0] LAST_SLOT = DEPTH[ADDR_W-1:0] - 1'b1;

  reg [ WIDTH-1:0] mem    [0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [  ADDR_W:0] count;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_ptr] <= wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (wr_en) begin
        wr_ptr <= (wr_ptr == LAST_SLOT) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (rd_en) begin
        rd_ptr <= (rd_ptr == LAST_SLOT) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;
      end
      case ({
        wr_en, rd_en
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  assign rd_data = mem[rd_ptr];
  assign empty = (count == {(ADDR_W + 1) {1'b0}});
  assign full = (count == FULL_COUNT);

endmodule
