// Bound checks of the APB4 port, the commit handshake and the counters.
module gdf_csr_sva #(
    parameter integer COUNT = 35,
    parameter integer WORDS = 37
) (
    input wire                clk,
    input wire                rst_n,
    input wire                rst_done,
    input wire                psel,
    input wire                penable,
    input wire                pready,
    input wire                pslverr,
    input wire                commit_pending,
    input wire                swap,
    input wire                refused,
    input wire                cnt_clear,
    input wire [        23:0] ts_now,
    input wire [COUNT*32-1:0] count,
    input wire [WORDS*32-1:0] program_copy,
    input wire [WORDS*32-1:0] active_copy
);

  // APB4
  property p_ready_in_access;
    @(posedge clk) pready |-> psel && penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  property p_err_with_ready;
    @(posedge clk) pslverr |-> pready;
  endproperty
  a_err_with_ready :
  assert property (p_err_with_ready);

  property p_zero_wait;
    @(posedge clk) disable iff (!rst_done) psel && penable |-> pready;
  endproperty
  a_zero_wait :
  assert property (p_zero_wait);

  // No transfer completes before the registers have spent a cycle out of reset.
  property p_ready_after_release;
    @(posedge clk) pready |-> rst_done && rst_n && $past(
        rst_n
    );
  endproperty
  a_ready_after_release :
  assert property (p_ready_after_release);

  property p_release_after_reset;
    @(posedge clk) rst_done |-> rst_n;
  endproperty
  a_release_after_reset :
  assert property (p_release_after_reset);

  property p_idle_in_reset;
    @(posedge clk) !rst_n |-> !pready && !pslverr;
  endproperty
  a_idle_in_reset :
  assert property (p_idle_in_reset);

  // COMMIT AND SWAP
  property p_swap_needs_request;
    @(posedge clk) disable iff (!rst_n) swap |-> commit_pending;
  endproperty
  a_swap_needs_request :
  assert property (p_swap_needs_request);

  property p_pending_ends;
    @(posedge clk) disable iff (!rst_n) commit_pending && !swap && !refused |=> commit_pending;
  endproperty
  a_pending_ends :
  assert property (p_pending_ends);

  // ACTIVE COPY
  property p_active_only_on_swap;
    @(posedge clk) disable iff (!rst_n) !swap |=> $stable(
        active_copy
    );
  endproperty
  a_active_only_on_swap :
  assert property (p_active_only_on_swap);

  property p_swap_copies_program;
    @(posedge clk) disable iff (!rst_n) swap |=> active_copy == $past(
        program_copy
    );
  endproperty
  a_swap_copies_program :
  assert property (p_swap_copies_program);

  // TIMESTAMP
  property p_ts_step;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> ts_now == $past(
        ts_now
    ) + 24'd1;
  endproperty
  a_ts_step :
  assert property (p_ts_step);

  // COUNTERS
  // Previous values are kept in registers because $past inside a generate loop
  // refers to the first instance in Verilator 5.052.
  reg [COUNT*32-1:0] count_q;
  reg                clear_q;

  always @(posedge clk) begin
    count_q <= count;
    clear_q <= cnt_clear;
  end

  genvar i;
  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_cnt
      wire [31:0] value = count[32*i+:32];
      wire [31:0] value_q = count_q[32*i+:32];

      property p_monotonic;
        @(posedge clk) disable iff (!rst_n)
          !clear_q |-> (value == value_q) || (value == value_q + 32'd1);
      endproperty
      a_monotonic :
      assert property (p_monotonic);

      property p_cleared;
        @(posedge clk) disable iff (!rst_n) clear_q |-> value == 32'd0;
      endproperty
      a_cleared :
      assert property (p_cleared);

      property p_saturated;
        @(posedge clk) disable iff (!rst_n) !clear_q && (&value_q) |-> &value;
      endproperty
      a_saturated :
      assert property (p_saturated);
    end
  endgenerate

endmodule

bind gdf_csr gdf_csr_sva #(
    .COUNT(GDF_COUNTERS),
    .WORDS(CW)
) u_csr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .rst_done      (rst_done),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .pslverr       (pslverr),
    .commit_pending(commit_pending),
    .swap          (swap),
    .refused       (csr_refused),
    .cnt_clear     (csr_cnt_clear),
    .ts_now        (ts_now),
    .count         (csr_count),
    .program_copy  (csr_prog),
    .active_copy   (csr_act)
);
