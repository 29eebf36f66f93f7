// Formal top of the stream FIFO: one tracked word must leave at its place in the order.
module gdf_chz_fifo_formal (
    input wire       clk,
    input wire       wr_en,
    input wire [3:0] wr_data,
    input wire       rd_en,
    input wire       watch
);
  localparam integer WIDTH = 4;
  localparam integer DEPTH = 4;
  localparam integer ADDR_W = 2;

  // reset over the first two cycles
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd2);
  always @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  wire [WIDTH-1:0] rd_data;
  wire empty;
  wire full;

  gdf_chz_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_data(rd_data),
      .empty  (empty),
      .full   (full)
  );

  // WORDS HELD
  reg [ADDR_W:0] held;
  always @(posedge clk) begin
    if (!rst_n) held <= {(ADDR_W + 1) {1'b0}};
    else held <= held + {{ADDR_W{1'b0}}, wr_en} - {{ADDR_W{1'b0}}, rd_en};
  end

  // The stream stage writes into a full FIFO only in a cycle that pops it.
  always @(*) begin
    if (rst_n) begin
      assume (!rd_en || (held != {(ADDR_W + 1) {1'b0}}));
      assume (!wr_en || rd_en || (held != DEPTH[ADDR_W:0]));
    end
  end

  // TRACKED WORD
  reg              armed;
  reg  [WIDTH-1:0] token;
  reg  [ ADDR_W:0] ahead;
  wire             take = rst_n && wr_en && watch && !armed;
  wire             token_out = armed && rd_en && (ahead == {(ADDR_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      ahead <= {(ADDR_W + 1) {1'b0}};
    end else if (take) begin
      armed <= 1'b1;
      token <= wr_data;
      ahead <= held - {{ADDR_W{1'b0}}, rd_en};
    end else if (token_out) begin
      armed <= 1'b0;
    end else if (armed && rd_en) begin
      ahead <= ahead - {{ADDR_W{1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_empty : assert (empty == (held == {(ADDR_W + 1) {1'b0}}));
      p_full : assert (full == (held == DEPTH[ADDR_W:0]));
      p_token_order : assert (!token_out || (rd_data == token));
      p_token_held : assert (!armed || (ahead < held));
    end
  end

endmodule
