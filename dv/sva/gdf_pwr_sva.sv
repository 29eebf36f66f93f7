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
  logic [NUM_CHAINS*8-1:0] update_rho;
  logic [NUM_CHAINS*18-1:0] term_expected;
  logic [NUM_CHAINS*18-1:0] term_expected_q;
  logic term_check_q;

  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      logic [11:0] db;
      logic [11:0] cal;
      logic [13:0] value;
      db = leg_db[12*chain+:12];
      cal = cfg_cal[12*chain+:12];
      value = {{2{db[11]}}, db} + {{2{cal[11]}}, cal} - {4'd0, update_rho[8*chain+:8], 2'd0};
      term_expected[18*chain+:18] = {value, 4'd0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_rho <= '0;
      term_expected_q <= '0;
      term_check_q <= 1'b0;
    end else begin
      if (meas_valid) update_rho <= rho;
      term_expected_q <= term_expected;
      term_check_q <= leg_valid && (leg_index < 4'd8);
    end
  end

  a_short_term_rho :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_check_q |-> short_term[NUM_CHAINS*18-1:0] == term_expected_q);

endmodule

// Ring RAM discipline inside each chain engine, kept with the unit checker.
/* verilator lint_off DECLFILENAME */
module gdf_pwr_engine_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       short_wr,
    input logic [8:0] short_wr_addr,
    input logic       short_rd,
    input logic [8:0] short_rd_addr,
    input logic       long_wr,
    input logic [8:0] long_wr_addr,
    input logic       long_rd,
    input logic [8:0] long_rd_addr,
    input logic [5:0] fill,
    input logic [5:0] win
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
    .short_wr     (eng_valid_s2),
    .short_wr_addr({eng_index_s2, short_ptr}),
    .short_rd     (seq_valid),
    .short_rd_addr({seq_index, eng_old_ptr}),
    .long_wr      (eng_lpass_s6),
    .long_wr_addr ({eng_lindex_s6, long_ptr}),
    .long_rd      (eng_lpass_s5),
    .long_rd_addr ({eng_lindex_s5, eng_long_old_ptr}),
    .fill         (eng_meas_fill),
    .win          (cfg_win)
);
