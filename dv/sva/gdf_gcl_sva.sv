// Bound checker of the gain control unit.
module gdf_gcl_sva #(
    parameter integer NUM_CHAINS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    enable,
    input wire                    clear,
    input wire                    cmd_hold,
    input wire [             3:0] cfg_chain_mask,
    input wire [  NUM_CHAINS-1:0] rfic_strobe,
    input wire [NUM_CHAINS*7-1:0] rfic_index,
    input wire [NUM_CHAINS*2-1:0] rfic_lna,
    input wire [  NUM_CHAINS-1:0] settling,
    input wire [  NUM_CHAINS-1:0] settle_end,
    input wire [  NUM_CHAINS-1:0] dc_freeze,
    input wire                    settle_busy,
    input wire                    settle_done,
    input wire                    settled,
    input wire                    relock_valid,
    input wire                    relock_done,
    input wire                    relock_late,
    input wire                    hist_req,
    input wire [             7:0] cfg_hist_wait
);

  // NO WRITE WHILE HELD
  a_hold_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_hold |=> (rfic_strobe == '0));

  a_off_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) (!enable || clear) |=> (rfic_strobe == '0));

  // The strobe is registered, so it is checked against the mask it was formed
  // from. A swap may change the mask in the cycle after a strobe.
  a_strobe_active :
  assert property (@(posedge clk) disable iff (!rst_n) (rfic_strobe & ~$past(
      cfg_chain_mask[NUM_CHAINS-1:0]
  )) == '0);

  // SETTLE SEQUENCE
  a_strobe_settling :
  assert property (@(posedge clk) disable iff (!rst_n) (rfic_strobe & ~settling) == '0);

  a_settle_end_after :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_end != '0) |-> (($past(
      settling
  ) & settle_end) == settle_end) && ((settling & settle_end) == '0));

  a_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) dc_freeze == settling);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) settle_busy == (settling != '0));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) settle_done |=> !settle_done);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) settle_done |-> !settle_busy);

  // RFIC WORD STABLE BETWEEN STROBES
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      a_index_stable :
      assert property (@(posedge clk) disable iff (!rst_n) !rfic_strobe[chain] |-> $stable(
          rfic_index[7*chain+:7]
      ) && $stable(
          rfic_lna[2*chain+:2]
      ));
    end
  endgenerate

  // SETTLED AND RELOCK
  a_settled_active :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (cfg_chain_mask[NUM_CHAINS-1:0] != '0));

  a_relock_done :
  assert property (@(posedge clk) disable iff (!rst_n) relock_valid == relock_done);

  // A late pulse without relock_done is a relock dropped for want of hist_done. With a history
  // wait of 0 the drop follows the request at once.
  a_late_drop_waited :
  assert property (@(posedge clk) disable iff (!rst_n) (relock_late && !relock_done && ($past(
      cfg_hist_wait
  ) != 8'd0)) |-> !$past(
      hist_req
  ));

  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hist_req |=> !hist_req);

endmodule

bind gdf_gcl gdf_gcl_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gdf_gcl_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .clear         (clear),
    .cmd_hold      (cmd_hold),
    .cfg_chain_mask(cfg_chain_mask),
    .rfic_strobe   (rfic_strobe),
    .rfic_index    (rfic_index),
    .rfic_lna      (rfic_lna),
    .settling      (settling),
    .settle_end    (settle_end),
    .dc_freeze     (dc_freeze),
    .settle_busy   (settle_busy),
    .settle_done   (settle_done),
    .settled       (settled),
    .relock_valid  (relock_valid),
    .relock_done   (relock_done),
    .relock_late   (relock_late),
    .hist_req      (hist_req),
    .cfg_hist_wait (cfg_hist_wait)
);
