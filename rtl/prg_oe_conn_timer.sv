// Retransmission timers, window probe requests and drain ends of the connection table.
module prg_oe_conn_timer
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input timer_config_t i_timer_config,
    input logic [TICK_W-1:0] i_time,  // low bits of the time base
    // CONNECTION STATE AND EVENTS
    input logic [CONNECTIONS-1:0] i_live,
    input logic [CONNECTIONS-1:0] i_open,
    input logic [CONNECTIONS-1:0] i_abort,
    input logic [CONNECTIONS-1:0] i_peer_reset,
    input logic [CONNECTIONS-1:0] i_draining,  // draining or DRAIN this cycle
    input logic [CONNECTIONS-1:0] i_txbuf_empty,
    input logic [CONNECTIONS-1:0] i_pending,
    input logic [CONNECTIONS-1:0] i_pending_set,  // by a segment of this cycle
    input logic [CONNECTIONS-1:0] i_advance,  // ACK that advances snd_una
    input logic i_advance_short,  // that ACK is below snd_nxt
    input logic [CONNECTIONS-1:0] i_good_message,
    input logic [CONNECTIONS-1:0] i_probe_grant,
    input logic [CONNECTIONS-1:0] i_probe_wanted,
    input logic [SEQ_W-1:0] i_snd_una[CONNECTIONS],
    input logic [SEQ_W-1:0] i_snd_nxt[CONNECTIONS],
    // TIMER STATE AND DECISIONS
    output logic [CONNECTIONS-1:0] o_running,
    output logic [TIMER_W-1:0] o_ticks[CONNECTIONS],
    output logic [BACKOFF_W-1:0] o_backoff[CONNECTIONS],
    output logic [RETRY_W-1:0] o_retries[CONNECTIONS],
    output logic [CONNECTIONS-1:0] o_probe,
    output logic [CONNECTIONS-1:0] o_probe_wanted,
    output logic [CONNECTIONS-1:0] o_drained,
    output logic [CONNECTIONS-1:0] o_fail,
    output logic [CONNECTIONS-1:0] o_timeout,
    output logic [CONNECTIONS-1:0] o_go_back,
    output logic [CONNECTIONS-1:0] o_tick,  // tick of this cycle
    output logic [CONNECTIONS-1:0] o_fail_due  // the expiry fails unless an ACK advances now
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned BACKOFFS = 1 << BACKOFF_W;

  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  // STATE
  conn_mask_t                 running_r;
  logic       [  TIMER_W-1:0] ticks_r        [CONNECTIONS];
  logic       [BACKOFF_W-1:0] backoff_r      [CONNECTIONS];
  logic       [  RETRY_W-1:0] retries_r      [CONNECTIONS];
  conn_mask_t                 probe_r;
  conn_mask_t                 probe_wanted_r;

  // TIMEOUTS BY BACKOFF
  // The timeout of every backoff step is kept in flops, so a timer load is one multiplexer
  // from them. A new setting reaches the timers one cycle after it is written.
  logic       [  TIMER_W-1:0] timeout_r      [   BACKOFFS];

  for (genvar step = 0; step < BACKOFFS; step++) begin : g_timeout
    logic [TIMER_W+BACKOFFS-2:0] shifted;

    always_comb begin
      shifted = (TIMER_W + BACKOFFS - 1)'(i_timer_config.timeout) << step;
      if (i_timer_config.timeout == '0) begin
        shifted = (TIMER_W + BACKOFFS - 1)'(1) << step;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        timeout_r[step] <= '1;
      end else begin
        timeout_r[step] <= shifted[TIMER_W+BACKOFFS-2:TIMER_W] != '0 ? '1 : shifted[TIMER_W-1:0];
      end
    end
  end

  // TICK
  // The connection whose index equals the low bits of the time has its tick, one per cycle.
  // The tick select and the tick connection's expiry, outstanding data and retries are
  // registered one cycle ahead from the next state, so the failure and the drain end of a
  // tick come from flops through a few gates and can mask grants and mark frames in their own
  // cycle. The registers are clear in the first cycle after a reset, whose tick has no effect
  // because every connection is closed.
  logic [TICK_W-1:0] time_next;
  conn_mask_t tick_next;
  conn_mask_t tick_select_r;
  logic tick_expire_r;
  logic tick_outstanding_r;
  logic [RETRY_W-1:0] tick_retries_r;
  conn_mask_t running_nxt;
  logic [TIMER_W-1:0] ticks_nxt[CONNECTIONS];
  logic [RETRY_W-1:0] retries_nxt[CONNECTIONS];

  assign time_next = i_time + 1'b1;
  assign tick_next = time_next[TICK_W-1:CONN_BITS] == '0 ?
      CONNECTIONS'(1) << time_next[CONN_BITS-1:0] : '0;

  // Next tick connection. A good message end makes data outstanding, because a message has at
  // least one byte, and an advancing ACK leaves it outstanding when it is below snd_nxt.
  logic next_running;
  logic [TIMER_W-1:0] next_ticks;
  logic [RETRY_W-1:0] next_retries;
  logic next_good_message;
  logic next_advance;
  logic [SEQ_W-1:0] next_una;
  logic [SEQ_W-1:0] next_nxt;
  logic next_outstanding;

  always_comb begin
    next_running = 1'b0;
    next_ticks = '0;
    next_retries = '0;
    next_good_message = 1'b0;
    next_advance = 1'b0;
    next_una = '0;
    next_nxt = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      next_running |= tick_next[conn] && running_nxt[conn];
      next_ticks |= tick_next[conn] ? ticks_nxt[conn] : '0;
      next_retries |= tick_next[conn] ? retries_nxt[conn] : '0;
      next_good_message |= tick_next[conn] && i_good_message[conn];
      next_advance |= tick_next[conn] && i_advance[conn];
      next_una |= tick_next[conn] ? i_snd_una[conn] : '0;
      next_nxt |= tick_next[conn] ? i_snd_nxt[conn] : '0;
    end
    next_outstanding = next_good_message || (next_advance ? i_advance_short : next_una != next_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_select_r      <= '0;
      tick_expire_r      <= 1'b0;
      tick_outstanding_r <= 1'b0;
      tick_retries_r     <= '0;
    end else begin
      tick_select_r      <= tick_next;
      tick_expire_r      <= next_running && next_ticks == TIMER_W'(1);
      tick_outstanding_r <= next_outstanding;
      tick_retries_r     <= next_retries;
    end
  end

  // Fields of the tick connection that only its own next state needs
  logic [  TIMER_W-1:0] tick_ticks;
  logic [BACKOFF_W-1:0] tick_backoff;

  always_comb begin
    tick_ticks   = '0;
    tick_backoff = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      tick_ticks |= tick_select_r[conn] ? ticks_r[conn] : '0;
      tick_backoff |= tick_select_r[conn] ? backoff_r[conn] : '0;
    end
  end

  logic [RETRY_W:0] retries_up;
  logic fail;
  logic [BACKOFF_W-1:0] backoff_up;
  logic [TIMER_W-1:0] ticks_down;
  logic [TIMER_W-1:0] timeout_up;

  assign retries_up = {1'b0, tick_retries_r} + 1'b1;
  assign fail = retries_up > {1'b0, i_timer_config.retry_limit};
  assign backoff_up = {1'b0, tick_backoff} + 1'b1 > {1'b0, i_timer_config.backoff_limit} ?
      i_timer_config.backoff_limit : tick_backoff + 1'b1;
  assign ticks_down = tick_ticks - 1'b1;
  assign timeout_up = timeout_r[backoff_up];

  // CONNECTIONS
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic tick_here;
    logic expiry_here;
    logic probe_here;
    logic closing;
    logic [BACKOFF_W-1:0] backoff_nxt;

    // Closes, in the order command, segment, tick
    assign tick_here = tick_select_r[conn] && i_live[conn] && !i_abort[conn] && !i_peer_reset[conn];
    assign o_drained[conn] = tick_here && i_draining[conn] && i_txbuf_empty[conn]
        && !i_pending[conn] && !i_pending_set[conn];
    assign expiry_here = tick_here && tick_expire_r && !o_drained[conn] && !i_advance[conn];
    assign o_fail[conn] = expiry_here && tick_outstanding_r && fail;
    assign o_timeout[conn] = expiry_here && tick_outstanding_r;
    assign o_go_back[conn] = o_timeout[conn] && !fail;
    assign probe_here = expiry_here && !tick_outstanding_r && probe_wanted_r[conn];
    assign o_fail_due[conn] = tick_select_r[conn] && tick_expire_r && tick_outstanding_r && fail;
    assign closing = i_abort[conn] || i_peer_reset[conn] || o_drained[conn] || o_fail[conn];

    // PROBE REQUEST
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        probe_r[conn]        <= 1'b0;
        probe_wanted_r[conn] <= 1'b0;
      end else begin
        probe_wanted_r[conn] <= i_probe_wanted[conn] && !closing;
        if (i_open[conn] || closing) begin
          probe_r[conn] <= 1'b0;
        end else if (probe_here) begin
          probe_r[conn] <= 1'b1;
        end else if (i_probe_grant[conn] || !probe_wanted_r[conn]) begin
          probe_r[conn] <= 1'b0;
        end
      end
    end

    // TIMER
    // Priority: open and close, an advancing ACK, the expiry, then a start and the count.
    always_comb begin
      running_nxt[conn] = running_r[conn];
      ticks_nxt[conn]   = ticks_r[conn];
      backoff_nxt       = backoff_r[conn];
      retries_nxt[conn] = retries_r[conn];
      if (i_open[conn] || closing) begin
        running_nxt[conn] = 1'b0;
        ticks_nxt[conn]   = '0;
        backoff_nxt       = '0;
        retries_nxt[conn] = '0;
      end else if (i_advance[conn]) begin
        // A good message end of this cycle moves snd_nxt past the ACK, because a message has at
        // least one byte, so it stands in for the compare with the new snd_nxt.
        backoff_nxt = '0;
        retries_nxt[conn] = '0;
        running_nxt[conn] = i_good_message[conn] || i_advance_short || probe_wanted_r[conn];
        ticks_nxt[conn]   = i_good_message[conn] || i_advance_short || probe_wanted_r[conn] ?
            timeout_r[0] : '0;
      end else if (expiry_here) begin
        if (o_go_back[conn]) begin
          retries_nxt[conn] = retries_up[RETRY_W-1:0];
        end
        if (o_go_back[conn] || probe_here) begin
          backoff_nxt     = backoff_up;
          ticks_nxt[conn] = timeout_up;
        end else if (i_good_message[conn]) begin
          ticks_nxt[conn] = timeout_r[backoff_r[conn]];
        end else begin
          running_nxt[conn] = 1'b0;
          ticks_nxt[conn]   = '0;
        end
      end else if (!running_r[conn] && i_live[conn] && (i_good_message[conn] || probe_wanted_r[conn]))
      begin
        running_nxt[conn] = 1'b1;
        ticks_nxt[conn]   = timeout_r[backoff_r[conn]];
      end else if (tick_here && running_r[conn]) begin
        ticks_nxt[conn] = ticks_down;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        running_r[conn] <= 1'b0;
        ticks_r[conn]   <= '0;
        backoff_r[conn] <= '0;
        retries_r[conn] <= '0;
      end else begin
        running_r[conn] <= running_nxt[conn];
        ticks_r[conn]   <= ticks_nxt[conn];
        backoff_r[conn] <= backoff_nxt;
        retries_r[conn] <= retries_nxt[conn];
      end
    end

    assign o_ticks[conn]   = ticks_r[conn];
    assign o_backoff[conn] = backoff_r[conn];
    assign o_retries[conn] = retries_r[conn];

    // ASSERTIONS
`ifndef SYNTHESIS
    timer_only_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        running_r[conn] |-> i_live[conn] && ticks_r[conn] != '0);

    // Values of the previous cycle, kept in flops so every tool samples them alike
    logic [BACKOFF_W-1:0] backoff_before;
    logic [BACKOFF_W-1:0] backoff_limit_before;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        backoff_before       <= '0;
        backoff_limit_before <= '0;
      end else begin
        backoff_before       <= backoff_r[conn];
        backoff_limit_before <= i_timer_config.backoff_limit;
      end
    end

    backoff_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        backoff_r[conn] != backoff_before && backoff_r[conn] != '0
        |-> backoff_r[conn] <= backoff_limit_before);

    // The retry count passes the limit only in the expiry that fails the connection, and
    // is cleared by that close.
    logic [RETRY_W:0] highest_retry_limit;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        highest_retry_limit <= {1'b0, i_timer_config.retry_limit};
      end else if ({1'b0, i_timer_config.retry_limit} > highest_retry_limit) begin
        highest_retry_limit <= {1'b0, i_timer_config.retry_limit};
      end
    end

    retries_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, retries_r[conn]} <= highest_retry_limit + 1'b1);

    fail_only_past_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fail[conn] |-> retries_up > {1'b0, i_timer_config.retry_limit});

    // Sent data not yet acknowledged always has a running timer, also after an ACK and a good
    // message end in one cycle.
    outstanding_data_timed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_live[conn] && i_snd_una[conn] != i_snd_nxt[conn] |-> running_r[conn]);

    logic ack_with_end_before;

    always_ff @(posedge i_clk) begin
      ack_with_end_before <= i_rst_n && i_advance[conn] && i_good_message[conn] && !closing;
    end

    ack_with_message_end_keeps_timer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_with_end_before |-> running_r[conn]);

    // The tick registers hold the tick connection's own state
    tick_retries_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tick_select_r[conn] |-> tick_retries_r == retries_r[conn]);

    tick_expiry_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tick_select_r[conn] |-> tick_expire_r == (running_r[conn] && ticks_r[conn] == TIMER_W'(1)));

    tick_outstanding_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tick_select_r[conn] && running_r[conn]
        |-> tick_outstanding_r == (i_snd_una[conn] != i_snd_nxt[conn]));

    // Drain end
    drained_only_empty_without_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_drained[conn] |-> tick_select_r[conn] && i_txbuf_empty[conn] && !i_pending[conn]);

    drain_ends_at_first_quiet_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tick_select_r[conn] && i_live[conn] && i_draining[conn] && i_txbuf_empty[conn]
        && !i_pending[conn] && !i_pending_set[conn] && !i_abort[conn] && !i_peer_reset[conn]
        |-> o_drained[conn]);
`endif
  end

  assign o_tick         = tick_select_r;
  assign o_running      = running_r;
  assign o_probe        = probe_r;
  assign o_probe_wanted = probe_wanted_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_tick_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tick_select_r));

  // The tick is the one of the time base, except in the first cycle after a reset
  logic [TICK_W-1:0] time_before;
  logic time_stepped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_before  <= '0;
      time_stepped <= 1'b0;
    end else begin
      time_before  <= i_time;
      time_stepped <= 1'b1;
    end
  end

  tick_of_time_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      time_stepped && i_time == time_before + 1'b1
      |-> tick_select_r == (i_time[TICK_W-1:CONN_BITS] == '0 ?
      CONNECTIONS'(1) << i_time[CONN_BITS-1:0] : '0));

  one_close_per_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_drained | o_fail));
`endif

endmodule
