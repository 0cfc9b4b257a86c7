// Transmit scheduler: frame eligibility per connection, arbitration and the grant register.
module prg_oe_sched
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // HEADS AND CONNECTION STATE
    input  msg_head_t                        i_head             [CONNECTIONS],
    input  retx_head_t                       i_retx_head        [CONNECTIONS],
    input  logic           [CONNECTIONS-1:0] i_resend_owed,
    input  verdict_state_e                   i_verdict_state    [   VERDICTS],
    input  conn_view_t                       i_conn_view        [CONNECTIONS],
    input  logic           [CONNECTIONS-1:0] i_close,
    input  logic           [CONNECTIONS-1:0] i_close_now,
    input  logic                             i_end_valid,
    input  msg_end_t                         i_end,
    input  logic                             i_host_pending,
    // GRANT
    output logic                             o_grant_valid,
    output grant_t                           o_grant,
    input  logic                             i_grant_ready,
    output logic                             o_grant_event_valid,
    output grant_event_t                     o_grant_event,
    // HEAD DISCARD AND ROLLBACK
    output logic                             o_discard_valid,
    output discard_t                         o_discard,
    output logic                             o_rollback_valid,
    output rollback_t                        o_rollback,
    // FRAME END
    input  logic                             i_frame_done_valid,
    input  frame_done_t                      i_frame_done,
    output sched_events_t                    o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned FLIGHT_W = 3;  // frames of one connection between grant and frame end
  localparam int unsigned ROOM_LOW_W = LENGTH_W - 1;  // a room of 2^ROOM_LOW_W holds any message
  localparam int unsigned RETX_STALE_CYCLES = 2;  // after the grant event, before the head is new

  typedef logic [CONNECTIONS-1:0] conn_mask_t;
  typedef logic [$bits(grant_t)-1:0] grant_bits_t;

  // HELPERS
  function automatic conn_mask_t lowest_request(input conn_mask_t request);
    return request & (~request + 1'b1);
  endfunction

  // Requests at or above the pointer go first, then the lowest one from the bottom.
  function automatic conn_mask_t round_robin(input conn_mask_t request, input conn_mask_t above);
    conn_mask_t masked;
    masked = request & above;
    return (masked != '0) ? lowest_request(masked) : lowest_request(request);
  endfunction

  // Connections above the one just served
  function automatic conn_mask_t above_of(input conn_mask_t served);
    return ~((served << 1) - 1'b1);
  endfunction

  // SHARED STATE
  logic                         grant_valid_r;
  grant_t                       grant_r;
  logic                         event_valid_r;
  grant_event_t                 event_r;
  logic                         discard_valid_r;
  discard_t                     discard_r;
  logic                         rollback_valid_r;
  rollback_t                    rollback_r;
  sched_events_t                events_r;
  conn_mask_t                   grant_above_r;
  conn_mask_t                   discard_above_r;
  logic                         host_turn_r;  // a host frame goes next if one waits

  // Per-connection requests and grant candidates
  conn_mask_t                   live;
  conn_mask_t                   sendable;
  conn_mask_t                   retx_request;
  conn_mask_t                   message_request;
  conn_mask_t                   probe_request;
  conn_mask_t                   ack_request;
  conn_mask_t                   owed_request;
  conn_mask_t                   any_request;
  conn_mask_t                   discard_request;
  conn_mask_t                   head_dropped;
  conn_mask_t                   head_late;
  grant_bits_t                  candidate                                           [CONNECTIONS];
  discard_t                     discard_candidate                                   [CONNECTIONS];
  conn_mask_t                   rollback_request;
  logic          [LENGTH_W-1:0] wait_length                                         [CONNECTIONS];

  // VERDICTS
  logic          [VERDICTS-1:0] cancel_vector;

  always_comb begin
    for (int index = 0; index < VERDICTS; index++) begin
      cancel_vector[index] = i_verdict_state[index] == VERDICT_CANCEL;
    end
  end

  // ARBITRATION
  // The grant register loads when it is empty or being taken. Host frames and connection
  // frames take turns while both wait, and connections are served round robin.
  logic       can_load;
  logic       host_request;
  logic       conn_any;
  logic       pick_host;
  logic       load;
  logic       load_conn;
  conn_mask_t conn_request;
  conn_mask_t grant_pick;
  conn_mask_t conn_load;

  assign conn_request = any_request;
  assign can_load = !grant_valid_r || i_grant_ready;
  assign host_request = i_host_pending && !(grant_valid_r && grant_r.kind == FRAME_HOST);
  assign conn_any = conn_request != '0;
  assign pick_host = host_request && (!conn_any || host_turn_r);
  assign load = can_load && (pick_host || conn_any);
  assign load_conn = can_load && !pick_host && conn_any;
  assign grant_pick = round_robin(conn_request, grant_above_r);
  assign conn_load = load_conn ? grant_pick : '0;

  grant_t capture;

  always_comb begin
    grant_bits_t bits;
    bits = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      bits |= grant_pick[conn] ? candidate[conn] : '0;
    end
    capture = grant_t'(bits);
    if (pick_host) begin
      capture          = '0;
      capture.kind     = FRAME_HOST;
      capture.complete = 1'b1;
    end
  end

  // A close of the held grant's connection marks it, so the frame builder ends it aborted
  logic grant_closed;

  assign grant_closed = grant_valid_r && grant_r.kind != FRAME_HOST
      && (i_close & (CONNECTIONS'(1) << grant_r.conn[CONN_BITS-1:0])) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      event_valid_r <= 1'b0;
      grant_above_r <= '1;
      host_turn_r   <= 1'b0;
    end else begin
      if (load) begin
        grant_valid_r <= 1'b1;
      end else if (i_grant_ready) begin
        grant_valid_r <= 1'b0;
      end
      event_valid_r <= load;
      if (load_conn) begin
        grant_above_r <= above_of(grant_pick);
      end
      if (load) begin
        host_turn_r <= !pick_host;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      grant_r        <= capture;
      event_r.kind   <= capture.kind;
      event_r.conn   <= capture.conn;
      event_r.length <= capture.length;
    end else if (grant_closed) begin
      grant_r.killed <= 1'b1;
    end
  end

  assign o_grant_valid       = grant_valid_r;
  assign o_grant             = grant_r;
  assign o_grant_event_valid = event_valid_r;
  assign o_grant_event       = event_r;

  // HEAD DISCARD
  // One cancelled or dropped head per cycle, round robin, independent of the grant register.
  conn_mask_t discard_pick;
  logic       discard_any;
  discard_t   discard_capture;
  logic       discard_dropped;

  assign discard_any  = discard_request != '0;
  assign discard_pick = round_robin(discard_request, discard_above_r);

  always_comb begin
    logic [$bits(discard_t)-1:0] bits;
    bits = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      bits |= discard_pick[conn] ? discard_candidate[conn] : '0;
    end
    discard_capture = discard_t'(bits);
    discard_dropped = (discard_pick & head_dropped) != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_valid_r <= 1'b0;
      discard_above_r <= '1;
    end else begin
      discard_valid_r <= discard_any;
      if (discard_any) begin
        discard_above_r <= above_of(discard_pick);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (discard_any) begin
      discard_r <= discard_capture;
    end
  end

  assign o_discard_valid = discard_valid_r;
  assign o_discard       = discard_r;

  // ROLLBACK
  // A message granted before its end that then ends dropped gives back its sequence space.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rollback_valid_r <= 1'b0;
    end else begin
      rollback_valid_r <= rollback_request != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rollback_request != '0) begin
      rollback_r.conn   <= i_end.conn;
      rollback_r.length <= wait_length[CONN_BITS'(i_end.conn)];
    end
  end

  assign o_rollback_valid = rollback_valid_r;
  assign o_rollback       = rollback_r;

  // LATE VERDICTS
  logic done_message;
  logic late_now;

  assign done_message = i_frame_done_valid && i_frame_done.kind == FRAME_MESSAGE;
  assign late_now = done_message && i_frame_done.late;

  // EVENT COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r.cancelled    <= discard_any && !discard_dropped;
      events_r.dropped_head <= discard_any && discard_dropped;
      events_r.late_verdict <= late_now;
      events_r.late_pass    <= (conn_load & message_request & head_late) != '0;
      events_r.late_cancel  <= discard_any && !discard_dropped && discard_capture.late;
    end
  end

  assign o_events = events_r;

  // CONNECTIONS
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic spec_wait_r;  // speculative frame granted, not yet ended
    logic [DESC_INDEX_W-1:0] spec_desc_r;
    logic part_wait_r;  // frame granted before its message end event
    logic aborted_r;  // the head message had a frame aborted, not dropped
    logic aborted_late_r;  // that abort was for a late verdict
    logic [DESC_INDEX_W-1:0] aborted_desc_r;
    logic [LENGTH_W-1:0] wait_length_r;
    logic settle_r;
    logic [FLIGHT_W-1:0] flight_r;
    logic room_large_r;
    logic [ROOM_LOW_W-1:0] room_low_r;
    logic [GENERATION_W-1:0] generation_r;
    logic [RETX_STALE_CYCLES-1:0] retx_taken_r;
    logic [SEQ_W-1:0] probe_seq_r;

    msg_head_t head;
    retx_head_t retx;
    conn_view_t view;

    assign head = i_head[conn];
    assign retx = i_retx_head[conn];
    assign view = i_conn_view[conn];

    // CONNECTION STATE
    // An OPEN shows as a new generation in the view. A close or an OPEN clears every
    // record of the previous generation.
    logic opened;
    logic restart;

    assign live[conn] = view.state == CONN_ESTABLISHED || view.state == CONN_DRAINING;

    // The view shows a close one cycle after it takes effect, and a frame granted in that
    // cycle would follow the close, so the close of this cycle is masked here from flops.
    assign sendable[conn] = live[conn] && !i_close_now[conn];
    assign opened = view.generation != generation_r;
    assign restart = i_close[conn] || opened;

    // Events of this connection
    logic end_here;
    logic done_here;
    logic done_current;
    logic abort_here;
    logic granted_now;
    logic retx_taken_now;
    logic probe_taken_now;
    logic discarded_now;
    logic gnt_changed_now;

    assign end_here = i_end_valid && i_end.conn == CONN_W'(conn);
    assign done_here = i_frame_done_valid && i_frame_done.conn == CONN_W'(conn)
        && i_frame_done.kind != FRAME_HOST;
    assign done_current = done_here && live[conn] && i_frame_done.generation == view.generation
        && !i_frame_done.stale;
    assign abort_here = done_current && i_frame_done.kind == FRAME_MESSAGE && !i_frame_done.good
        && !i_frame_done.dropped;
    assign granted_now = event_valid_r && event_r.kind == FRAME_MESSAGE
        && event_r.conn == CONN_W'(conn);
    assign retx_taken_now = event_valid_r && event_r.kind == FRAME_RETRANSMIT
        && event_r.conn == CONN_W'(conn);
    assign probe_taken_now = event_valid_r && event_r.kind == FRAME_PROBE
        && event_r.conn == CONN_W'(conn);
    assign discarded_now = discard_valid_r && discard_r.conn == CONN_W'(conn);
    assign gnt_changed_now = granted_now || (rollback_valid_r && rollback_r.conn == CONN_W'(conn));

    // HEAD AS IT STANDS THIS CYCLE
    // The end event of the message in progress is merged in, so a message whose last beat
    // just arrived is granted complete or discarded at once.
    logic end_of_head;
    logic complete;
    logic dropped;
    logic cancelled;
    logic passed;
    logic head_stale;
    logic head_current;

    assign end_of_head = end_here && head.valid && !head.complete;
    assign complete = head.complete || end_of_head;
    assign dropped = head.dropped || (end_of_head && !i_end.ok);
    assign cancelled = head.spec && |((VERDICTS'(1) << head.vidx) & cancel_vector);
    assign passed = i_verdict_state[head.vidx] == VERDICT_PASS;
    assign head_current = head.generation == view.generation;

    // The send buffer updates the head at the end of the cycle in which it sees a take, a
    // discard or a returned message, so the head shown in that cycle is not acted on.
    assign head_stale = granted_now || discarded_now || abort_here;

    // ELIGIBILITY
    // A change of snd_gnt reaches the view one cycle after its event and the room register
    // one cycle later, so the connection waits for both.
    logic unresolved;
    logic busy;
    logic fits;
    logic retry_held;
    logic retx_stale;
    logic retx_first;
    logic probe_ready;

    assign unresolved = spec_wait_r || part_wait_r;
    assign busy = unresolved || gnt_changed_now || settle_r;
    assign fits = room_large_r || {1'b0, room_low_r} >= head.length;

    // The retransmission head is refreshed after a take through the descriptor RAM, so it is
    // ignored in the grant event cycle and the two after it. The send buffer flags the
    // resends still owed, from the start until none before the limit is left, and the
    // connection's other frames wait for them.
    assign retx_stale = retx_taken_now || retx_taken_r != '0;
    assign retx_request[conn] = sendable[conn] && !unresolved && !retx_stale && retx.valid
        && retx.generation == view.generation;
    assign retx_first = retx_request[conn] || i_resend_owed[conn];

    // A message whose frame was aborted for a late verdict is sent again only after a pass,
    // because another speculative frame would most likely be late as well.
    assign retry_held = aborted_r && head.desc == aborted_desc_r && head.spec && !passed;
    assign head_late[conn] = aborted_r && aborted_late_r && head.desc == aborted_desc_r;

    // A pure ACK waits until no frame of the connection is in flight. Every such frame carries
    // an acknowledgement, and a second ACK of the same number would count at the peer as a
    // duplicate ACK. An ACK owed after an aborted frame goes ahead of new messages and probes.
    logic ack_ready;

    assign ack_ready = sendable[conn] && !busy && !retx_first && view.pending_ack && flight_r == '0;
    assign owed_request[conn] = ack_ready && view.ack_owed;

    assign message_request[conn] = sendable[conn] && !opened && !busy && !retx_first && head.valid
        && head_current && head.due && !cancelled && !dropped && fits && !retry_held
        && !owed_request[conn];

    // The connection table clears its probe request at the grant event, and the view shows
    // it one cycle later. The registered sequence number trails an OPEN by one cycle.
    assign probe_ready = sendable[conn] && !opened && !busy && !retx_first && view.probe
        && !probe_taken_now && !owed_request[conn];
    assign probe_request[conn] = probe_ready && !message_request[conn];
    assign ack_request[conn] = ack_ready && !probe_ready && !message_request[conn];

    // The arbiter needs only whether the connection has a frame, so the late message request
    // goes through a single OR.
    assign any_request[conn] = message_request[conn] || retx_request[conn] || probe_ready
        || ack_ready;
    assign discard_request[conn] = live[conn] && head.valid && !head_stale && complete
        && (cancelled || dropped);
    assign head_dropped[conn] = dropped;

    // GRANT CANDIDATE
    // The message request settles last, so it picks between the message and the other kinds.
    grant_t message_grant;
    grant_t other_grant;

    always_comb begin
      message_grant             = '0;
      message_grant.kind        = FRAME_MESSAGE;
      message_grant.conn        = CONN_W'(conn);
      message_grant.length      = head.length;
      message_grant.spec        = head.spec;
      message_grant.vidx        = head.vidx;
      message_grant.desc        = head.desc;
      message_grant.word_offset = head.word_offset;
      message_grant.complete    = complete;
      message_grant.sum         = head.complete ? head.sum : i_end.sum;
      message_grant.seq         = view.snd_gnt;
      message_grant.ack         = view.rcv_nxt;
      message_grant.generation  = head.generation;

      other_grant               = '0;
      other_grant.conn          = CONN_W'(conn);
      other_grant.ack           = view.rcv_nxt;
      other_grant.complete      = 1'b1;
      other_grant.generation    = view.generation;
      if (retx_request[conn]) begin
        other_grant.kind        = FRAME_RETRANSMIT;
        other_grant.length      = retx.length;
        other_grant.desc        = retx.desc;
        other_grant.word_offset = retx.word_offset;
        other_grant.sum         = retx.sum;
        other_grant.seq         = retx.seq;
        other_grant.generation  = retx.generation;
      end else if (probe_ready) begin
        other_grant.kind = FRAME_PROBE;
        other_grant.seq  = probe_seq_r;
      end else begin
        other_grant.kind = FRAME_ACK;
        other_grant.seq  = view.snd_gnt;
      end
    end

    assign candidate[conn] = message_request[conn] ? grant_bits_t'(message_grant)
        : grant_bits_t'(other_grant);

    always_comb begin
      discard_candidate[conn]            = '0;
      discard_candidate[conn].conn       = CONN_W'(conn);
      discard_candidate[conn].spec       = head.spec;
      discard_candidate[conn].vidx       = head.vidx;
      discard_candidate[conn].dropped    = dropped;
      discard_candidate[conn].late       = head_late[conn];
      discard_candidate[conn].generation = head.generation;
    end

    // UNRESOLVED FRAME
    logic message_load;
    logic spec_done;

    assign message_load = conn_load[conn] && message_request[conn];
    assign spec_done = done_current && i_frame_done.kind == FRAME_MESSAGE
        && i_frame_done.desc == spec_desc_r;
    assign rollback_request[conn] = live[conn] && end_here && part_wait_r && !i_end.ok;
    assign wait_length[conn] = wait_length_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spec_wait_r    <= 1'b0;
        part_wait_r    <= 1'b0;
        settle_r       <= 1'b0;
        aborted_r      <= 1'b0;
        aborted_late_r <= 1'b0;
        flight_r       <= '0;
        generation_r   <= '0;
        retx_taken_r   <= '0;
      end else begin
        if (restart) begin
          spec_wait_r <= 1'b0;
        end else if (message_load) begin
          spec_wait_r <= head.spec && !passed;
        end else if (spec_done) begin
          spec_wait_r <= 1'b0;
        end
        if (restart) begin
          part_wait_r <= 1'b0;
        end else if (message_load) begin
          part_wait_r <= !complete;
        end else if (end_here) begin
          part_wait_r <= 1'b0;
        end
        settle_r <= !restart && (gnt_changed_now || abort_here);
        if (restart) begin
          aborted_r <= 1'b0;
        end else if (abort_here) begin
          aborted_r <= 1'b1;
        end else if (message_load || discarded_now) begin
          aborted_r <= 1'b0;
        end
        if (abort_here) begin
          aborted_late_r <= i_frame_done.late;
        end

        // Frames of an earlier generation still count until they end
        flight_r <= flight_r + FLIGHT_W'(conn_load[conn]) - FLIGHT_W'(done_here);
        generation_r <= view.generation;
        retx_taken_r <= {retx_taken_r[RETX_STALE_CYCLES-2:0], retx_taken_now};
      end
    end

    always_ff @(posedge i_clk) begin
      if (message_load) begin
        spec_desc_r   <= head.desc;
        wait_length_r <= head.length;
      end
      if (abort_here) begin
        aborted_desc_r <= i_frame_done.desc;
      end
    end

    // PROBE SEQUENCE NUMBER
    // Registered to keep the subtract off the arbitration path. snd_una cannot move while a
    // probe is requested, because nothing is outstanding then.
    always_ff @(posedge i_clk) begin
      probe_seq_r <= view.snd_una - 1'b1;
    end

    // WINDOW ROOM
    // snd_una + snd_wnd - snd_gnt, registered from the view so that the window check in the
    // arbitration cycle is one small compare. A window shrunk below the granted bytes gives
    // a negative room.
    logic [SEQ_W-1:0] room;

    assign room = view.snd_una + view.snd_wnd - view.snd_gnt;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || restart) begin
        room_large_r <= 1'b0;
        room_low_r   <= '0;
      end else begin
        room_large_r <= !room[SEQ_W-1] && room[SEQ_W-2:ROOM_LOW_W] != '0;
        room_low_r   <= room[SEQ_W-1] ? '0 : room[ROOM_LOW_W-1:0];
      end
    end

    // The other fields of the view belong to the registers and the connection table
    logic unused_view;
    assign unused_view = ^{
      view.snd_nxt,
      view.fin_received,
      view.go_back,
      view.probe_wanted,
      view.dup_count,
      view.retries,
      view.backoff,
      view.timer_running,
      view.timer_ticks,
      view.recover
    };

    // ASSERTIONS
`ifndef SYNTHESIS
    one_unresolved_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        conn_load[conn] |-> !spec_wait_r && !part_wait_r);

    flight_never_below_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_here |-> flight_r != '0 || conn_load[conn]);

    flight_never_wraps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        conn_load[conn] |-> flight_r != '1 || done_here);

    window_holds_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        message_load |-> room_large_r || 32'(room_low_r) >= 32'(head.length));

    any_request_matches_kinds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        any_request[conn] == (retx_request[conn] || message_request[conn] || probe_request[conn]
        || ack_request[conn]));

    one_kind_per_connection :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {retx_request[conn], message_request[conn], probe_request[conn], ack_request[conn]}
    ) && !(message_request[conn] && discard_request[conn]));

    grant_only_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        conn_load[conn] |-> live[conn] && !i_close[conn] && !i_close_now[conn]);

    owed_ack_before_new_frames :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owed_request[conn] |-> !message_request[conn] && !probe_request[conn] && ack_request[conn]);

    nothing_ahead_of_owed_resends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_resend_owed[conn] |-> !message_request[conn] && !probe_request[conn]
        && !ack_request[conn]);

    retransmission_head_refreshed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        conn_load[conn] && retx_request[conn] |-> !retx_taken_now && retx_taken_r == '0);

    // Checks one cycle after a close, an OPEN or a frame end of an earlier generation
    logic restart_r;
    logic old_done_r;
    logic spec_wait_before_r;
    logic aborted_expected_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        restart_r          <= 1'b0;
        old_done_r         <= 1'b0;
        spec_wait_before_r <= 1'b0;
        aborted_expected_r <= 1'b0;
      end else begin
        restart_r <= restart;
        old_done_r <= done_here && i_frame_done.generation != view.generation && !restart
            && !message_load;
        spec_wait_before_r <= spec_wait_r;
        aborted_expected_r <= aborted_r && !discarded_now;
      end
    end

    generation_state_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        restart_r |-> !spec_wait_r && !part_wait_r && !aborted_r && !room_large_r
        && room_low_r == '0);

    old_frame_end_ignored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        old_done_r |-> spec_wait_r == spec_wait_before_r && aborted_r == aborted_expected_r);

    no_rollback_when_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rollback_request[conn] |-> live[conn]);
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Sequence numbers of the granted frames in frame order, so that every good message frame
  // of a live connection can be checked to start at snd_nxt when it ends. Each entry also
  // records a close of its connection after the grant, which frees the verdict entry.
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  logic [SEQ_W-1:0] track_seq_r[TRACK_DEPTH];
  conn_mask_t track_select_r[TRACK_DEPTH];  // none for host frames
  logic [TRACK_DEPTH-1:0] track_closed_r;
  logic [TRACK_W-1:0] track_write_r;
  logic [TRACK_W-1:0] track_read_r;
  logic [TRACK_W:0] track_count_r;
  logic [GENERATION_W-1:0] done_generation;
  logic [SEQ_W-1:0] done_snd_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_write_r <= '0;
      track_read_r  <= '0;
      track_count_r <= '0;
    end else begin
      if (load) begin
        track_seq_r[track_write_r] <= capture.seq;
        track_write_r <= track_write_r + 1'b1;
      end
      if (i_frame_done_valid) begin
        track_read_r <= track_read_r + 1'b1;
      end
      track_count_r <= track_count_r + (TRACK_W + 1)'(load) - (TRACK_W + 1)'(i_frame_done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
      if (load && track_write_r == TRACK_W'(entry)) begin
        track_select_r[entry] <= capture.kind == FRAME_HOST ? '0
            : CONNECTIONS'(1) << capture.conn[CONN_BITS-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_closed_r <= '0;
    end else begin
      for (int entry = 0; entry < TRACK_DEPTH; entry++) begin
        if (load && track_write_r == TRACK_W'(entry)) begin
          track_closed_r[entry] <= 1'b0;
        end else if ((track_select_r[entry] & i_close) != '0) begin
          track_closed_r[entry] <= 1'b1;
        end
      end
    end
  end

  assign done_generation = i_conn_view[CONN_BITS'(i_frame_done.conn)].generation;
  assign done_snd_nxt = i_conn_view[CONN_BITS'(i_frame_done.conn)].snd_nxt;

  frame_end_of_a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_done_valid |-> track_count_r != '0);

  good_frame_starts_at_snd_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_message && i_frame_done.good && live[CONN_BITS'(i_frame_done.conn)]
      && i_frame_done.generation == done_generation
      |-> track_seq_r[track_read_r] == done_snd_nxt);

  grant_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid_r && !i_grant_ready |=> grant_valid_r && $stable(
      {grant_r.kind, grant_r.conn, grant_r.length, grant_r.seq, grant_r.ack, grant_r.sum}
  ) && $stable(
      {grant_r.spec, grant_r.vidx, grant_r.desc, grant_r.word_offset, grant_r.generation}
  ) && $stable(
      {grant_r.complete, grant_r.dropped}
  ) && (grant_r.killed || !$past(
      grant_r.killed
  )));

  killed_only_by_a_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid_r && !load |=> !grant_r.killed || $past(
      grant_r.killed || grant_closed
  ));

  host_grant_never_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid_r && grant_r.kind == FRAME_HOST |-> !grant_r.killed);

  capture_never_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !capture.killed);

  retransmission_complete_not_speculative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && capture.kind == FRAME_RETRANSMIT
      |-> capture.complete && !capture.spec && !capture.dropped && capture.length != '0);

  probe_one_below_snd_una :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && capture.kind == FRAME_PROBE
      |-> capture.seq + 1'b1 == i_conn_view[CONN_BITS'(capture.conn)].snd_una
      && capture.length == '0);

  grant_event_with_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid_r |-> grant_valid_r && event_r.conn == grant_r.conn
      && event_r.kind == grant_r.kind && event_r.length == grant_r.length);

  host_grant_only_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_host |-> i_host_pending);

  // A frame whose last beat was offered before a close of its connection can still end good,
  // after the close has freed its verdict entry. Such an end is stale and is not checked.
  good_speculative_frame_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_message && i_frame_done.spec && i_frame_done.good && !track_closed_r[track_read_r]
      |-> i_verdict_state[i_frame_done.vidx] == VERDICT_PASS);

  frame_end_after_close_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_done_valid && track_closed_r[track_read_r] |-> i_frame_done.stale);

  late_frame_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_done_valid && i_frame_done.late |-> !i_frame_done.good);

  rollback_of_granted_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rollback_valid_r |-> rollback_r.length != '0);

  late_events_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(events_r.late_cancel && !events_r.cancelled));

  connections_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_end_valid || 32'(i_end.conn) < CONNECTIONS)
      && (!i_frame_done_valid || i_frame_done.kind == FRAME_HOST
          || 32'(i_frame_done.conn) < CONNECTIONS));
`endif

  // Fields that only the other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_frame_done.length, i_frame_done.ack};

endmodule
