// Bound checks of an OFDM chain: its shared multiplier and its stepped template correlation.
// The checks disable on the asynchronous reset, as every bound checker does.
/* verilator lint_off SYNCASYNCNET */
module gdf_ofd_chain_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         shift,
    input logic         run,
    input logic [  3:0] step,
    input logic         last,
    input logic [127:0] cfg_tmpl,
    input logic [ 24:0] xc_i,
    input logic [ 24:0] xc_q,
    input logic [ 15:0] line_i  [0:16],
    input logic [ 15:0] line_q  [0:16],
    input logic         flush,
    input logic [  9:1] stage,
    input logic [ 15:0] mul_a,
    input logic [ 15:0] mul_b,
    input logic [ 15:0] mul_c,
    input logic [ 15:0] mul_d,
    input logic [ 32:0] prod_i,
    input logic [ 32:0] prod_q
);

  // X is checked only when the template stood since before the previous shift, which started the
  // steps of its partial sum. A write clears the shift count.
  logic [127:0] tmpl_prev;
  logic [  1:0] tmpl_shifts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_prev   <= '0;
      tmpl_shifts <= '0;
    end else begin
      tmpl_prev <= cfg_tmpl;
      if (cfg_tmpl != tmpl_prev) begin
        tmpl_shifts <= '0;
      end else if (shift && (tmpl_shifts != 2'd3)) begin
        tmpl_shifts <= tmpl_shifts + 2'd1;
      end
    end
  end

  // X OVER THE LINE
  // X of the detector notes, section "Per-chain sums", with s[n] in line place 0.
  function automatic logic [49:0] x_sum(input logic [127:0] taps, input logic [15:0] li[0:16],
                                        input logic [15:0] lq[0:16]);
    int sum_i, sum_q, ti, tq, si, sq;
    sum_i = 0;
    sum_q = 0;
    for (int k = 0; k < 16; k++) begin
      ti = int'($signed(taps[8*k+:4]));
      tq = int'($signed(taps[8*k+4+:4]));
      si = int'($signed(li[15-k]));
      sq = int'($signed(lq[15-k]));
      sum_i += ti * si + tq * sq;
      sum_q += ti * sq - tq * si;
    end
    return {sum_q[24:0], sum_i[24:0]};
  endfunction

  wire [49:0] x_ref = x_sum(cfg_tmpl, line_i, line_q);

  // SHARED MULTIPLIER
  // Stages 2 to 9 each take the multiplier for one product of their own sample, so no two
  // samples may hold these stages together and every stage must follow the one before.
  a_mul_one_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage[9:2]))
  else $error("gdf_ofd_chain: two samples on the shared multiplier");

  a_mul_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stage[8:1]) && !flush |=> (stage[9:2] == $past(
      stage[8:1]
  )))
  else $error("gdf_ofd_chain: a sample left the multiplier schedule early");

  // The three-product form against the four real products of the operands.
  logic signed [32:0] ref_i;
  logic signed [32:0] ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_i <= '0;
      ref_q <= '0;
    end else begin
      ref_i <= 33'($signed(mul_a) * $signed(mul_c)) + 33'($signed(mul_b) * $signed(mul_d));
      ref_q <= 33'($signed(mul_b) * $signed(mul_c)) - 33'($signed(mul_a) * $signed(mul_d));
    end
  end

  a_mul_product :
  assert property (@(posedge clk) disable iff (!rst_n) (prod_i == ref_i) && (prod_q == ref_q))
  else $error("gdf_ofd_chain: complex product differs from its four real products");

  a_steps_done :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> (!run || (step == 4'd15)))
  else $error("gdf_ofd_chain: line shift before the template steps of the previous sample ended");

  a_template_sum :
  assert property (@(posedge clk) disable iff (!rst_n) (last && (tmpl_shifts >= 2'd2)) |=> ({xc_q, xc_i} == x_ref))
  else $error("gdf_ofd_chain: X differs from the template sum over the line");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gdf_ofd_chain gdf_ofd_chain_sva u_ofd_chain_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .shift   (stage[3]),
    .run     (ofd_tmpl_run),
    .step    (ofd_tmpl_step),
    .last    (ofd_tprod_last),
    .cfg_tmpl(cfg_tmpl),
    .xc_i    (xc_i),
    .xc_q    (xc_q),
    .line_i  (ofd_tsr_i),
    .line_q  (ofd_tsr_q),
    .flush   (flush),
    .stage   (stage[9:1]),
    .mul_a   (ofd_mul_a),
    .mul_b   (ofd_mul_b),
    .mul_c   (ofd_mul_c),
    .mul_d   (ofd_mul_d),
    .prod_i  (ofd_prod_i),
    .prod_q  (ofd_prod_q)
);
