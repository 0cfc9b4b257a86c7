// Stateless order checks, kill flags and the final verdict at commit.
module prg_check
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_advance,
    // The check reads only price, quantity and account of the order and the
    // notional limit of the account record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  order_beat_t                i_s1_order,
    input  acct_limit_t                i_s2_acct_limit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  inst_limit_t                i_s2_inst_limit,
    input  reference_t                 i_s2_reference,
    input  logic                       i_s4_first,
    input  reason_e                    i_s4_reason,
    input  logic                       i_kill,
    input  logic                       i_kill_bit,
    input  logic        [ACCOUNTS-1:0] i_account_kill,
    input  logic                       i_s7_duplicate,
    input  logic                       i_s7_full,
    input  logic                       i_s7_saturated,
    input  logic                       i_s7_long_fail,
    input  logic                       i_s7_short_fail,
    input  logic                       i_s7_account_empty,
    input  logic                       i_s7_global_empty,
    output logic signed [LEDGER_W+1:0] o_s7_long_room,
    output logic signed [LEDGER_W+1:0] o_s7_short_room,
    output logic                       o_s7_pass,
    output reason_e                    o_s7_reason
);

  localparam int unsigned ACCOUNT_W = $clog2(ACCOUNTS);
  localparam int unsigned HALF_W = PRICE_W / 2;
  localparam int unsigned FACTOR_W = HALF_W + 1;
  localparam int unsigned PARTIAL_W = 2 * FACTOR_W;
  localparam int unsigned PRODUCT_W = 2 * HALF_W;
  localparam int unsigned DIFF_W = PRICE_W + 1;
  localparam int unsigned BAND_SUM_W = DIFF_W + 1;
  localparam int unsigned ROOM_W = LEDGER_W + 2;
  localparam int unsigned NOTIONAL_CMP_W = NOTIONAL_W + 2;
  localparam int unsigned MIDDLE_EXTEND_W = NOTIONAL_W - PARTIAL_W - HALF_W;

  // STAGE 1 PARTIAL PRODUCTS
  // The price splits into a signed high half and an unsigned low half, and the
  // quantity into two unsigned halves. Unsigned halves are zero-extended so
  // every multiply is 17x17 signed.
  logic signed [ FACTOR_W-1:0] price_high;
  logic signed [ FACTOR_W-1:0] price_low;
  logic signed [ FACTOR_W-1:0] quantity_high;
  logic signed [ FACTOR_W-1:0] quantity_low;
  // The high and low products fit 32 bits, so their top two bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PARTIAL_W-1:0] partial_hh_nxt;
  logic signed [PARTIAL_W-1:0] partial_ll_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PARTIAL_W-1:0] partial_hl_nxt;
  logic signed [PARTIAL_W-1:0] partial_lh_nxt;

  always_comb begin
    price_high     = {i_s1_order.price[PRICE_W-1], i_s1_order.price[PRICE_W-1:HALF_W]};
    price_low      = {1'b0, i_s1_order.price[HALF_W-1:0]};
    quantity_high  = {1'b0, i_s1_order.quantity[QUANTITY_W-1:HALF_W]};
    quantity_low   = {1'b0, i_s1_order.quantity[HALF_W-1:0]};

    partial_hh_nxt = PARTIAL_W'(price_high) * PARTIAL_W'(quantity_high);
    partial_hl_nxt = PARTIAL_W'(price_high) * PARTIAL_W'(quantity_low);
    partial_lh_nxt = PARTIAL_W'(price_low) * PARTIAL_W'(quantity_high);
    partial_ll_nxt = PARTIAL_W'(price_low) * PARTIAL_W'(quantity_low);
  end

  logic signed [ PRODUCT_W-1:0] partial_hh_s2_r;
  logic signed [ PARTIAL_W-1:0] partial_hl_s2_r;
  logic signed [ PARTIAL_W-1:0] partial_lh_s2_r;
  logic        [ PRODUCT_W-1:0] partial_ll_s2_r;
  logic signed [   PRICE_W-1:0] price_s2_r;
  logic        [QUANTITY_W-1:0] quantity_s2_r;
  logic        [ ACCOUNT_W-1:0] account_s2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      partial_hh_s2_r <= partial_hh_nxt[PRODUCT_W-1:0];
      partial_hl_s2_r <= partial_hl_nxt;
      partial_lh_s2_r <= partial_lh_nxt;
      partial_ll_s2_r <= partial_ll_nxt[PRODUCT_W-1:0];
      price_s2_r      <= i_s1_order.price;
      quantity_s2_r   <= i_s1_order.quantity;
      account_s2_r    <= i_s1_order.account[ACCOUNT_W-1:0];
    end
  end

  // STAGE 2 TABLE CHECKS AND ROOMS
  logic signed [PARTIAL_W-1:0] middle_nxt;
  logic signed [NOTIONAL_W-1:0] outer_nxt;
  logic signed [DIFF_W-1:0] difference_nxt;
  logic max_quantity_nxt;
  logic signed [ROOM_W-1:0] long_room_nxt;
  logic signed [ROOM_W-1:0] short_room_nxt;

  // The high and low products do not overlap, so they are joined without an add.
  always_comb begin
    middle_nxt = partial_hl_s2_r + partial_lh_s2_r;
    outer_nxt = {partial_hh_s2_r, partial_ll_s2_r};

    difference_nxt = DIFF_W'(price_s2_r) - DIFF_W'($signed(i_s2_reference.price));
    max_quantity_nxt = quantity_s2_r > i_s2_inst_limit.max_quantity;

    long_room_nxt = ROOM_W'(i_s2_inst_limit.long_limit) - ROOM_W'(quantity_s2_r);
    short_room_nxt = ROOM_W'(i_s2_inst_limit.short_limit) - ROOM_W'(quantity_s2_r);
  end

  logic signed [ PARTIAL_W-1:0] middle_s3_r;
  logic signed [NOTIONAL_W-1:0] outer_s3_r;
  logic        [NOTIONAL_W-1:0] max_notional_s3_r;
  logic signed [    DIFF_W-1:0] difference_s3_r;
  logic        [   PRICE_W-1:0] band_s3_r;
  logic                         halt_s3_r;
  logic                         no_reference_s3_r;
  logic                         max_quantity_s3_r;
  logic signed [    ROOM_W-1:0] long_room_s3_r;
  logic signed [    ROOM_W-1:0] short_room_s3_r;
  logic        [ ACCOUNT_W-1:0] account_s3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      middle_s3_r       <= middle_nxt;
      outer_s3_r        <= outer_nxt;
      max_notional_s3_r <= i_s2_acct_limit.max_notional;
      difference_s3_r   <= difference_nxt;
      band_s3_r         <= i_s2_inst_limit.collar_band;
      halt_s3_r         <= i_s2_reference.halt;
      no_reference_s3_r <= !i_s2_reference.valid;
      max_quantity_s3_r <= max_quantity_nxt;
      long_room_s3_r    <= long_room_nxt;
      short_room_s3_r   <= short_room_nxt;
      account_s3_r      <= account_s2_r;
    end
  end

  // STAGE 3 NOTIONAL SUM AND COLLAR
  logic signed [NOTIONAL_W-1:0] product_nxt;
  logic signed [BAND_SUM_W-1:0] band_wide;
  logic signed [BAND_SUM_W-1:0] difference_wide;
  logic signed [BAND_SUM_W-1:0] band_floor_sum;
  logic collar_nxt;

  // The lower bound is tested as difference + band < 0 so that each side of the
  // collar is a single carry chain.
  always_comb begin
    product_nxt = outer_s3_r
        + {{MIDDLE_EXTEND_W{middle_s3_r[PARTIAL_W-1]}}, middle_s3_r, {HALF_W{1'b0}}};

    band_wide = {2'b00, band_s3_r};
    difference_wide = BAND_SUM_W'(difference_s3_r);
    band_floor_sum = difference_wide + band_wide;
    collar_nxt = (difference_wide > band_wide) || band_floor_sum[BAND_SUM_W-1];
  end

  logic signed [NOTIONAL_W-1:0] product_s4_r;
  logic        [NOTIONAL_W-1:0] max_notional_s4_r;
  logic                         halt_s4_r;
  logic                         no_reference_s4_r;
  logic                         collar_s4_r;
  logic                         max_quantity_s4_r;
  logic signed [    ROOM_W-1:0] long_room_s4_r;
  logic signed [    ROOM_W-1:0] short_room_s4_r;
  logic        [ ACCOUNT_W-1:0] account_s4_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      product_s4_r      <= product_nxt;
      max_notional_s4_r <= max_notional_s3_r;
      halt_s4_r         <= halt_s3_r;
      no_reference_s4_r <= no_reference_s3_r;
      collar_s4_r       <= collar_nxt;
      max_quantity_s4_r <= max_quantity_s3_r;
      long_room_s4_r    <= long_room_s3_r;
      short_room_s4_r   <= short_room_s3_r;
      account_s4_r      <= account_s3_r;
    end
  end

  // STAGE 4 NOTIONAL COMPARE
  logic signed [NOTIONAL_CMP_W-1:0] product_wide;
  logic signed [NOTIONAL_CMP_W-1:0] max_notional_wide;
  logic signed [NOTIONAL_CMP_W-1:0] notional_floor_sum;
  logic notional_nxt;

  // Compares run on 66 bits because the maximum is unsigned 64-bit. A maximum of
  // 2^63 or more then never rejects, as required.
  always_comb begin
    product_wide = NOTIONAL_CMP_W'(product_s4_r);
    max_notional_wide = {2'b00, max_notional_s4_r};
    notional_floor_sum = product_wide + max_notional_wide;
    notional_nxt = (product_wide > max_notional_wide) || notional_floor_sum[NOTIONAL_CMP_W-1];
  end

  logic                        halt_s5_r;
  logic                        no_reference_s5_r;
  logic                        collar_s5_r;
  logic                        max_quantity_s5_r;
  logic                        notional_s5_r;
  logic signed [   ROOM_W-1:0] long_room_s5_r;
  logic signed [   ROOM_W-1:0] short_room_s5_r;
  logic        [ACCOUNT_W-1:0] account_s5_r;
  reason_e                     early_reason_s5_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      halt_s5_r         <= halt_s4_r;
      no_reference_s5_r <= no_reference_s4_r;
      collar_s5_r       <= collar_s4_r;
      max_quantity_s5_r <= max_quantity_s4_r;
      notional_s5_r     <= notional_nxt;
      long_room_s5_r    <= long_room_s4_r;
      short_room_s5_r   <= short_room_s4_r;
      account_s5_r      <= account_s4_r;
      early_reason_s5_r <= i_s4_reason;
    end
  end

  // STAGE 5 STATIC REASON
  reason_e static_reason_nxt;

  always_comb begin
    if (halt_s5_r) begin
      static_reason_nxt = REASON_HALT;
    end else if (no_reference_s5_r) begin
      static_reason_nxt = REASON_NO_REFERENCE;
    end else if (collar_s5_r) begin
      static_reason_nxt = REASON_COLLAR;
    end else if (max_quantity_s5_r) begin
      static_reason_nxt = REASON_MAX_QUANTITY;
    end else if (notional_s5_r) begin
      static_reason_nxt = REASON_MAX_NOTIONAL;
    end else begin
      static_reason_nxt = REASON_NONE;
    end
  end

  reason_e                     static_reason_s6_r;
  reason_e                     early_reason_s6_r;
  logic signed [   ROOM_W-1:0] long_room_s6_r;
  logic signed [   ROOM_W-1:0] short_room_s6_r;
  logic        [ACCOUNT_W-1:0] account_s6_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      static_reason_s6_r <= static_reason_nxt;
      early_reason_s6_r  <= early_reason_s5_r;
      long_room_s6_r     <= long_room_s5_r;
      short_room_s6_r    <= short_room_s5_r;
      account_s6_r       <= account_s5_r;
    end
  end

  logic blocked_nxt;

  assign blocked_nxt = (early_reason_s6_r != REASON_NONE) || (static_reason_s6_r != REASON_NONE);

  reason_e                     static_reason_s7_r;
  reason_e                     early_reason_s7_r;
  logic                        blocked_s7_r;  // early or static failure
  logic signed [   ROOM_W-1:0] long_room_s7_r;
  logic signed [   ROOM_W-1:0] short_room_s7_r;
  logic        [ACCOUNT_W-1:0] account_s7_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      static_reason_s7_r <= static_reason_s6_r;
      early_reason_s7_r  <= early_reason_s6_r;
      blocked_s7_r       <= blocked_nxt;
      long_room_s7_r     <= long_room_s6_r;
      short_room_s7_r    <= short_room_s6_r;
      account_s7_r       <= account_s6_r;
    end
  end

  // FIRST-BEAT MARKS
  logic first_s5_r;
  logic first_s6_r;
  logic first_s7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_s5_r <= 1'b0;
      first_s6_r <= 1'b0;
      first_s7_r <= 1'b0;
    end else if (i_advance) begin
      first_s5_r <= i_s4_first;
      first_s6_r <= first_s5_r;
      first_s7_r <= first_s6_r;
    end
  end

  // KILL
  // The pin is sampled in every cycle, stalled or not, so an order sees the pin
  // as it was in the clock cycle before its commit.
  logic kill_pin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_pin_r <= 1'b0;
    end else begin
      kill_pin_r <= i_kill;
    end
  end

  // STAGE 7 VERDICT
  // Everything but the stateful failures is folded into open_s7 first, because
  // the stateful units select their updates with o_s7_pass in this cycle.
  logic kill_s7;
  logic account_kill_s7;
  logic open_s7;
  logic stateful_fail_s7;

  always_comb begin
    kill_s7 = kill_pin_r || i_kill_bit;
    account_kill_s7 = i_account_kill[account_s7_r];
    open_s7 = first_s7_r && !blocked_s7_r && !kill_s7 && !account_kill_s7;
    stateful_fail_s7 = i_s7_duplicate || i_s7_full || i_s7_saturated || i_s7_long_fail
        || i_s7_short_fail || i_s7_account_empty || i_s7_global_empty;
    o_s7_pass = open_s7 && !stateful_fail_s7;
  end

  always_comb begin
    if (!first_s7_r) begin
      o_s7_reason = REASON_NONE;
    end else if (early_reason_s7_r != REASON_NONE) begin
      o_s7_reason = early_reason_s7_r;
    end else if (kill_s7) begin
      o_s7_reason = REASON_KILL;
    end else if (account_kill_s7) begin
      o_s7_reason = REASON_ACCOUNT_KILL;
    end else if (static_reason_s7_r != REASON_NONE) begin
      o_s7_reason = static_reason_s7_r;
    end else if (i_s7_duplicate) begin
      o_s7_reason = REASON_DUPLICATE_TOKEN;
    end else if (i_s7_full) begin
      o_s7_reason = REASON_OOT_FULL;
    end else if (i_s7_saturated) begin
      o_s7_reason = REASON_LEDGER_SATURATED;
    end else if (i_s7_long_fail) begin
      o_s7_reason = REASON_LONG_LIMIT;
    end else if (i_s7_short_fail) begin
      o_s7_reason = REASON_SHORT_LIMIT;
    end else if (i_s7_account_empty) begin
      o_s7_reason = REASON_ACCOUNT_RATE;
    end else if (i_s7_global_empty) begin
      o_s7_reason = REASON_GLOBAL_RATE;
    end else begin
      o_s7_reason = REASON_NONE;
    end
  end

  assign o_s7_long_room  = long_room_s7_r;
  assign o_s7_short_room = short_room_s7_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  pass_only_on_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s7_pass |-> first_s7_r);

  reason_matches_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_s7_r |-> (o_s7_reason == REASON_NONE) == o_s7_pass);

  early_reason_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_s7_r |-> early_reason_s7_r <= REASON_LAST_EARLY);

  stateful_failure_only_for_orders :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stateful_fail_s7 |-> first_s7_r && (early_reason_s7_r == REASON_NONE));
`endif

endmodule
