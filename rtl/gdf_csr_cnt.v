// Bank of saturating event counters with a common clear.
module gdf_csr_cnt #(
    parameter integer COUNT = 35,
    parameter integer WIDTH = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire [      COUNT-1:0] inc,
    output wire [COUNT*WIDTH-1:0] count
);

  genvar i;

  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_cnt
      reg [WIDTH-1:0] cnt_value;

      // Clear wins over an increment in the same cycle.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_value <= {WIDTH{1'b0}};
        end else if (clear) begin
          cnt_value <= {WIDTH{1'b0}};
        end else if (inc[i] && !(&cnt_value)) begin
          cnt_value <= cnt_value + 1'b1;
        end
      end

      assign count[WIDTH*i+:WIDTH] = cnt_value;
    end
  endgenerate

endmodule
