// Coarse and fine gain, the digital settle-and-track loop and the RFIC gain sequencer.
module gdf_gcl #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     enable,
    input  wire                     clear,
    input  wire [              3:0] cfg_chain_mask,
    input  wire [              1:0] cfg_bw,
    input  wire [              9:0] cfg_settle,
    input  wire [             31:0] cfg_lna_gain,
    input  wire [             27:0] cfg_step_index,
    input  wire [              7:0] cfg_step_lna,
    input  wire [             11:0] cfg_ta,
    input  wire [             11:0] cfg_td,
    input  wire [              5:0] cfg_loop_n,
    input  wire [              7:0] cfg_loop_dev,
    input  wire [              3:0] cfg_loop_large,
    input  wire [              3:0] cfg_loop_small,
    input  wire                     cfg_track_en,
    input  wire [              7:0] cfg_hist_wait,
    input  wire [             23:0] ts_now,
    input  wire                     cmd_init,
    input  wire                     cmd_coarse,
    input  wire                     cmd_fine,
    input  wire                     cmd_hold,
    input  wire                     cmd_relock,
    input  wire [              1:0] cmd_relock_bw,
    input  wire [             23:0] cmd_stf_ts,
    input  wire [             23:0] cmd_ltf_ts,
    input  wire                     short_valid,
    input  wire [NUM_CHAINS*12-1:0] adc_dbfs,
    input  wire [NUM_CHAINS*12-1:0] p20_dbfs,
    input  wire [   NUM_CHAINS-1:0] short_fill,
    output wire                     hist_req,
    output wire [              1:0] hist_bw,
    output wire [             23:0] hist_ts,
    input  wire                     hist_done,
    input  wire [NUM_CHAINS*12-1:0] hist_dbfs,
    output wire [ NUM_CHAINS*7-1:0] rfic_index,
    output wire [ NUM_CHAINS*2-1:0] rfic_lna,
    output wire [   NUM_CHAINS-1:0] rfic_strobe,
    output wire [   NUM_CHAINS-1:0] dc_freeze,
    output wire [   NUM_CHAINS-1:0] settling,
    output wire [   NUM_CHAINS-1:0] settle_end,
    output wire [ NUM_CHAINS*8-1:0] rho,
    output wire [NUM_CHAINS*10-1:0] theta,
    output wire                     relock_valid,
    output wire [             23:0] relock_ts,
    output wire [              1:0] step,
    output wire                     settle_busy,
    output wire                     settle_done,
    output wire                     settled,
    output wire                     relock_done,
    output wire                     relock_late
);
  // The shared include holds constants that this module does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SETTLE_W = 10;
  localparam integer HIST_WAIT_W = 8;
  localparam [23:0] THETA_LEAD = 24'd19;  // theta line read ahead of v - L, channelizer notes

  wire [NUM_CHAINS-1:0] active = cfg_chain_mask[NUM_CHAINS-1:0];
  wire                  run = enable & ~clear;

  // COMMANDS
  reg  [           1:0] gcl_step_q;
  wire                  cmd_take = run & ~cmd_hold;
  wire                  do_init = cmd_take & cmd_init;
  wire                  do_coarse = cmd_take & cmd_coarse & ~cmd_init & (gcl_step_q != 2'd3);
  wire                  do_fine = cmd_take & cmd_fine & ~cmd_init & ~cmd_coarse;
  wire                  coarse_write = do_init | do_coarse;
  wire [           1:0] step_next = do_init ? 2'd0 : gcl_step_q + 2'd1;
  wire [GDF_GAIN_W-1:0] coarse_index = cfg_step_index[7*step_next+:7];
  wire [ GDF_LNA_W-1:0] coarse_lna = cfg_step_lna[2*step_next+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gcl_step_q <= 2'd0;
    else if (coarse_write) gcl_step_q <= step_next;
  end

  // SETTLE SEQUENCER
  reg  [  SETTLE_W-1:0] gcl_settle_q;
  reg  [NUM_CHAINS-1:0] gcl_written_q;
  reg                   gcl_settle_done_q;
  wire [NUM_CHAINS-1:0] strobe_next;
  wire                  write_event = coarse_write | (|strobe_next);
  wire [  SETTLE_W-1:0] settle_load = (cfg_settle == 10'd0) ? 10'd1 : cfg_settle;
  wire                  settle_last = (gcl_settle_q == 10'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_settle_q      <= {SETTLE_W{1'b0}};
      gcl_written_q     <= {NUM_CHAINS{1'b0}};
      gcl_settle_done_q <= 1'b0;
    end else if (!run) begin
      gcl_settle_q      <= {SETTLE_W{1'b0}};
      gcl_written_q     <= {NUM_CHAINS{1'b0}};
      gcl_settle_done_q <= 1'b0;
    end else begin
      gcl_settle_done_q <= settle_last & ~write_event;
      if (write_event) begin
        gcl_settle_q  <= settle_load;
        gcl_written_q <= coarse_write ? active : strobe_next;
      end else if (gcl_settle_q != {SETTLE_W{1'b0}}) begin
        gcl_settle_q <= gcl_settle_q - 10'd1;
      end
    end
  end

  wire [NUM_CHAINS-1:0] settling_int = gcl_written_q & {NUM_CHAINS{gcl_settle_q != {SETTLE_W{1'b0}}}};
  wire [NUM_CHAINS-1:0] settle_end_int = gcl_written_q & {NUM_CHAINS{gcl_settle_done_q}};

  // RELOCK
  reg gcl_hist_req_q;
  reg [1:0] gcl_hist_bw_q;
  reg [GDF_TS_W-1:0] gcl_hist_ts_q;
  reg [GDF_TS_W-1:0] gcl_ltf_ts_q;
  reg gcl_relock_wait_q;
  reg [HIST_WAIT_W-1:0] gcl_hist_wait_q;
  reg gcl_relock_valid_q;
  reg [GDF_TS_W-1:0] gcl_relock_ts_q;
  reg gcl_relock_late_q;
  wire do_relock = run & cmd_relock;
  wire relock_cancel = coarse_write | do_fine;
  wire relock_apply = run & gcl_relock_wait_q & hist_done & ~cmd_relock & ~relock_cancel;

  // The history answers within 59 cycles, so a request still open after
  // HIST_WAIT cycles has been abandoned by a restart of the power unit. The
  // reset margin is wide because nothing is gained by dropping the relock early.
  wire relock_drop = run & gcl_relock_wait_q & ~hist_done & ~cmd_relock & ~relock_cancel &
      (gcl_hist_wait_q == {HIST_WAIT_W{1'b0}});

  // The theta line of gdf_chz first reads a relock valid in cycle v for the beat TS
  // v - L + 19. Every stream beat has an even TS, so the relock is on time on every stream
  // exactly when that time is at most the first even TS at or after the LTF.
  wire [GDF_TS_W-1:0] beat_first = ts_now - (GDF_DATA_LAT[GDF_TS_W-1:0] - THETA_LEAD - 24'd1);
  wire [GDF_TS_W-1:0] late_diff = beat_first - gcl_ltf_ts_q;
  wire late_past_one = (late_diff[GDF_TS_W-1:1] != {(GDF_TS_W - 1) {1'b0}});
  wire relock_is_late = ~late_diff[GDF_TS_W-1] & (late_past_one | (late_diff[0] & ~gcl_ltf_ts_q[0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_hist_req_q     <= 1'b0;
      gcl_hist_bw_q      <= 2'd0;
      gcl_hist_ts_q      <= {GDF_TS_W{1'b0}};
      gcl_ltf_ts_q       <= {GDF_TS_W{1'b0}};
      gcl_relock_wait_q  <= 1'b0;
      gcl_hist_wait_q    <= {HIST_WAIT_W{1'b0}};
      gcl_relock_valid_q <= 1'b0;
      gcl_relock_ts_q    <= {GDF_TS_W{1'b0}};
      gcl_relock_late_q  <= 1'b0;
    end else if (!run) begin
      gcl_hist_req_q     <= 1'b0;
      gcl_relock_wait_q  <= 1'b0;
      gcl_hist_wait_q    <= {HIST_WAIT_W{1'b0}};
      gcl_relock_valid_q <= 1'b0;
      gcl_relock_late_q  <= 1'b0;
    end else begin
      gcl_hist_req_q     <= do_relock;
      gcl_relock_valid_q <= relock_apply;
      gcl_relock_late_q  <= (relock_apply & relock_is_late) | relock_drop;
      if (do_relock) begin
        gcl_hist_bw_q     <= cmd_relock_bw;
        gcl_hist_ts_q     <= cmd_stf_ts;
        gcl_ltf_ts_q      <= cmd_ltf_ts;
        gcl_relock_wait_q <= 1'b1;
        gcl_hist_wait_q   <= cfg_hist_wait;
      end else if (relock_apply | relock_drop | relock_cancel) begin
        gcl_relock_wait_q <= 1'b0;
      end else if (gcl_relock_wait_q) begin
        gcl_hist_wait_q <= gcl_hist_wait_q - {{(HIST_WAIT_W - 1) {1'b0}}, 1'b1};
      end
      if (relock_apply) gcl_relock_ts_q <= relock_is_late ? beat_first : gcl_ltf_ts_q;
    end
  end

  // CHAINS
  wire [NUM_CHAINS-1:0] settled_chain;
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      gdf_gcl_chain u_chain (
          .clk           (clk),
          .rst_n         (rst_n),
          .run           (run),
          .active        (active[chain]),
          .hold          (cmd_hold),
          .coarse_write  (coarse_write),
          .coarse_index  (coarse_index),
          .coarse_lna    (coarse_lna),
          .fine_start    (do_fine),
          .relock_apply  (relock_apply),
          .hist_dbfs     (hist_dbfs[12*chain+:12]),
          .settle_end    (settle_end_int[chain]),
          .cfg_lna_gain  (cfg_lna_gain),
          .cfg_ta        (cfg_ta),
          .cfg_td        (cfg_td),
          .cfg_loop_n    (cfg_loop_n),
          .cfg_loop_dev  (cfg_loop_dev),
          .cfg_loop_large(cfg_loop_large),
          .cfg_loop_small(cfg_loop_small),
          .cfg_track_en  (cfg_track_en),
          .short_valid   (short_valid),
          .adc_dbfs      (adc_dbfs[12*chain+:12]),
          .p20_dbfs      (p20_dbfs[12*chain+:12]),
          .short_fill    (short_fill[chain]),
          .strobe_next   (strobe_next[chain]),
          .index         (rfic_index[7*chain+:7]),
          .lna           (rfic_lna[2*chain+:2]),
          .strobe        (rfic_strobe[chain]),
          .rho           (rho[8*chain+:8]),
          .theta         (theta[10*chain+:10]),
          .settled       (settled_chain[chain])
      );
    end
  endgenerate

  // OUTPUTS
  assign hist_req     = gcl_hist_req_q;
  assign hist_bw      = gcl_hist_bw_q;
  assign hist_ts      = gcl_hist_ts_q;
  assign dc_freeze    = settling_int;
  assign settling     = settling_int;
  assign settle_end   = settle_end_int;
  assign relock_valid = gcl_relock_valid_q;
  assign relock_ts    = gcl_relock_ts_q;
  assign step         = gcl_step_q;
  assign settle_busy  = |settling_int;
  assign settle_done  = gcl_settle_done_q;
  assign settled      = (|active) & (&(settled_chain | ~active));
  assign relock_done  = gcl_relock_valid_q;
  assign relock_late  = gcl_relock_late_q;

  // Bandwidth and the upper mask bits are not used by the gain arithmetic.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cfg_bw, cfg_chain_mask};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
