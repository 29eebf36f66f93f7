// Formal top of the stream FIFO: one tracked word must leave at its place in the order.
module gdf_chz_fifo_formal #(
    parameter integer WIDTH  = 4,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input wire             clk,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_en,
    input wire             watch
);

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
      // induction helpers on the FIFO registers, for a power-of-two depth
      h_count : assert (u_fifo.count == held);
      h_held : assert (held <= DEPTH[ADDR_W:0]);
      h_pointers : assert (u_fifo.wr_ptr == u_fifo.rd_ptr + held[ADDR_W-1:0]);
      h_slot : assert (!armed || (u_fifo.mem[u_fifo.rd_ptr+ahead[ADDR_W-1:0]] == token));
    end
  end

endmodule
