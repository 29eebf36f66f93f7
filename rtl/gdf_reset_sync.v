// Reset synchronizer: asserts asynchronously, releases on the third clock edge.
module gdf_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out,
    output wire rst_done
);

  // The third stage drives every asynchronous reset, which is the purpose of this cell.
  /* verilator lint_off SYNCASYNCNET */
  reg [2:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  reg       done_q;  // data copy, rises with the third stage

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 3'b000;
    end else begin
      sync_q <= {sync_q[1:0], 1'b1};
    end
  end

  // DATA COPY
  // Logic that gates data with the release takes this flop, so the reset tree
  // drives reset pins only. It samples the settled second stage on the same
  // edge as the third stage, so the two rise together. It must not sample the
  // first stage, which can go metastable at the release. It holds itself once
  // set, which keeps synthesis from merging it into the third stage.
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      done_q <= 1'b0;
    end else begin
      done_q <= sync_q[1] | done_q;
    end
  end

  assign rst_n_out = sync_q[2];
  assign rst_done  = done_q;

endmodule
