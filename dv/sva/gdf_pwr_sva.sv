// Bound checkers of the power unit: schedule, ring pointers and RAM discipline.
module gdf_pwr_sva #(
    parameter int NUM_CHAINS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     meas_valid,
    input logic [ NUM_CHAINS*8-1:0] rho,
    input logic [NUM_CHAINS*12-1:0] cfg_cal,
    input logic                     leg_valid,
    input logic [              3:0] leg_index,
    input logic [NUM_CHAINS*12-1:0] leg_db,
    input logic [             71:0] short_term,
    input logic                     comb_valid,
    input logic [              3:0] comb_index,
    input logic                     commit,
    input logic                     seq_run,
    input logic [              3:0] seq_index,
    input logic [              4:0] short_ptr,
    input logic [              5:0] long_count,
    input logic [              5:0] long_ring,
    input logic [              6:0] old_ptr,
    input logic                     short_valid,
    input logic                     long_valid,
    input logic                     hist_done,
    input logic                     hist_busy,
    input logic                     sec_start,
    input logic                     ed_write
);

  localparam int ShortLat = 27;
  localparam int LongLat = 37;

  // INPUT SCHEDULE
  a_meas_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |=> !meas_valid [* 15]);

  // TIME-MULTIPLEX SCHEDULE
  a_seq_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_valid |=> seq_run && (seq_index == 4'd0));
  a_seq_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_run && (seq_index != 4'd8) && !meas_valid |=> seq_run &&
      (seq_index == $past(
      seq_index
  ) + 4'd1));
  a_seq_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_run && (seq_index == 4'd8) && !meas_valid |=> !seq_run);
  a_seq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_index <= 4'd8);

  // RING POINTERS
  a_short_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |=> short_ptr == $past(
      short_ptr
  ) + 5'd1);
  a_short_ptr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !meas_valid |=> short_ptr == $past(
      short_ptr
  ));
  a_long_count :
  assert property (@(posedge clk) disable iff (!rst_n) long_count <= long_ring);
  a_old_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) old_ptr < 7'd80);

  // OUTPUT TIMING
  a_short_lat :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> ##ShortLat short_valid);
  // A deep $past is cheap enough at unit level.
  /* verilator lint_off TICKCOUNT */
  a_short_only :
  assert property (@(posedge clk) disable iff (!rst_n) short_valid |-> $past(meas_valid, ShortLat));
  a_long_lat :
  assert property (@(posedge clk) disable iff (!rst_n) long_valid |-> $past(meas_valid, LongLat));
  /* verilator lint_on TICKCOUNT */
  a_long_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) long_valid |=> !long_valid);

  // SHARED SECONDARY LOG-ADDS
  // The two log-adds are busy for three cycles after sec_start and read the ED legs in the
  // cycle after it, so a long update must not start or write its legs in that time.
  a_sec_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sec_start |=> !sec_start [* 5])
  else $error("gdf_pwr: long update while the secondary log-adds are busy");
  a_sec_legs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) sec_start |=> !ed_write)
  else $error("gdf_pwr: ED legs written before the S40 pair was read");
  a_sec_output :
  assert property (@(posedge clk) disable iff (!rst_n) sec_start |-> ##7 long_valid);

  a_hist_done :
  assert property (@(posedge clk) disable iff (!rst_n) hist_done |-> $past(hist_busy));

  // RHO OF THE SHORT TERMS
  // Every leg term of an update is referred with the rho of its meas_valid cycle, also when a
  // gain write falls between that cycle and the combiner.
  // The loss terms follow stream 8 in a tenth slot and are referred with the rho of their own
  // update, which is one meas_valid older by then.
  logic [NUM_CHAINS*8-1:0] update_rho;
  logic [NUM_CHAINS*8-1:0] loss_rho;
  logic [NUM_CHAINS*18-1:0] term_expected;
  logic [NUM_CHAINS*18-1:0] loss_expected;
  logic [NUM_CHAINS*18-1:0] term_expected_q;
  logic [NUM_CHAINS*18-1:0] loss_expected_q;
  logic term_check_q;
  logic loss_check_q;

  function automatic logic [17:0] term_of(logic [11:0] db, logic [11:0] cal, logic [7:0] gain);
    logic [13:0] value;
    value = {{2{db[11]}}, db} + {{2{cal[11]}}, cal} - {4'd0, gain, 2'd0};
    return {value, 4'd0};
  endfunction

  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      term_expected[18*chain+:18] =
          term_of(leg_db[12*chain+:12], cfg_cal[12*chain+:12], update_rho[8*chain+:8]);
      loss_expected[18*chain+:18] =
          term_of(leg_db[12*chain+:12], cfg_cal[12*chain+:12], loss_rho[8*chain+:8]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_rho <= '0;
      loss_rho <= '0;
      term_expected_q <= '0;
      loss_expected_q <= '0;
      term_check_q <= 1'b0;
      loss_check_q <= 1'b0;
    end else begin
      if (meas_valid) begin
        update_rho <= rho;
        loss_rho   <= update_rho;
      end
      term_expected_q <= term_expected;
      loss_expected_q <= loss_expected;
      term_check_q <= leg_valid && (leg_index < 4'd8);
      loss_check_q <= leg_valid && (leg_index == 4'd9);
    end
  end

  a_short_term_rho :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_check_q |-> short_term[NUM_CHAINS*18-1:0] == term_expected_q);
  a_loss_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_valid && (leg_index == 4'd8) |=> leg_valid && (leg_index == 4'd9));
  a_loss_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> comb_valid && (comb_index == 4'd9));
  a_loss_term_rho :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_check_q |-> short_term[NUM_CHAINS*18-1:0] == loss_expected_q);

endmodule

// Ring RAM discipline inside each chain engine, kept with the unit checker.
/* verilator lint_off DECLFILENAME */
module gdf_pwr_engine_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        short_wr,
    input logic [ 8:0] short_wr_addr,
    input logic        short_rd,
    input logic [ 8:0] short_rd_addr,
    input logic        long_wr,
    input logic [ 8:0] long_wr_addr,
    input logic        long_rd,
    input logic [ 8:0] long_rd_addr,
    input logic [ 5:0] fill,
    input logic [ 5:0] win,
    input logic        clear,
    input logic        loss_take,
    input logic [ 5:0] loss_n,
    input logic [36:0] loss_sum,
    input logic [20:0] loss_y_i,
    input logic [20:0] loss_y_q
);

  a_short_rw :
  assert property (@(posedge clk) disable iff (!rst_n)
      short_wr && short_rd |-> short_wr_addr != short_rd_addr);
  a_long_rw :
  assert property (@(posedge clk) disable iff (!rst_n)
      long_wr && long_rd |-> long_wr_addr != long_rd_addr);
  // A block in flight across a long restart still completes, so every read has its write.
  a_long_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      long_rd |=> long_wr && (long_wr_addr[8:6] == $past(
      long_rd_addr[8:6]
  )));

  // WINDOW FILL
  // A swap clears the windows, but the fill count restarts only at the next update while a
  // shorter SHORT_WIN applies at once. The stale count is allowed until the first fill change
  // after the window moved, which must come within two update periods.
  localparam int RestartLimit = 32;
  logic [5:0] win_q;
  logic [5:0] fill_q;
  logic       fill_stale_q;
  logic [5:0] stale_cycles_q;
  logic       win_moved;
  logic       fill_stale;

  assign win_moved  = win != win_q;
  assign fill_stale = (win_moved && fill > win) || (fill_stale_q && fill == fill_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= '0;
      fill_q <= '0;
      fill_stale_q <= 1'b0;
      stale_cycles_q <= '0;
    end else begin
      win_q <= win;
      fill_q <= fill;
      fill_stale_q <= fill_stale;
      stale_cycles_q <= fill_stale ? stale_cycles_q + 6'd1 : 6'd0;
    end
  end

  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= win || fill_stale);
  a_fill_restart :
  assert property (@(posedge clk) disable iff (!rst_n) stale_cycles_q < 6'(RestartLimit))
  else $error("gdf_pwr_engine: fill count not restarted after a shorter window was swapped in");

  // LOSS POWER
  // X = n S - abs(Y)^2 of a full window is never negative, because S and Y hold the same n
  // samples. An update whose configuration changed while it was computed (a clear in the cycle
  // X is formed or the 12 before it) has no defined value and is left out.
  localparam int LossSpan = 13;
  logic [3:0] clear_age_q;
  logic [63:0] loss_product;
  logic signed [63:0] loss_re;
  logic signed [63:0] loss_im;
  logic [63:0] loss_magnitude;

  assign loss_product = 64'(loss_n) * 64'(loss_sum);
  assign loss_re = 64'(signed'(loss_y_i));
  assign loss_im = 64'(signed'(loss_y_q));
  assign loss_magnitude = 64'(loss_re * loss_re + loss_im * loss_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_age_q <= 4'hF;
    end else if (clear) begin
      clear_age_q <= 4'd0;
    end else if (clear_age_q != 4'hF) begin
      clear_age_q <= clear_age_q + 4'd1;
    end
  end

  a_loss_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_take && (loss_n == win) && !clear && (clear_age_q >= 4'(LossSpan)) |->
      loss_product >= loss_magnitude)
  else $error("gdf_pwr_engine: loss power X negative");

endmodule
/* verilator lint_on DECLFILENAME */

bind gdf_pwr gdf_pwr_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_pwr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .meas_valid (meas_valid),
    .rho        (rho),
    .cfg_cal    (cfg_cal),
    .leg_valid  (eng_short_valid[0]),
    .leg_index  (eng_short_index[3:0]),
    .leg_db     (eng_short_db),
    .short_term (pwr_sc_term),
    .comb_valid (pwr_sco_valid),
    .comb_index (pwr_sco_index),
    .commit     (pwr_commit),
    .seq_run    (pwr_seq_run),
    .seq_index  (pwr_seq_index),
    .short_ptr  (pwr_short_ptr),
    .long_count (pwr_long_count),
    .long_ring  (pwr_ring),
    .old_ptr    (pwr_old_ptr),
    .short_valid(short_valid),
    .long_valid (long_valid),
    .hist_done  (hist_done),
    .hist_busy  (pwr_hist_busy),
    .sec_start  (pwr_sec_start),
    .ed_write   (pwr_lco_valid)
);

bind gdf_pwr_engine gdf_pwr_engine_sva u_engine_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .short_wr     (eng_ring_wr),
    .short_wr_addr(eng_ring_wr_addr),
    .short_rd     (eng_ring_rd),
    .short_rd_addr(eng_ring_rd_addr),
    .long_wr      (eng_lpass_s6),
    .long_wr_addr ({eng_lindex_s6, long_ptr}),
    .long_rd      (eng_lpass_s5),
    .long_rd_addr ({eng_lindex_s5, eng_long_old_ptr}),
    .fill         (eng_meas_fill),
    .win          (cfg_win),
    .clear        (clear),
    .loss_take    (eng_loss_go_s3),
    .loss_n       (eng_per_meas_n),
    .loss_sum     (eng_loss_sum),
    .loss_y_i     (eng_loss_y_i),
    .loss_y_q     (eng_loss_y_q)
);
