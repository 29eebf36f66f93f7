// Fixed register pipeline of STAGES cycles, at least one.
module gdf_chz_pipe #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  generate
    if (STAGES > 0) begin : g_regs
      reg [WIDTH-1:0] stage[0:STAGES-1];
      integer index;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (index = 0; index < STAGES; index = index + 1) begin
            stage[index] <= {WIDTH{1'b0}};
          end
        end else begin
          stage[0] <= in_data;
          for (index = 1; index < STAGES; index = index + 1) begin
            stage[index] <= stage[index-1];
          end
        end
      end
      assign out_data = stage[STAGES-1];
    end
  endgenerate

endmodule
