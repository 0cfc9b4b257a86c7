// Transmit scheduler: frame eligibility per connection, arbitration and the grant register.
module prg_oe_sched
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // HEADS AND CONNECTION STATE
    input  msg_head_t      i_head             [CONNECTIONS],
    input  verdict_state_e i_verdict_state    [   VERDICTS],
    input  conn_view_t     i_conn_view        [CONNECTIONS],
    input  logic           i_end_valid,
    input  msg_end_t       i_end,
    input  logic           i_host_pending,
    // GRANT
    output logic           o_grant_valid,
    output grant_t         o_grant,
    input  logic           i_grant_ready,
    output logic           o_grant_event_valid,
    output grant_event_t   o_grant_event,
    // HEAD DISCARD AND ROLLBACK
    output logic           o_discard_valid,
    output discard_t       o_discard,
    output logic           o_rollback_valid,
    output rollback_t      o_rollback,
    // FRAME END
    input  logic           i_frame_done_valid,
    input  frame_done_t    i_frame_done,
    output sched_events_t  o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned FLIGHT_W = 3;  // frames of one connection between grant and frame end
  localparam int unsigned ROOM_LOW_W = LENGTH_W - 1;  // a room of 2^ROOM_LOW_W holds any message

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

  function automatic logic [CONN_BITS-1:0] onehot_index(input conn_mask_t onehot);
    logic [CONN_BITS-1:0] index;
    index = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      index |= onehot[conn] ? CONN_BITS'(conn) : '0;
    end
    return index;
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
  conn_mask_t                   message_request;
  conn_mask_t                   ack_request;
  conn_mask_t                   discard_request;
  conn_mask_t                   head_dropped;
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
  conn_mask_t grant_pick;
  conn_mask_t conn_load;

  assign can_load = !grant_valid_r || i_grant_ready;
  assign host_request = i_host_pending && !(grant_valid_r && grant_r.kind == FRAME_HOST);
  assign conn_any = (message_request | ack_request) != '0;
  assign pick_host = host_request && (!conn_any || host_turn_r);
  assign load = can_load && (pick_host || conn_any);
  assign load_conn = can_load && !pick_host && conn_any;
  assign grant_pick = round_robin(message_request | ack_request, grant_above_r);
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
    end
  end

  assign o_events = events_r;

  // CONNECTIONS
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic                          spec_wait_r;  // speculative frame granted, not yet ended
    logic       [DESC_INDEX_W-1:0] spec_desc_r;
    logic                          part_wait_r;  // frame granted before its message end event
    logic                          aborted_r;  // the head message had a frame aborted, not dropped
    logic       [DESC_INDEX_W-1:0] aborted_desc_r;
    logic       [    LENGTH_W-1:0] wait_length_r;
    logic                          settle_r;
    logic       [    FLIGHT_W-1:0] flight_r;
    logic                          room_large_r;
    logic       [  ROOM_LOW_W-1:0] room_low_r;

    msg_head_t                     head;
    conn_view_t                    view;

    assign head = i_head[conn];
    assign view = i_conn_view[conn];

    // Events of this connection
    logic end_here;
    logic abort_here;
    logic done_here;
    logic granted_now;
    logic discarded_now;
    logic gnt_changed_now;

    assign end_here = i_end_valid && i_end.conn == CONN_W'(conn);
    assign done_here = i_frame_done_valid && i_frame_done.conn == CONN_W'(conn)
        && i_frame_done.kind != FRAME_HOST;
    assign abort_here = done_message && i_frame_done.conn == CONN_W'(conn)
        && !i_frame_done.good && !i_frame_done.dropped;
    assign granted_now = event_valid_r && event_r.kind == FRAME_MESSAGE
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

    assign end_of_head = end_here && head.valid && !head.complete;
    assign complete = head.complete || end_of_head;
    assign dropped = head.dropped || (end_of_head && !i_end.ok);
    assign cancelled = head.spec && |((VERDICTS'(1) << head.vidx) & cancel_vector);
    assign passed = i_verdict_state[head.vidx] == VERDICT_PASS;

    // The send buffer updates the head at the end of the cycle in which it sees a take, a
    // discard or a returned message, so the head shown in that cycle is not acted on.
    assign head_stale = granted_now || discarded_now || abort_here;

    // ELIGIBILITY
    // A change of snd_gnt reaches the view one cycle after its event and the room register
    // one cycle later, so the connection waits for both.
    logic busy;
    logic fits;
    logic established;
    logic retry_held;

    assign established = view.state == CONN_ESTABLISHED;
    assign busy = spec_wait_r || part_wait_r || gnt_changed_now || settle_r;
    assign fits = room_large_r || {1'b0, room_low_r} >= head.length;

    // A message whose frame was aborted for a late verdict is sent again only after a pass,
    // because another speculative frame would most likely be late as well.
    assign retry_held = aborted_r && head.desc == aborted_desc_r && head.spec && !passed;

    assign message_request[conn] = established && !busy && head.valid && head.due && !cancelled
        && !dropped && fits && !retry_held;

    // A pure ACK waits until no frame of the connection is in flight. Every such frame carries
    // an acknowledgement, and a second ACK of the same number would count at the peer as a
    // duplicate ACK.
    assign ack_request[conn] = established && !busy && view.pending_ack && flight_r == '0
        && !message_request[conn];
    assign discard_request[conn] = head.valid && !head_stale && complete && (cancelled || dropped);
    assign head_dropped[conn] = dropped;

    // GRANT CANDIDATE
    grant_t message_grant;

    always_comb begin
      message_grant      = '0;
      message_grant.conn = CONN_W'(conn);
      message_grant.seq  = view.snd_gnt;
      message_grant.ack  = view.rcv_nxt;
      if (message_request[conn]) begin
        message_grant.kind        = FRAME_MESSAGE;
        message_grant.length      = head.length;
        message_grant.spec        = head.spec;
        message_grant.vidx        = head.vidx;
        message_grant.desc        = head.desc;
        message_grant.word_offset = head.word_offset;
        message_grant.complete    = complete;
        message_grant.sum         = head.complete ? head.sum : i_end.sum;
        message_grant.generation  = head.generation;
      end else begin
        message_grant.kind       = FRAME_ACK;
        message_grant.complete   = 1'b1;
        message_grant.generation = view.generation;
      end
    end

    assign candidate[conn] = grant_bits_t'(message_grant);

    always_comb begin
      discard_candidate[conn]         = '0;
      discard_candidate[conn].conn    = CONN_W'(conn);
      discard_candidate[conn].spec    = head.spec;
      discard_candidate[conn].vidx    = head.vidx;
      discard_candidate[conn].dropped = dropped;
    end

    // UNRESOLVED FRAME
    logic message_load;

    assign message_load = conn_load[conn] && message_request[conn];
    assign rollback_request[conn] = end_here && part_wait_r && !i_end.ok;
    assign wait_length[conn] = wait_length_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spec_wait_r <= 1'b0;
        part_wait_r <= 1'b0;
        settle_r    <= 1'b0;
        aborted_r   <= 1'b0;
        flight_r    <= '0;
      end else begin
        if (message_load) begin
          spec_wait_r <= head.spec && !passed;
        end else if (done_message && i_frame_done.conn == CONN_W'(conn)
                     && i_frame_done.desc == spec_desc_r) begin
          spec_wait_r <= 1'b0;
        end
        if (message_load) begin
          part_wait_r <= !complete;
        end else if (end_here) begin
          part_wait_r <= 1'b0;
        end
        settle_r <= gnt_changed_now || abort_here;
        if (abort_here) begin
          aborted_r <= 1'b1;
        end else if (message_load || discarded_now) begin
          aborted_r <= 1'b0;
        end
        flight_r <= flight_r + FLIGHT_W'(conn_load[conn]) - FLIGHT_W'(done_here);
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

    // WINDOW ROOM
    // snd_una + snd_wnd - snd_gnt, registered from the view so that the window check in the
    // arbitration cycle is one small compare. A window shrunk below the granted bytes gives
    // a negative room.
    logic [SEQ_W-1:0] room;

    assign room = view.snd_una + view.snd_wnd - view.snd_gnt;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        room_large_r <= 1'b0;
        room_low_r   <= '0;
      end else begin
        room_large_r <= !room[SEQ_W-1] && room[SEQ_W-2:ROOM_LOW_W] != '0;
        room_low_r   <= room[SEQ_W-1] ? '0 : room[ROOM_LOW_W-1:0];
      end
    end

    // The sent pointer is the connection table's own
    logic unused_view;
    assign unused_view = ^view.snd_nxt;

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
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Sequence numbers of the granted frames in frame order, so that every good message frame
  // can be checked to start at snd_nxt when it ends
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  logic [SEQ_W-1:0] track_seq_r[TRACK_DEPTH];
  logic [TRACK_W-1:0] track_write_r;
  logic [TRACK_W-1:0] track_read_r;
  logic [TRACK_W:0] track_count_r;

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

  frame_end_of_a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_done_valid |-> track_count_r != '0);

  good_frame_starts_at_snd_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_message && i_frame_done.good
      |-> track_seq_r[track_read_r] == i_conn_view[CONN_BITS'(i_frame_done.conn)].snd_nxt);

  grant_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid_r && !i_grant_ready |=> grant_valid_r && $stable(
      grant_r
  ));

  grant_event_with_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid_r |-> grant_valid_r && event_r.conn == grant_r.conn
      && event_r.kind == grant_r.kind && event_r.length == grant_r.length);

  one_kind_per_connection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (message_request & ack_request) == '0 && (message_request & discard_request) == '0);

  host_grant_only_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_host |-> i_host_pending);

  good_speculative_frame_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_message && i_frame_done.spec && i_frame_done.good
      |-> i_verdict_state[i_frame_done.vidx] == VERDICT_PASS);

  rollback_of_granted_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rollback_valid_r |-> rollback_r.length != '0);

  connections_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_end_valid || 32'(i_end.conn) < CONNECTIONS)
      && (!i_frame_done_valid || i_frame_done.kind == FRAME_HOST
          || 32'(i_frame_done.conn) < CONNECTIONS));
`endif

  // Fields that only the other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_frame_done.length, i_frame_done.ack, i_frame_done.generation};

endmodule
