// Connection table: sequence fields, acknowledgement and window processing, receive decisions.
module prg_oe_conn
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // OPEN
    input  logic         i_open_valid,
    input  open_t        i_open,
    // TRANSMIT EVENTS
    input  logic         i_grant_event_valid,
    input  grant_event_t i_grant_event,
    input  logic         i_rollback_valid,
    input  rollback_t    i_rollback,
    input  logic         i_frame_done_valid,
    input  frame_done_t  i_frame_done,
    // SEGMENT SUMMARIES
    input  logic         i_summary_valid,
    input  seg_summary_t i_summary,
    // STATE AND RESULTS
    output conn_view_t   o_conn_view        [CONNECTIONS],
    output logic         o_release_valid,
    output ack_release_t o_release,
    output logic         o_decision_valid,
    output rx_decision_t o_decision,
    output conn_events_t o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned DELTA_W = LENGTH_W + 2;  // signed sum of one grant and two returns

  typedef logic signed [SEQ_W-1:0] seq_diff_t;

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
  logic        [     SCALE_W-1:0] scale_r     [CONNECTIONS];
  logic                           pending_r   [CONNECTIONS];

  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  logic advance;  // ACK of the segment in its second cycle advances snd_una
  logic window_update;

  // SEGMENT, FIRST CYCLE
  // The delivery decision needs rcv_nxt and snd_nxt only, so just those two are selected in
  // the summary cycle, through a one-hot AND-OR from the decoded connection. Every rule reads
  // the fields as they stood in the summary cycle.
  conn_mask_t segment_select;
  logic [SEQ_W-1:0] rcv;
  logic [SEQ_W-1:0] nxt;
  logic segment_established;

  assign segment_select = CONNECTIONS'(1) << CONN_BITS'(i_summary.conn);

  always_comb begin
    rcv = '0;
    nxt = '0;
    segment_established = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      rcv |= segment_select[conn] ? rcv_nxt_r[conn] : '0;
      nxt |= segment_select[conn] ? snd_nxt_r[conn] : '0;
      segment_established |= segment_select[conn] && state_r[conn] == CONN_ESTABLISHED;
    end
  end

  seq_diff_t ack_past_nxt;
  seq_diff_t seq_past_rcv;
  seq_diff_t end_past_rcv;
  logic [PAYLOAD_LENGTH_W-1:0] skip_bytes;

  always_comb begin
    ack_past_nxt = i_summary.ack - nxt;
    seq_past_rcv = i_summary.seq - rcv;
    end_past_rcv = i_summary.seq + SEQ_W'(i_summary.payload_length) - rcv;
    skip_bytes   = PAYLOAD_LENGTH_W'(rcv - i_summary.seq);
  end

  logic segment_good;
  logic has_ack;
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
  logic set_pending;

  assign segment_good = i_summary_valid && i_summary.checksum_ok && i_summary.fcs_ok
      && !i_summary.flags[TCP_SYN] && !i_summary.flags[TCP_RST] && segment_established;
  assign has_ack = i_summary.flags[TCP_ACK];
  assign ack_above = has_ack && ack_past_nxt > 0;

  assign data_step = segment_good && !ack_above;
  assign has_data = i_summary.payload_length != '0;
  assign room_drop = has_data && !i_summary.stored;
  assign in_order = i_summary.seq == rcv;
  assign starts_before = seq_past_rcv < 0;
  assign ends_after = end_past_rcv > 0;
  assign deliver = data_step && has_data && !room_drop && (in_order || (starts_before && ends_after));
  assign trimmed = deliver && !in_order;
  assign old_segment = data_step && has_data && !room_drop && starts_before && !ends_after;
  assign out_of_order = data_step && has_data && !room_drop && !in_order && !starts_before;
  assign set_pending = segment_good && (ack_above || has_data || !in_order);

  // DECISION AND DATA EVENTS
  logic decision_valid_r;
  rx_decision_t decision_r;
  conn_events_t events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_valid_r <= 1'b0;
      events_r         <= '0;
    end else begin
      decision_valid_r      <= i_summary_valid && i_summary.stored;
      events_r.delivered    <= deliver;
      events_r.trimmed      <= trimmed;
      events_r.out_of_order <= out_of_order;
      events_r.old_segment  <= old_segment;
      events_r.acked        <= advance;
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

  assign o_decision_valid = decision_valid_r;
  assign o_decision       = decision_r;
  assign o_events         = events_r;

  // SEGMENT, SECOND CYCLE
  // The ACK and window step and every table write of the segment happen in the next cycle,
  // from registered copies. A summary comes at most every other cycle, so the next one reads
  // the written fields, and no other event writes snd_una, snd_wnd, SND.WL1, SND.WL2 or
  // rcv_nxt.
  logic late_valid_r;  // good segment, effects this cycle
  conn_mask_t late_select_r;
  logic late_ack_r;  // ACK set and not above snd_nxt
  logic late_deliver_r;
  logic late_pending_r;
  logic [SEQ_W-1:0] late_seq_r;
  logic [SEQ_W-1:0] late_ack_number_r;
  logic [WINDOW_W-1:0] late_window_r;
  logic [PAYLOAD_LENGTH_W-1:0] late_length_r;
  logic [CONN_W-1:0] late_conn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
    end else begin
      late_valid_r <= segment_good;
    end
  end

  always_ff @(posedge i_clk) begin
    if (segment_good) begin
      late_select_r     <= segment_select;
      late_ack_r        <= has_ack && !ack_above;
      late_deliver_r    <= deliver;
      late_pending_r    <= set_pending;
      late_seq_r        <= i_summary.seq;
      late_ack_number_r <= i_summary.ack;
      late_window_r     <= i_summary.window;
      late_length_r     <= i_summary.payload_length;
      late_conn_r       <= i_summary.conn;
    end
  end

  logic [  SEQ_W-1:0] una;
  logic [  SEQ_W-1:0] wl1;
  logic [  SEQ_W-1:0] wl2;
  logic [SCALE_W-1:0] scale;

  always_comb begin
    una   = '0;
    wl1   = '0;
    wl2   = '0;
    scale = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      una |= late_select_r[conn] ? snd_una_r[conn] : '0;
      wl1 |= late_select_r[conn] ? snd_wl1_r[conn] : '0;
      wl2 |= late_select_r[conn] ? snd_wl2_r[conn] : '0;
      scale |= late_select_r[conn] ? scale_r[conn] : '0;
    end
  end

  seq_diff_t ack_past_una;
  seq_diff_t seq_past_wl1;
  seq_diff_t ack_past_wl2;
  logic [SEQ_W-1:0] segment_end;
  logic [SEQ_W-1:0] window_scaled;

  always_comb begin
    ack_past_una  = late_ack_number_r - una;
    seq_past_wl1  = late_seq_r - wl1;
    ack_past_wl2  = late_ack_number_r - wl2;
    segment_end   = late_seq_r + SEQ_W'(late_length_r);
    window_scaled = SEQ_W'(late_window_r) << scale;
  end

  // The window is also taken from every ACK that advances snd_una. With SND.WL1 and SND.WL2
  // alone, a retransmitted older segment that acknowledges new bytes would leave a stale
  // window, and a grant could pass the peer's right edge.
  assign advance = late_valid_r && late_ack_r && ack_past_una > 0;
  assign window_update = late_valid_r && late_ack_r && ack_past_una >= 0
      && (ack_past_una > 0 || seq_past_wl1 > 0 || (late_seq_r == wl1 && ack_past_wl2 >= 0));

  // RELEASE
  logic release_valid_r;
  ack_release_t release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      release_r.conn  <= late_conn_r;
      release_r.bytes <= ACKED_W'(ack_past_una);
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release       = release_r;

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
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic established;
    logic open_command;
    logic summary_here;
    logic grant_here;
    logic rollback_here;
    logic done_here;
    logic message_done;
    logic good_message;
    logic aborted_message;
    logic clear_pending;

    assign established = state_r[conn] == CONN_ESTABLISHED;
    assign open_command = i_open_valid && i_open.conn == CONN_W'(conn);
    assign summary_here = late_valid_r && late_select_r[conn];
    assign grant_here = i_grant_event_valid && i_grant_event.kind == FRAME_MESSAGE
        && i_grant_event.conn == CONN_W'(conn) && established;
    assign rollback_here = i_rollback_valid && i_rollback.conn == CONN_W'(conn) && established;
    assign done_here = i_frame_done_valid && i_frame_done.kind != FRAME_HOST
        && i_frame_done.conn == CONN_W'(conn) && i_frame_done.generation == generation_r[conn]
        && established;
    assign message_done = done_here && i_frame_done.kind == FRAME_MESSAGE;
    assign good_message = message_done && i_frame_done.good;
    assign aborted_message = message_done && !i_frame_done.good && !i_frame_done.dropped;
    assign clear_pending = done_here && i_frame_done.good && i_frame_done.ack == rcv_nxt_r[conn];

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

    // TABLE UPDATE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[conn]      <= CONN_CLOSED;
        generation_r[conn] <= '0;
        pending_r[conn]    <= 1'b0;
      end else if (open_command) begin
        state_r[conn]      <= CONN_ESTABLISHED;
        generation_r[conn] <= generation_r[conn] + 1'b1;
        pending_r[conn]    <= 1'b0;
      end else if (summary_here && late_pending_r) begin
        pending_r[conn] <= 1'b1;
      end else if (clear_pending) begin
        pending_r[conn] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (open_command) begin
        snd_una_r[conn] <= i_open.snd_nxt;
        snd_gnt_r[conn] <= i_open.snd_nxt;
        snd_nxt_r[conn] <= i_open.snd_nxt;
        rcv_nxt_r[conn] <= i_open.rcv_nxt;
        snd_wnd_r[conn] <= SEQ_W'(i_open.snd_window) << i_open.snd_scale;
        snd_wl1_r[conn] <= i_open.rcv_nxt - 1'b1;
        snd_wl2_r[conn] <= i_open.snd_nxt;
        scale_r[conn]   <= i_open.snd_scale;
      end else begin
        snd_gnt_r[conn] <= snd_gnt_r[conn] + SEQ_W'(gnt_delta);
        if (good_message) begin
          snd_nxt_r[conn] <= done_nxt;
        end
        if (summary_here && advance) begin
          snd_una_r[conn] <= late_ack_number_r;
        end
        if (summary_here && window_update) begin
          snd_wnd_r[conn] <= window_scaled;
          snd_wl1_r[conn] <= late_seq_r;
          snd_wl2_r[conn] <= late_ack_number_r;
        end
        if (summary_here && late_deliver_r) begin
          rcv_nxt_r[conn] <= segment_end;
        end
      end
    end

    always_comb begin
      o_conn_view[conn].state       = state_r[conn];
      o_conn_view[conn].generation  = generation_r[conn];
      o_conn_view[conn].snd_una     = snd_una_r[conn];
      o_conn_view[conn].snd_gnt     = snd_gnt_r[conn];
      o_conn_view[conn].snd_nxt     = snd_nxt_r[conn];
      o_conn_view[conn].rcv_nxt     = rcv_nxt_r[conn];
      o_conn_view[conn].snd_wnd     = snd_wnd_r[conn];
      o_conn_view[conn].pending_ack = pending_r[conn];
    end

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
        established |-> sent_span <= granted_span && granted_span <= SEQ_W'(MAX_SEND_BUFFER));

    open_only_when_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_command |-> !established);

    grant_only_when_established :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_grant_event_valid && i_grant_event.kind == FRAME_MESSAGE
        && i_grant_event.conn == CONN_W'(conn) |-> established);
`endif
  end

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
      && (!i_open_valid || 32'(i_open.conn) < CONNECTIONS)
      && (!i_grant_event_valid || i_grant_event.kind == FRAME_HOST
          || 32'(i_grant_event.conn) < CONNECTIONS)
      && (!i_rollback_valid || 32'(i_rollback.conn) < CONNECTIONS));
`endif

  // Fields that only the other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_frame_done.late, i_frame_done.spec, i_frame_done.vidx, i_frame_done.desc};

endmodule
