// Connection table: states, sequence fields, receive rules and retransmission timers.
module prg_oe_conn
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // COMMANDS AND SETTINGS
    input  logic                            i_command_valid,
    input  conn_command_t                   i_command,
    input  timer_config_t                   i_timer_config,
    input  logic          [     TIME_W-1:0] i_time,
    input  conn_setup_t                     i_conn_setup       [CONNECTIONS],
    input  logic          [CONNECTIONS-1:0] i_txbuf_empty,
    input  msg_head_t                       i_head             [CONNECTIONS],
    // TRANSMIT EVENTS
    input  logic                            i_grant_event_valid,
    input  grant_event_t                    i_grant_event,
    input  logic                            i_rollback_valid,
    input  rollback_t                       i_rollback,
    input  logic                            i_frame_done_valid,
    input  frame_done_t                     i_frame_done,
    // SEGMENT SUMMARIES
    input  logic                            i_summary_valid,
    input  seg_summary_t                    i_summary,
    // STATE AND RESULTS
    output conn_view_t                      o_conn_view        [CONNECTIONS],
    output logic          [CONNECTIONS-1:0] o_retransmit_start,
    output logic          [CONNECTIONS-1:0] o_retransmit_single,
    output logic          [CONNECTIONS-1:0] o_close,
    output close_reason_e                   o_close_reason     [CONNECTIONS],
    output logic          [CONNECTIONS-1:0] o_reset_select,
    output logic          [CONNECTIONS-1:0] o_tick_close,
    output logic                            o_release_valid,
    output ack_release_t                    o_release,
    output logic                            o_decision_valid,
    output rx_decision_t                    o_decision,
    output conn_events_t                    o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned DELTA_W = LENGTH_W + 2;  // signed sum of one grant and two returns

  typedef logic signed [SEQ_W-1:0] seq_diff_t;
  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  // TABLE
  conn_state_e                    state_r     [CONNECTIONS];
  logic        [GENERATION_W-1:0] generation_r[CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_una_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_gnt_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_nxt_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] rcv_nxt_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_wnd_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_wl1_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] snd_wl2_r   [CONNECTIONS];
  logic        [       SEQ_W-1:0] recover_r   [CONNECTIONS];
  logic        [     SCALE_W-1:0] scale_r     [CONNECTIONS];
  logic                           pending_r   [CONNECTIONS];
  logic                           owed_r      [CONNECTIONS];
  logic                           fin_r       [CONNECTIONS];
  logic                           go_back_r   [CONNECTIONS];
  logic        [ DUP_COUNT_W-1:0] dup_count_r [CONNECTIONS];

  conn_mask_t                     live;

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_live
    assign live[conn] = state_r[conn] == CONN_ESTABLISHED || state_r[conn] == CONN_DRAINING;
  end

  // COMMAND DECODE
  conn_mask_t command_select;
  conn_mask_t open_command;
  conn_mask_t drain_command;
  conn_mask_t abort_command;

  assign command_select = i_command_valid ? CONNECTIONS'(1) << CONN_BITS'(i_command.conn) : '0;
  assign open_command   = i_command.kind == CONN_COMMAND_OPEN ? command_select : '0;
  assign drain_command  = i_command.kind == CONN_COMMAND_DRAIN ? command_select : '0;
  assign abort_command  = i_command.kind == CONN_COMMAND_ABORT ? command_select : '0;

  // SEGMENT, FIRST CYCLE
  // The rules of the segment are decided here from the fields as they stand in the summary
  // cycle, through one-hot AND-OR selects. Only segments write snd_una, snd_wnd, SND.WL1,
  // SND.WL2, rcv_nxt and FIN received, and a summary comes at most every other cycle, so
  // those fields do not change before the writes of the next cycle.
  conn_mask_t segment_select;
  logic [SEQ_W-1:0] rcv;
  logic [SEQ_W-1:0] nxt;
  logic [SEQ_W-1:0] una;
  logic [SEQ_W-1:0] wnd;
  logic [SEQ_W-1:0] wl1;
  logic [SEQ_W-1:0] wl2;
  logic [SCALE_W-1:0] scale;
  logic [WINDOW_W-1:0] rst_window;
  logic segment_live;
  logic segment_fin_seen;

  assign segment_select = CONNECTIONS'(1) << CONN_BITS'(i_summary.conn);

  always_comb begin
    rcv = '0;
    nxt = '0;
    una = '0;
    wnd = '0;
    wl1 = '0;
    wl2 = '0;
    scale = '0;
    rst_window = '0;
    segment_live = 1'b0;
    segment_fin_seen = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      rcv |= segment_select[conn] ? rcv_nxt_r[conn] : '0;
      nxt |= segment_select[conn] ? snd_nxt_r[conn] : '0;
      una |= segment_select[conn] ? snd_una_r[conn] : '0;
      wnd |= segment_select[conn] ? snd_wnd_r[conn] : '0;
      wl1 |= segment_select[conn] ? snd_wl1_r[conn] : '0;
      wl2 |= segment_select[conn] ? snd_wl2_r[conn] : '0;
      scale |= segment_select[conn] ? scale_r[conn] : '0;
      rst_window |= segment_select[conn] ? i_conn_setup[conn].rcv_window : '0;
      segment_live |= segment_select[conn] && live[conn] && !abort_command[conn];
      segment_fin_seen |= segment_select[conn] && fin_r[conn];
    end
  end

  seq_diff_t ack_past_nxt;
  seq_diff_t ack_past_una;
  seq_diff_t seq_past_wl1;
  seq_diff_t ack_past_wl2;
  seq_diff_t seq_past_rcv;
  seq_diff_t end_past_rcv;
  logic [SEQ_W-1:0] segment_end;
  logic [SEQ_W-1:0] window_scaled;
  logic [PAYLOAD_LENGTH_W-1:0] skip_bytes;
  logic seq_below_rcv;
  logic [SEQ_W+1:0] seq_past_window;
  logic rst_in_window;

  always_comb begin
    ack_past_nxt  = i_summary.ack - nxt;
    ack_past_una  = i_summary.ack - una;
    seq_past_wl1  = i_summary.seq - wl1;
    ack_past_wl2  = i_summary.ack - wl2;
    seq_past_rcv  = i_summary.seq - rcv;
    segment_end   = i_summary.seq + SEQ_W'(i_summary.payload_length);
    end_past_rcv  = i_summary.seq + SEQ_W'(i_summary.payload_length) - rcv;
    window_scaled = SEQ_W'(i_summary.window) << scale;
    skip_bytes    = PAYLOAD_LENGTH_W'(rcv - i_summary.seq);
  end

  // RST window compare, SEG.SEQ - rcv_nxt < W modulo 2^32. It is taken from one three-input
  // difference in parallel with the borrow of SEG.SEQ - rcv_nxt rather than after it, so it fits
  // the summary cycle and the pending ACK of a segment reaches its second cycle from flops.
  assign seq_below_rcv   = i_summary.seq < rcv;
  assign seq_past_window = {2'b00, i_summary.seq} - {2'b00, rcv} - (SEQ_W + 2)'(rst_window);
  assign rst_in_window   = seq_past_window[SEQ_W+1] && !(seq_below_rcv && seq_past_window[SEQ_W]);

  logic segment_ok;
  logic has_ack;
  logic has_fin;
  logic has_rst;
  logic has_syn;
  logic segment_normal;
  logic ack_above;
  logic data_step;
  logic has_data;
  logic room_drop;
  logic in_order;
  logic starts_before;
  logic ends_after;
  logic deliver;
  logic trimmed;
  logic old_segment;
  logic out_of_order;
  logic fin_empty;
  logic advance;
  logic window_update;
  logic dup_ack;
  logic peer_reset;
  logic rst_ahead;
  logic syn_challenge;
  logic challenge;
  logic set_pending;

  assign segment_ok = i_summary_valid && i_summary.checksum_ok && i_summary.fcs_ok && !i_summary.stale
      && segment_live;
  assign has_ack = i_summary.flags[TCP_ACK];
  assign has_fin = i_summary.flags[TCP_FIN];
  assign has_rst = i_summary.flags[TCP_RST];
  assign has_syn = i_summary.flags[TCP_SYN];
  assign segment_normal = segment_ok && !has_rst && !has_syn;
  assign ack_above = has_ack && ack_past_nxt > 0;

  // ACK and window
  assign data_step = segment_normal && !ack_above;
  assign advance = data_step && has_ack && ack_past_una > 0;
  assign window_update = data_step && has_ack && ack_past_una >= 0
      && (ack_past_una > 0 || seq_past_wl1 > 0 || (i_summary.seq == wl1 && ack_past_wl2 >= 0));
  assign dup_ack = data_step && has_ack && !has_fin && !has_data && i_summary.ack == una
      && window_scaled == wnd && una != nxt;

  // Data and FIN
  assign has_data = i_summary.payload_length != '0;
  assign room_drop = has_data && !i_summary.stored;
  assign in_order = i_summary.seq == rcv;
  assign starts_before = seq_past_rcv < 0;
  assign ends_after = end_past_rcv > 0;
  assign deliver = data_step && has_data && !room_drop && !segment_fin_seen
      && (in_order || (starts_before && ends_after));
  assign trimmed = deliver && !in_order;
  assign old_segment = data_step && has_data && !room_drop && starts_before && !ends_after;
  assign out_of_order = data_step && has_data && !room_drop && !in_order && !starts_before;
  assign fin_empty = data_step && !has_data && in_order && !segment_fin_seen;

  // RST and SYN
  assign peer_reset = segment_ok && has_rst && in_order;
  assign rst_ahead = segment_ok && has_rst && !in_order;
  assign syn_challenge = segment_ok && has_syn && !has_rst;
  assign challenge = syn_challenge || (rst_ahead && rst_in_window);

  // An in-order FIN without data sets the pending ACK here, one with data through its data
  assign set_pending = (data_step && (has_data || !in_order || (has_fin && !segment_fin_seen)))
      || (segment_normal && ack_above) || challenge;

  // DECISION AND DATA EVENTS
  logic decision_valid_r;
  rx_decision_t decision_r;
  conn_events_t events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_valid_r <= 1'b0;
    end else begin
      decision_valid_r <= i_summary_valid && i_summary.stored;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_summary_valid) begin
      decision_r.deliver <= deliver;
      decision_r.conn    <= i_summary.conn;
      decision_r.skip    <= trimmed ? skip_bytes : '0;
      decision_r.bytes   <= trimmed ? PAYLOAD_LENGTH_W'(end_past_rcv) : i_summary.payload_length;
    end
  end

  assign o_events = events_r;

  // SEGMENT, SECOND CYCLE
  // The segment is applied in the next cycle from registered results: table writes, delivery
  // and counts together. It has no effect when its connection closed in between or closes now
  // by an ABORT, a failure or the end of a drain.
  logic late_valid_r;
  conn_mask_t late_select_r;
  logic late_advance_r;
  logic late_window_r;
  logic late_dup_r;
  logic late_deliver_r;
  logic late_has_fin_r;
  logic late_fin_empty_r;
  logic late_reset_r;
  logic late_challenge_r;
  logic late_pending_r;
  logic late_trimmed_r;
  logic late_out_of_order_r;
  logic late_old_r;
  logic [SEQ_W-1:0] late_seq_r;
  logic [SEQ_W-1:0] late_ack_number_r;
  logic [SEQ_W-1:0] late_window_scaled_r;
  logic [SEQ_W-1:0] late_end_r;
  logic [ACKED_W-1:0] late_acked_r;
  logic [CONN_W-1:0] late_conn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
    end else begin
      late_valid_r <= segment_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (segment_ok) begin
      late_select_r        <= segment_select;
      late_advance_r       <= advance;
      late_window_r        <= window_update;
      late_dup_r           <= dup_ack;
      late_deliver_r       <= deliver;
      late_has_fin_r       <= has_fin;
      late_fin_empty_r     <= fin_empty;
      late_reset_r         <= peer_reset;
      late_challenge_r     <= challenge;
      late_pending_r       <= set_pending;
      late_trimmed_r       <= trimmed;
      late_out_of_order_r  <= out_of_order;
      late_old_r           <= old_segment;
      late_seq_r           <= i_summary.seq;
      late_ack_number_r    <= i_summary.ack;
      late_window_scaled_r <= window_scaled;
      late_end_r           <= segment_end;
      late_acked_r         <= ACKED_W'(ack_past_una);
      late_conn_r          <= i_summary.conn;
    end
  end

  conn_mask_t fail_here;
  conn_mask_t drained_here;
  conn_mask_t tick;
  conn_mask_t fail_due;
  conn_mask_t drain_due;
  conn_mask_t late_reached;
  conn_mask_t last_drain;
  conn_mask_t late_here;
  conn_mask_t late_applied_select;
  logic late_applied;
  logic [SEQ_W-1:0] late_nxt;
  logic [SEQ_W-1:0] late_recover;
  logic [SEQ_W-1:0] late_rcv;
  logic late_outstanding;
  logic recovered;
  logic late_fin;

  assign late_fin = late_has_fin_r && (late_deliver_r || late_fin_empty_r);

  // The segment reaches a live connection that no command closes now. Its ACK and pending
  // ACK go to the tick first, and it is applied unless the tick then fails the connection or
  // ends its drain.
  assign late_here = late_valid_r ? late_select_r & live & ~abort_command : '0;
  assign late_applied_select = late_here & ~(fail_here | drained_here);
  assign late_applied = late_applied_select != '0;

  // A RST close of this cycle straight from the flops. The live and ABORT terms are left out,
  // because a connection that fails them is not sending or is closing anyway.
  assign o_reset_select = late_valid_r && late_reset_r ? late_select_r : '0;

  // The failure and the drain end of this cycle for the scheduler and the abort mark, from
  // flops through a few gates. The live, ABORT and RST terms are left out: where they would
  // clear a bit, an ABORT or RST closes the connection now or it is not live, and a closed
  // connection has no frame left to grant or mark.
  assign late_reached = late_valid_r ? late_select_r : '0;

  // A DRAIN of this cycle is taken from the command fields, which hold the last command, rather
  // than through the command valid and its state check. For a live connection the two agree,
  // because a DRAIN that took effect earlier has made it draining or closed it.
  assign last_drain = i_command.kind == CONN_COMMAND_DRAIN ?
      CONNECTIONS'(1) << CONN_BITS'(i_command.conn) : '0;
  assign o_tick_close = (fail_due & ~(late_advance_r ? late_reached : '0))
      | (drain_due & ~(late_pending_r ? late_reached : '0));
  assign late_rcv = late_end_r + SEQ_W'(late_fin);

  // A decision delivers only when its segment is applied in this cycle
  always_comb begin
    o_decision = decision_r;
    o_decision.deliver = decision_r.deliver && late_applied;
  end

  assign o_decision_valid = decision_valid_r;

  // snd_nxt and the recover point can change between the two cycles, so they are read now
  always_comb begin
    late_nxt = '0;
    late_recover = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      late_nxt |= late_select_r[conn] ? snd_nxt_r[conn] : '0;
      late_recover |= late_select_r[conn] ? recover_r[conn] : '0;
    end
  end

  seq_diff_t ack_past_recover;

  assign ack_past_recover = late_ack_number_r - late_recover;
  assign recovered = ack_past_recover >= 0;
  assign late_outstanding = late_ack_number_r != late_nxt;

  // RELEASE
  logic release_valid_r;
  ack_release_t release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= late_applied && late_advance_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_applied && late_advance_r) begin
      release_r.conn  <= late_conn_r;
      release_r.bytes <= late_acked_r;
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release       = release_r;

  // TIMERS
  conn_mask_t running;
  logic [TIMER_W-1:0] ticks[CONNECTIONS];
  logic [BACKOFF_W-1:0] backoff[CONNECTIONS];
  logic [RETRY_W-1:0] retries[CONNECTIONS];
  conn_mask_t probe;
  conn_mask_t probe_wanted_r;
  conn_mask_t timeout_here;
  conn_mask_t go_back_here;
  conn_mask_t reset_applied;
  conn_mask_t draining;
  conn_mask_t pending;
  conn_mask_t pending_set;
  conn_mask_t advance_here;
  conn_mask_t good_message;
  conn_mask_t probe_grant;
  conn_mask_t probe_wanted;

  prg_oe_conn_timer #(
      .CONNECTIONS(CONNECTIONS)
  ) u_timer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_timer_config (i_timer_config),
      .i_time         (i_time[TICK_W-1:0]),
      .i_live         (live),
      .i_open         (open_command),
      .i_abort        (abort_command),
      .i_peer_reset   (reset_applied),
      .i_draining     (draining),
      .i_txbuf_empty  (i_txbuf_empty),
      .i_pending      (pending),
      .i_pending_set  (pending_set),
      .i_advance      (advance_here),
      .i_advance_short(late_outstanding),
      .i_good_message (good_message),
      .i_probe_grant  (probe_grant),
      .i_probe_wanted (probe_wanted),
      .i_snd_una      (snd_una_r),
      .i_snd_nxt      (snd_nxt_r),
      .o_running      (running),
      .o_ticks        (ticks),
      .o_backoff      (backoff),
      .o_retries      (retries),
      .o_probe        (probe),
      .o_probe_wanted (probe_wanted_r),
      .o_drained      (drained_here),
      .o_fail         (fail_here),
      .o_timeout      (timeout_here),
      .o_go_back      (go_back_here),
      .o_tick         (tick),
      .o_fail_due     (fail_due)
  );

  // GOOD FRAME END
  // One frame ends per cycle, so snd_nxt has one shared adder behind a one-hot select.
  conn_mask_t done_select;
  logic [SEQ_W-1:0] done_base;
  logic [SEQ_W-1:0] done_nxt;

  assign done_select = CONNECTIONS'(1) << CONN_BITS'(i_frame_done.conn);

  always_comb begin
    done_base = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      done_base |= done_select[conn] ? snd_nxt_r[conn] : '0;
    end
    done_nxt = done_base + SEQ_W'(i_frame_done.length);
  end

  // CONNECTIONS
  conn_mask_t retransmit_start_r;
  conn_mask_t retransmit_single_r;
  conn_mask_t close_r;
  close_reason_e close_reason_r[CONNECTIONS];
  conn_mask_t fast_here;

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic segment_here;
    logic segment_applied;
    logic grant_here;
    logic rollback_here;
    logic done_here;
    logic message_done;
    logic aborted_message;
    logic clear_pending;
    logic aborted_frame;
    logic reset_here;
    logic closing;
    close_reason_e reason;

    assign segment_here = late_here[conn];
    assign segment_applied = late_applied_select[conn];
    assign grant_here = i_grant_event_valid && i_grant_event.kind == FRAME_MESSAGE
        && i_grant_event.conn == CONN_W'(conn) && live[conn];
    assign probe_grant[conn] = i_grant_event_valid && i_grant_event.kind == FRAME_PROBE
        && i_grant_event.conn == CONN_W'(conn);
    assign rollback_here = i_rollback_valid && i_rollback.conn == CONN_W'(conn) && live[conn];
    assign done_here = i_frame_done_valid && i_frame_done.kind != FRAME_HOST && !i_frame_done.stale
        && i_frame_done.conn == CONN_W'(conn) && i_frame_done.generation == generation_r[conn]
        && live[conn];
    assign message_done = done_here && i_frame_done.kind == FRAME_MESSAGE;
    assign good_message[conn] = message_done && i_frame_done.good;
    assign aborted_message = message_done && !i_frame_done.good && !i_frame_done.dropped;
    assign clear_pending = done_here && i_frame_done.good && i_frame_done.ack == rcv_nxt_r[conn];
    assign aborted_frame = done_here && !i_frame_done.good;

    // Closes, in the order command, segment, tick
    assign reset_here = segment_here && late_reset_r;
    assign reset_applied[conn] = reset_here;
    assign draining[conn] = state_r[conn] == CONN_DRAINING || drain_command[conn];
    assign drain_due[conn] = tick[conn] && (state_r[conn] == CONN_DRAINING || last_drain[conn])
        && i_txbuf_empty[conn] && !pending_r[conn];
    assign pending[conn] = pending_r[conn];
    assign pending_set[conn] = segment_here && late_pending_r;
    assign advance_here[conn] = segment_here && late_advance_r;
    assign fast_here[conn] = segment_applied && late_dup_r && dup_count_r[conn] == DUP_COUNT_W'(2)
        && !go_back_r[conn] && !timeout_here[conn] && !closing;
    assign closing = abort_command[conn] || reset_here || drained_here[conn] || fail_here[conn];

    always_comb begin
      reason = CLOSE_ABORT;
      if (abort_command[conn]) begin
        reason = CLOSE_ABORT;
      end else if (reset_here) begin
        reason = CLOSE_RESET;
      end else if (drained_here[conn]) begin
        reason = CLOSE_DRAINED;
      end else begin
        reason = CLOSE_FAILED;
      end
    end

    // A head message that does not fit the window while nothing is outstanding. With
    // snd_gnt equal to snd_una the window test reduces to the length against snd_wnd.
    assign probe_wanted[conn] = live[conn] && i_head[conn].valid && i_head[conn].complete
        && !i_head[conn].dropped && snd_una_r[conn] == snd_nxt_r[conn]
        && snd_nxt_r[conn] == snd_gnt_r[conn] && SEQ_W'(i_head[conn].length) > snd_wnd_r[conn];

    // GRANTED POINTER
    // A grant, a rollback and an abort of one connection are summed before the one add, so
    // all of them take effect in one cycle.
    logic signed [DELTA_W-1:0] gnt_delta;

    always_comb begin
      gnt_delta = '0;
      if (grant_here) begin
        gnt_delta += DELTA_W'(i_grant_event.length);
      end
      if (rollback_here) begin
        gnt_delta -= DELTA_W'(i_rollback.length);
      end
      if (aborted_message) begin
        gnt_delta -= DELTA_W'(i_frame_done.length);
      end
    end

    // STATE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[conn]        <= CONN_CLOSED;
        generation_r[conn]   <= '0;
        close_r[conn]        <= 1'b0;
        close_reason_r[conn] <= CLOSE_ABORT;
      end else begin
        close_r[conn] <= live[conn] && closing;
        if (closing) begin
          close_reason_r[conn] <= reason;
        end
        if (open_command[conn]) begin
          state_r[conn]      <= CONN_ESTABLISHED;
          generation_r[conn] <= generation_r[conn] + 1'b1;
        end else if (abort_command[conn] || drained_here[conn]) begin
          state_r[conn] <= CONN_CLOSED;
        end else if (reset_here) begin
          state_r[conn] <= CONN_RESET;
        end else if (fail_here[conn]) begin
          state_r[conn] <= CONN_FAILED;
        end else if (drain_command[conn]) begin
          state_r[conn] <= CONN_DRAINING;
        end
      end
    end

    // FLAGS AND COUNTS
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[conn]   <= 1'b0;
        owed_r[conn]      <= 1'b0;
        fin_r[conn]       <= 1'b0;
        go_back_r[conn]   <= 1'b0;
        dup_count_r[conn] <= '0;
      end else begin
        if (open_command[conn] || closing) begin
          pending_r[conn]   <= 1'b0;
          owed_r[conn]      <= 1'b0;
          fin_r[conn]       <= 1'b0;
          go_back_r[conn]   <= 1'b0;
          dup_count_r[conn] <= '0;
        end else begin
          if (segment_applied && late_pending_r) begin
            pending_r[conn] <= 1'b1;
          end else if (clear_pending) begin
            pending_r[conn] <= 1'b0;
          end

          // An aborted frame never reached the peer, so an ACK it carried is still owed
          if (aborted_frame && (pending_r[conn] || (segment_applied && late_pending_r))) begin
            owed_r[conn] <= 1'b1;
          end else if (done_here && i_frame_done.good) begin
            owed_r[conn] <= 1'b0;
          end
          if (segment_applied && late_fin) begin
            fin_r[conn] <= 1'b1;
          end
          if (segment_applied && late_advance_r) begin
            dup_count_r[conn] <= '0;
          end else if (segment_applied && late_dup_r && dup_count_r[conn] != '1) begin
            dup_count_r[conn] <= dup_count_r[conn] + 1'b1;
          end
          if (go_back_here[conn]) begin
            go_back_r[conn] <= 1'b1;
          end else if (segment_applied && late_advance_r && recovered) begin
            go_back_r[conn] <= 1'b0;
          end
        end
      end
    end

    // RETRANSMISSION START AND CLOSE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        retransmit_start_r[conn]  <= 1'b0;
        retransmit_single_r[conn] <= 1'b0;
      end else begin
        retransmit_start_r[conn]  <= go_back_here[conn] || fast_here[conn];
        retransmit_single_r[conn] <= fast_here[conn];
      end
    end

    // SEQUENCE FIELDS
    always_ff @(posedge i_clk) begin
      if (open_command[conn]) begin
        snd_una_r[conn] <= i_command.snd_nxt;
        snd_gnt_r[conn] <= i_command.snd_nxt;
        snd_nxt_r[conn] <= i_command.snd_nxt;
        rcv_nxt_r[conn] <= i_command.rcv_nxt;
        snd_wnd_r[conn] <= SEQ_W'(i_command.snd_window) << i_command.snd_scale;
        snd_wl1_r[conn] <= i_command.rcv_nxt - 1'b1;
        snd_wl2_r[conn] <= i_command.snd_nxt;
        recover_r[conn] <= i_command.snd_nxt;
        scale_r[conn]   <= i_command.snd_scale;
      end else begin
        snd_gnt_r[conn] <= snd_gnt_r[conn] + SEQ_W'(gnt_delta);
        if (good_message[conn]) begin
          snd_nxt_r[conn] <= done_nxt;
        end
        if (go_back_here[conn]) begin
          recover_r[conn] <= snd_nxt_r[conn];
        end
        if (segment_applied && late_advance_r) begin
          snd_una_r[conn] <= late_ack_number_r;
        end
        if (segment_applied && late_window_r) begin
          snd_wnd_r[conn] <= late_window_scaled_r;
          snd_wl1_r[conn] <= late_seq_r;
          snd_wl2_r[conn] <= late_ack_number_r;
        end
        if (segment_applied && (late_deliver_r || late_fin)) begin
          rcv_nxt_r[conn] <= late_rcv;
        end
      end
    end

    always_comb begin
      o_conn_view[conn].state         = state_r[conn];
      o_conn_view[conn].generation    = generation_r[conn];
      o_conn_view[conn].snd_una       = snd_una_r[conn];
      o_conn_view[conn].snd_gnt       = snd_gnt_r[conn];
      o_conn_view[conn].snd_nxt       = snd_nxt_r[conn];
      o_conn_view[conn].rcv_nxt       = rcv_nxt_r[conn];
      o_conn_view[conn].snd_wnd       = snd_wnd_r[conn];
      o_conn_view[conn].pending_ack   = pending_r[conn];
      o_conn_view[conn].ack_owed      = owed_r[conn];
      o_conn_view[conn].fin_received  = fin_r[conn];
      o_conn_view[conn].go_back       = go_back_r[conn];
      o_conn_view[conn].probe         = probe[conn];
      o_conn_view[conn].probe_wanted  = probe_wanted_r[conn];
      o_conn_view[conn].dup_count     = dup_count_r[conn];
      o_conn_view[conn].retries       = retries[conn];
      o_conn_view[conn].backoff       = backoff[conn];
      o_conn_view[conn].timer_running = running[conn];
      o_conn_view[conn].timer_ticks   = ticks[conn];
      o_conn_view[conn].recover       = recover_r[conn];
    end

    assign o_close_reason[conn] = close_reason_r[conn];

    // ASSERTIONS
`ifndef SYNTHESIS
    logic [SEQ_W-1:0] sent_span;
    logic [SEQ_W-1:0] granted_span;

    assign sent_span = snd_nxt_r[conn] - snd_una_r[conn];
    assign granted_span = snd_gnt_r[conn] - snd_una_r[conn];

    // Granted bytes not yet acknowledged all sit in the send buffer. The table has no
    // SEND_BUFFER parameter, so the largest send buffer bounds them.
    sequence_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live[conn] |-> sent_span <= granted_span && granted_span <= SEQ_W'(MAX_SEND_BUFFER));

    open_only_when_not_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_command[conn] |-> !live[conn]);

    drain_only_when_established :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain_command[conn] |-> state_r[conn] == CONN_ESTABLISHED);

    abort_only_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_command[conn] |-> live[conn]);

    grant_only_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_grant_event_valid && i_grant_event.kind != FRAME_HOST
        && i_grant_event.conn == CONN_W'(conn) |-> live[conn]);

    // Values of the previous cycle, kept in flops so every tool samples them alike
    logic live_before;
    conn_state_e state_before;
    logic [GENERATION_W-1:0] generation_before;
    logic open_before;
    logic drain_before;

    // Reset with the table, so the first cycle after a reset compares against its reset state
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_before       <= 1'b0;
        state_before      <= CONN_CLOSED;
        generation_before <= '0;
        open_before       <= 1'b0;
        drain_before      <= 1'b0;
      end else begin
        live_before       <= live[conn];
        state_before      <= state_r[conn];
        generation_before <= generation_r[conn];
        open_before       <= open_command[conn];
        drain_before      <= drain_command[conn];
      end
    end

    // A closed, reset or failed connection only opens; a live one only drains or closes
    opened_only_by_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !live_before && state_r[conn] != state_before
        |-> open_before && state_r[conn] == CONN_ESTABLISHED);

    drained_only_by_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[conn] == CONN_DRAINING && state_before != CONN_DRAINING
        |-> drain_before && state_before == CONN_ESTABLISHED);

    live_never_reopened :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_before && live[conn] |-> generation_r[conn] == generation_before);

    close_pulse_with_state_change :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_close[conn] |-> live_before && !live[conn]);

    state_change_with_close_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_before && !live[conn] |-> o_close[conn]);

    // A segment applied in the close cycle or later would change the closed connection
    no_segment_applied_at_close :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !live[conn] || abort_command[conn] || fail_here[conn] || drained_here[conn]
        |-> !late_applied_select[conn]);

    logic [SEQ_W-1:0] rcv_before;
    logic [SEQ_W-1:0] una_before;
    logic [SEQ_W-1:0] wnd_before;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rcv_before <= '0;
        una_before <= '0;
        wnd_before <= '0;
      end else begin
        rcv_before <= rcv_nxt_r[conn];
        una_before <= snd_una_r[conn];
        wnd_before <= snd_wnd_r[conn];
      end
    end

    receive_fields_kept_at_close :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_close[conn] |-> rcv_nxt_r[conn] == rcv_before && snd_una_r[conn] == una_before
        && snd_wnd_r[conn] == wnd_before && !pending_r[conn]);

    // The close of this cycle given out is exact wherever no ABORT or RST closes the connection
    tick_close_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live[conn] && !abort_command[conn] && !o_reset_select[conn]
        |-> o_tick_close[conn] == (fail_here[conn] || drained_here[conn]));

    last_command_drain_of_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live[conn] && last_drain[conn] |-> state_r[conn] == CONN_DRAINING || drain_command[conn]);

    tick_close_covers_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fail_here[conn] || drained_here[conn] |-> o_tick_close[conn]);

    ack_owed_with_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[conn] |-> pending_r[conn]);

    retransmit_only_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_retransmit_start[conn] |-> live[conn]);

    single_only_with_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_retransmit_single[conn] |-> o_retransmit_start[conn]);

    go_back_only_with_data_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_retransmit_start[conn] && !o_retransmit_single[conn] |-> go_back_r[conn]
        && recover_r[conn] != snd_una_r[conn]);

    // Drain end
    logic tick_before;
    logic draining_before;
    logic empty_before;
    logic pending_before;
    logic quiet_before;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tick_before     <= 1'b0;
        draining_before <= 1'b0;
        empty_before    <= 1'b0;
        pending_before  <= 1'b0;
        quiet_before    <= 1'b0;
      end else begin
        tick_before     <= i_time[TICK_W-1:0] == TICK_W'(conn);
        draining_before <= state_r[conn] == CONN_DRAINING;
        empty_before    <= i_txbuf_empty[conn];
        pending_before  <= pending_r[conn];
        quiet_before    <= !late_here[conn] && !command_select[conn];
      end
    end

    drained_only_empty_without_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_close[conn] && o_close_reason[conn] == CLOSE_DRAINED
        |-> tick_before && empty_before && !pending_before);

    drain_ends_at_first_quiet_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tick_before && draining_before && empty_before && !pending_before && quiet_before
        |-> o_close[conn] && o_close_reason[conn] == CLOSE_DRAINED);
`endif
  end

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r.delivered       <= late_applied && late_deliver_r;
      events_r.trimmed         <= late_applied && late_trimmed_r;
      events_r.out_of_order    <= late_applied && late_out_of_order_r;
      events_r.old_segment     <= late_applied && late_old_r;
      events_r.acked           <= late_applied && late_advance_r;
      events_r.dup_ack         <= late_applied && late_dup_r;
      events_r.fast_retransmit <= fast_here != '0;
      events_r.timeout         <= timeout_here != '0;
      events_r.peer_reset      <= late_applied && late_reset_r;
      events_r.challenge       <= late_applied && late_challenge_r;
      events_r.fin             <= late_applied && late_fin;
      events_r.drained         <= drained_here != '0;
      events_r.failed          <= fail_here != '0;
    end
  end

  assign o_retransmit_start  = retransmit_start_r;
  assign o_retransmit_single = retransmit_single_r;
  assign o_close             = close_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  decision_per_stored_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_summary_valid && i_summary.stored |=> o_decision_valid);

  decision_only_for_stored_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decision_valid |-> $past(
      i_summary_valid && i_summary.stored
  ));

  summary_every_other_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_summary_valid |=> !i_summary_valid);

  connections_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_summary_valid || 32'(i_summary.conn) < CONNECTIONS)
      && (!i_command_valid || 32'(i_command.conn) < CONNECTIONS)
      && (!i_grant_event_valid || i_grant_event.kind == FRAME_HOST
          || 32'(i_grant_event.conn) < CONNECTIONS)
      && (!i_rollback_valid || 32'(i_rollback.conn) < CONNECTIONS));

  one_tick_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(events_r.drained && events_r.failed));

  // Delivery, the table writes and RX_DELIVERED of a segment all come from its second cycle
  delivery_only_when_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision_valid && o_decision.deliver
      |-> late_applied_select == CONNECTIONS'(1) << CONN_BITS'(o_decision.conn) && late_deliver_r);

  logic delivered_before;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_before <= 1'b0;
    end else begin
      delivered_before <= o_decision_valid && o_decision.deliver;
    end
  end

  delivered_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events_r.delivered == delivered_before);
`endif

  // Fields that only the other units use
  logic unused_inputs;
  assign unused_inputs = ^{
    i_frame_done.late,
    i_frame_done.spec,
    i_frame_done.vidx,
    i_frame_done.desc,
    i_time[TIME_W-1:TICK_W]
  };

  logic unused_setup;
  logic unused_head;

  always_comb begin
    unused_setup = 1'b0;
    unused_head  = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      unused_setup ^= ^{
        i_conn_setup[conn].remote_mac,
        i_conn_setup[conn].remote_ip,
        i_conn_setup[conn].local_port,
        i_conn_setup[conn].remote_port
      };
      unused_head ^= ^{
        i_head[conn].due,
        i_head[conn].spec,
        i_head[conn].vidx,
        i_head[conn].desc,
        i_head[conn].word_offset,
        i_head[conn].sum,
        i_head[conn].generation
      };
    end
  end

endmodule
