// Cycle time base, rate windows and the account and global token buckets.
module prg_rate
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,
    // Waived because only the bucket fields of the record and the kind and
    // account of an event are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input acct_limit_t i_s2_acct_limit,
    input event_t i_event_s4,
    input event_t i_event_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_s7_pass,
    input logic [CSR_DATA_W-1:0] i_window_length,
    input logic [BUCKET_W-1:0] i_global_depth,
    input logic [BUCKET_W-1:0] i_global_refill,
    output logic o_s7_account_empty,
    output logic o_s7_global_empty,
    output logic [TIME_W-1:0] o_time,
    output logic [WINDOW_W-1:0] o_window
);

  localparam int unsigned ACCOUNT_W = $clog2(ACCOUNTS);
  localparam int unsigned PRODUCT_W = 2 * BUCKET_W;
  localparam logic [BUCKET_W-1:0] ELAPSED_MAX = '1;

  // Both buckets run the same refill pipeline side by side
  localparam int unsigned LANE_ACCOUNT = 0;
  localparam int unsigned LANE_GLOBAL = 1;
  localparam int unsigned LANES = 2;

  typedef struct packed {
    logic [BUCKET_W-1:0] level;
    logic [WINDOW_W-1:0] last;
  } bucket_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] depth;
    logic [BUCKET_W-1:0] refill;
  } bucket_limit_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] level;
    logic [BUCKET_W-1:0] elapsed;
    bucket_limit_t       limit;
  } s5_lane_t;

  typedef struct packed {
    logic [BUCKET_W-1:0]  level;
    logic [PRODUCT_W-1:0] product;
    logic [BUCKET_W-1:0]  depth;
  } s6_lane_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] level;
    logic                empty;
  } s7_lane_t;

  function automatic logic [BUCKET_W-1:0] elapsed_windows(input logic [WINDOW_W-1:0] window,
                                                          input logic [WINDOW_W-1:0] last);
    logic [WINDOW_W-1:0] difference;
    difference = window - last;
    return (difference > WINDOW_W'(ELAPSED_MAX)) ? ELAPSED_MAX : difference[BUCKET_W-1:0];
  endfunction

  // TIME BASE
  logic [TIME_W-1:0] time_r;
  logic [CSR_DATA_W-1:0] window_cycle_r;  // cycles into the window, counting this one
  logic [WINDOW_W-1:0] window_r;
  logic window_rollover;

  // A length of zero needs no special case because window_cycle_r is never below one.
  assign window_rollover = (window_cycle_r >= i_window_length);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r         <= '0;
      window_cycle_r <= CSR_DATA_W'(1);
      window_r       <= '0;
    end else begin
      time_r <= time_r + 1'b1;
      if (window_rollover) begin
        window_cycle_r <= CSR_DATA_W'(1);
        window_r       <= window_r + 1'b1;
      end else begin
        window_cycle_r <= window_cycle_r + 1'b1;
      end
    end
  end

  assign o_time   = time_r;
  assign o_window = window_r;

  // ACCOUNT LIMIT TO STAGE 4
  bucket_limit_t s3_account_limit_r;
  bucket_limit_t s4_account_limit_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      s3_account_limit_r <= '{
          depth: i_s2_acct_limit.bucket_depth,
          refill: i_s2_acct_limit.bucket_refill
      };
      s4_account_limit_r <= s3_account_limit_r;
    end
  end

  // BUCKET READ AT STAGE 4
  bucket_t account_bucket_r[ACCOUNTS];
  bucket_t global_bucket_r;
  bucket_t s4_bucket[LANES];
  bucket_limit_t s4_limit[LANES];
  s5_lane_t s5_lane_r[LANES];
  logic [WINDOW_W-1:0] s5_window_r;

  assign s4_bucket[LANE_ACCOUNT] = account_bucket_r[i_event_s4.account[ACCOUNT_W-1:0]];
  assign s4_bucket[LANE_GLOBAL]  = global_bucket_r;
  assign s4_limit[LANE_ACCOUNT]  = s4_account_limit_r;
  assign s4_limit[LANE_GLOBAL]   = '{depth: i_global_depth, refill: i_global_refill};

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s5_lane_r[lane] <= '{
            level: s4_bucket[lane].level,
            elapsed: elapsed_windows(window_r, s4_bucket[lane].last),
            limit: s4_limit[lane]
        };
      end
      s5_window_r <= window_r;
    end
  end

  // REFILL MULTIPLY AT STAGE 5
  s6_lane_t s6_lane_r[LANES];
  logic [WINDOW_W-1:0] s6_window_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s6_lane_r[lane] <= '{
            level: s5_lane_r[lane].level,
            product: s5_lane_r[lane].elapsed * s5_lane_r[lane].limit.refill,
            depth: s5_lane_r[lane].limit.depth
        };
      end
      s6_window_r <= s5_window_r;
    end
  end

  // REFILL CLAMP AT STAGE 6
  logic [PRODUCT_W:0] s6_sum[LANES];
  s7_lane_t s7_lane_r[LANES];
  logic [WINDOW_W-1:0] s7_window_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s6_sum[lane] = (PRODUCT_W + 1)'(s6_lane_r[lane].level) + (PRODUCT_W + 1)'(s6_lane_r[lane].product);
    end
  end

  // The empty flag is formed beside the clamp rather than after it to keep
  // the zero test off the adder path.
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s7_lane_r[lane].level <= (s6_sum[lane] > (PRODUCT_W + 1)'(s6_lane_r[lane].depth))
            ? s6_lane_r[lane].depth : s6_sum[lane][BUCKET_W-1:0];
        s7_lane_r[lane].empty <= (s6_lane_r[lane].depth == '0)
            || (s6_lane_r[lane].level == '0 && s6_lane_r[lane].product == '0);
      end
      s7_window_r <= s6_window_r;
    end
  end

  // COMMIT AT STAGE 7
  logic s7_order;
  logic s7_take;

  assign s7_order = (i_event_s7.kind == EVENT_ORDER);
  assign s7_take  = i_advance && i_s7_pass && s7_order;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int account = 0; account < ACCOUNTS; account++) begin
        account_bucket_r[account] <= '0;
      end
      global_bucket_r <= '0;
    end else if (s7_take) begin
      account_bucket_r[i_event_s7.account[ACCOUNT_W-1:0]] <= '{
          level: s7_lane_r[LANE_ACCOUNT].level - 1'b1,
          last: s7_window_r
      };
      global_bucket_r <= '{level: s7_lane_r[LANE_GLOBAL].level - 1'b1, last: s7_window_r};
    end
  end

  assign o_s7_account_empty = s7_order && s7_lane_r[LANE_ACCOUNT].empty;
  assign o_s7_global_empty  = s7_order && s7_lane_r[LANE_GLOBAL].empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic s5_order_r;
  logic s6_order_r;
  logic s7_order_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_order_r <= 1'b0;
      s6_order_r <= 1'b0;
      s7_order_r <= 1'b0;
    end else if (i_advance) begin
      s5_order_r <= (i_event_s4.kind == EVENT_ORDER);
      s6_order_r <= s5_order_r;
      s7_order_r <= s6_order_r;
    end
  end

  // The bucket read at stage 4 has no bypass, so it relies on this spacing.
  orders_four_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_s4.kind == EVENT_ORDER |-> !s5_order_r && !s6_order_r && !s7_order_r);

  stage_7_aligned_with_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s7_order == s7_order_r);

  order_account_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_s4.kind == EVENT_ORDER |-> 32'(i_event_s4.account) < ACCOUNTS);

  passing_order_finds_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s7_take |-> s7_lane_r[LANE_ACCOUNT].level != '0 && s7_lane_r[LANE_GLOBAL].level != '0);

  empty_flag_matches_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s7_order |-> s7_lane_r[LANE_ACCOUNT].empty == (s7_lane_r[LANE_ACCOUNT].level == '0)
      && s7_lane_r[LANE_GLOBAL].empty == (s7_lane_r[LANE_GLOBAL].level == '0));

  window_cycle_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_cycle_r != '0);
`endif

endmodule
