// Relock history of block group powers and its sequential window read.
module gdf_pwr_hist #(
    parameter integer NUM_CHAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     restart,
    input  wire                     wr,
    input  wire [NUM_CHAINS*84-1:0] wr_word,
    input  wire [             23:0] wr_ts,
    input  wire                     req,
    input  wire [              1:0] req_bw,
    input  wire [             23:0] req_ts,
    output reg                      done,
    output reg  [NUM_CHAINS*12-1:0] dbfs,
    output wire                     busy
);

  // The shared include holds constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "gdf_defs.vh"
  `include "gdf_pwr_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 128;
  localparam integer READABLE = 120;  // 12 us of blocks
  localparam integer WINDOW = 40;  // 4 us of blocks
  localparam integer ACC_W = 43;
  localparam integer OFF_BASE_N = 31 * PWR_LOG2_Q10;
  localparam [20:0] OFF_BASE = OFF_BASE_N[20:0];
  localparam [20:0] OFF_STEP = PWR_LOG2_Q10[20:0];
  localparam integer WINDOW_BACK_N = WINDOW - 1;
  localparam integer READABLE_LAST_N = READABLE - 1;
  localparam signed [18:0] WINDOW_BACK = WINDOW_BACK_N[18:0];
  localparam [7:0] READABLE_LAST = READABLE_LAST_N[7:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CALC = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_LOG = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;

  integer chain;

  // WRITE SIDE
  reg [6:0] hist_head;  // latest block
  reg [23:0] hist_head_ts;
  reg [7:0] hist_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_head <= 7'd127;
      hist_head_ts <= 24'd0;
      hist_count <= 8'd0;
    end else if (restart) begin
      hist_count <= 8'd0;
    end else if (wr) begin
      hist_head <= hist_head + 7'd1;
      hist_head_ts <= wr_ts;
      if (hist_count != DEPTH[7:0]) begin
        hist_count <= hist_count + 8'd1;
      end
    end
  end

  // REQUEST DECODE
  reg [2:0] hist_state;
  reg [1:0] hist_calc_step;
  reg [1:0] hist_bw;
  reg [23:0] hist_delta;
  reg [6:0] hist_req_head;
  reg [7:0] hist_req_count;
  reg [23:0] hist_req_ts;
  reg [23:0] hist_req_head_ts;
  reg signed [18:0] hist_first;
  reg signed [18:0] hist_lo_raw;
  reg [6:0] hist_cap;
  reg signed [18:0] hist_hi;
  reg signed [18:0] hist_lo;
  reg [6:0] hist_addr;
  reg [5:0] hist_blocks;
  reg [5:0] hist_left;
  reg [2:0] hist_step;

  // Blocks are 32 cycles apart, so the delta is used in whole blocks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] hist_delta_blocks = hist_delta;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [18:0] hist_first_next = $signed(hist_delta_blocks[23:5]);
  wire [7:0] hist_avail = hist_req_count - 8'd1;
  wire signed [18:0] hist_hi_next = (hist_first < $signed(
      {12'd0, hist_cap}
  )) ? hist_first : $signed(
      {12'd0, hist_cap}
  );
  wire signed [18:0] hist_lo_next = (hist_lo_raw < 19'sd0) ? 19'sd0 : hist_lo_raw;
  wire signed [18:0] hist_span = hist_hi - hist_lo;

  // READ AND ACCUMULATE
  reg hist_rd_en;
  reg hist_acc_en_s1;
  reg hist_acc_en_s2;
  reg [ACC_W-1:0] hist_part_s2[0:NUM_CHAINS-1];
  reg [ACC_W-1:0] hist_acc[0:NUM_CHAINS-1];
  wire [83:0] hist_rd_data[0:NUM_CHAINS-1];

  // LOG
  reg hist_log_valid;
  reg [ACC_W-1:0] hist_log_x;
  reg [20:0] hist_log_off;
  reg [1:0] hist_log_tag;
  wire hist_out_valid;
  wire [11:0] hist_out_db;
  wire hist_out_zero;
  wire [1:0] hist_out_tag;
  reg [2:0] hist_log_index;

  wire hist_busy = (hist_state != ST_IDLE);
  assign busy = hist_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_state <= ST_IDLE;
      hist_calc_step <= 2'd0;
      hist_bw <= 2'd0;
      hist_delta <= 24'd0;
      hist_req_head <= 7'd0;
      hist_req_count <= 8'd0;
      hist_req_ts <= 24'd0;
      hist_req_head_ts <= 24'd0;
      hist_first <= 19'sd0;
      hist_lo_raw <= 19'sd0;
      hist_cap <= 7'd0;
      hist_hi <= 19'sd0;
      hist_lo <= 19'sd0;
      hist_addr <= 7'd0;
      hist_blocks <= 6'd0;
      hist_left <= 6'd0;
      hist_step <= 3'd0;
      hist_rd_en <= 1'b0;
      hist_log_index <= 3'd0;
      hist_log_valid <= 1'b0;
      hist_log_x <= {ACC_W{1'b0}};
      hist_log_off <= 21'd0;
      hist_log_tag <= 2'd0;
    end else begin
      hist_rd_en <= 1'b0;
      hist_log_valid <= 1'b0;
      if (restart) begin
        hist_state <= ST_IDLE;
      end else if (req) begin
        hist_state <= ST_CALC;
        hist_calc_step <= 2'd0;
        hist_bw <= req_bw;
        hist_req_ts <= req_ts;
        hist_req_head <= hist_head;
        hist_req_head_ts <= hist_head_ts;
        hist_req_count <= hist_count;
      end else begin
        case (hist_state)
          ST_CALC: begin
            hist_calc_step <= hist_calc_step + 2'd1;
            case (hist_calc_step)
              2'd0: begin
                hist_delta <= hist_req_head_ts - hist_req_ts;
              end
              2'd1: begin
                hist_first <= hist_first_next;
                hist_lo_raw <= hist_first_next - WINDOW_BACK;
                hist_cap <= (hist_req_count == 8'd0) ? 7'd0 :
                    (hist_avail > READABLE_LAST) ? READABLE_LAST[6:0] : hist_avail[6:0];
              end
              2'd2: begin
                hist_hi <= (hist_req_count == 8'd0) ? -19'sd1 : hist_hi_next;
                hist_lo <= hist_lo_next;
              end
              default: begin
                hist_addr   <= hist_req_head - hist_hi[6:0];
                hist_blocks <= (hist_span < 19'sd0) ? 6'd0 : hist_span[5:0] + 6'd1;
                hist_left   <= (hist_span < 19'sd0) ? 6'd0 : hist_span[5:0] + 6'd1;
                hist_state  <= ST_READ;
              end
            endcase
          end
          ST_READ: begin
            if (hist_left == 6'd0) begin
              hist_state <= ST_DRAIN;
              hist_step  <= 3'd0;
            end else begin
              hist_rd_en <= 1'b1;
              hist_addr  <= hist_addr + 7'd1;
              hist_left  <= hist_left - 6'd1;
            end
          end
          ST_DRAIN: begin
            hist_step <= hist_step + 3'd1;
            if (hist_step == 3'd2) begin
              hist_state <= ST_LOG;
              hist_log_index <= 3'd0;
            end
          end
          ST_LOG: begin
            hist_log_valid <= 1'b1;
            // The two-bit chain index is wider than needed in the layout build with one chain.
            /* verilator lint_off WIDTHTRUNC */
            hist_log_x <= hist_acc[hist_log_index[1:0]];
            /* verilator lint_on WIDTHTRUNC */
            hist_log_off <= OFF_BASE + OFF_STEP * {19'd0, hist_bw} + {4'd0, pwr_tab_count(
                hist_blocks
            )};
            hist_log_tag <= hist_log_index[1:0];
            hist_log_index <= hist_log_index + 3'd1;
            if (hist_log_index == NUM_CHAINS[2:0] - 3'd1) begin
              hist_state <= ST_WAIT;
            end
          end
          ST_WAIT: begin
            if (hist_out_valid && (hist_out_tag == NUM_CHAINS[1:0] - 2'd1)) begin
              hist_state <= ST_IDLE;
            end
          end
          default: begin
            hist_state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // RAM PER CHAIN
  genvar gchain;
  generate
    for (gchain = 0; gchain < NUM_CHAINS; gchain = gchain + 1) begin : g_ram
      gdf_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (84),
          .ADDR_W(7)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr),
          .wr_addr(hist_head + 7'd1),
          .wr_data(wr_word[84*gchain+:84]),
          .rd_en  (hist_rd_en),
          .rd_addr(hist_addr - 7'd1),
          .rd_data(hist_rd_data[gchain])
      );
    end
  endgenerate

  function automatic [ACC_W-1:0] hist_expand;
    input [83:0] word;
    input [1:0] bw;
    reg [20:0] field;
    begin
      field = word[21*bw+:21];
      hist_expand = {{(ACC_W - 16) {1'b0}}, field[20:5]} << field[4:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_acc_en_s1 <= 1'b0;
      hist_acc_en_s2 <= 1'b0;
      for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
        hist_part_s2[chain] <= {ACC_W{1'b0}};
        hist_acc[chain] <= {ACC_W{1'b0}};
      end
    end else begin
      hist_acc_en_s1 <= hist_rd_en;
      hist_acc_en_s2 <= hist_acc_en_s1;
      for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
        hist_part_s2[chain] <= hist_expand(hist_rd_data[chain], hist_bw);
        if (hist_state == ST_CALC) begin
          hist_acc[chain] <= {ACC_W{1'b0}};
        end else if (hist_acc_en_s2) begin
          hist_acc[chain] <= hist_acc[chain] + hist_part_s2[chain];
        end
      end
    end
  end

  gdf_pwr_log #(
      .IN_W (ACC_W),
      .TAG_W(2)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hist_log_valid),
      .in_x     (hist_log_x),
      .in_off   (hist_log_off),
      .in_tag   (hist_log_tag),
      .out_valid(hist_out_valid),
      .out_db   (hist_out_db),
      .out_zero (hist_out_zero),
      .out_tag  (hist_out_tag)
  );

  // ANSWER
  wire hist_live = (hist_state == ST_WAIT) && !req && !restart;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      dbfs <= {(NUM_CHAINS * 12) {1'b0}};
    end else begin
      done <= hist_live && hist_out_valid && (hist_out_tag == NUM_CHAINS[1:0] - 2'd1);
      if (hist_live && hist_out_valid) begin
        dbfs[12*hist_out_tag+:12] <= (hist_blocks == 6'd0) ? 12'h800 : hist_out_db;
      end
    end
  end

  // Zero sums already read -2048 from the converter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire hist_unused = hist_out_zero;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
