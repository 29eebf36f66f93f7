// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module gdf_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out,
    output wire rst_done
);

  // The second stage drives every asynchronous reset, which is the purpose of this cell.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  reg       done_q;  // data copy, one cycle behind the second stage

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // DATA COPY
  // Logic that gates data with the release takes this flop, so the reset tree
  // drives reset pins only. It samples the second stage, not the first, because
  // the first can go metastable at the release and two flops sampling it may
  // resolve a cycle apart.
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      done_q <= 1'b0;
    end else begin
      done_q <= sync_q[1];
    end
  end

  assign rst_n_out = sync_q[1];
  assign rst_done  = done_q;

endmodule
