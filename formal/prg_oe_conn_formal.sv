// Formal harness of the connection table's send sequence fields for connection 0.
module prg_oe_conn_formal
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 4
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_command_valid,
    input  conn_command_t                   i_command,
    input  timer_config_t                   i_timer_config,
    input  logic          [     TIME_W-1:0] i_time,
    input  conn_setup_t                     i_conn_setup       [CONNECTIONS],
    input  logic          [CONNECTIONS-1:0] i_txbuf_empty,
    input  msg_head_t                       i_head             [CONNECTIONS],
    input  logic                            i_grant_event_valid,
    input  grant_event_t                    i_grant_event,
    input  logic                            i_rollback_valid,
    input  rollback_t                       i_rollback,
    input  logic                            i_frame_done_valid,
    input  frame_done_t                     i_frame_done,
    input  logic                            i_summary_valid,
    input  seg_summary_t                    i_summary,
    output logic                            o_live
);

  // Granted bytes not yet acknowledged sit in the send buffer
  localparam logic [SEQ_W-1:0] SPAN_LIMIT = SEQ_W'(MAX_SEND_BUFFER);

  // EVENTS OF CONNECTION 0
  conn_command_t command;
  grant_event_t  grant_event;
  rollback_t     rollback;
  frame_done_t   frame_done;
  seg_summary_t  summary;

  always_comb begin
    command          = i_command;
    command.conn     = '0;
    grant_event      = i_grant_event;
    grant_event.conn = '0;
    rollback         = i_rollback;
    rollback.conn    = '0;
    frame_done       = i_frame_done;
    frame_done.conn  = '0;
    summary          = i_summary;
    summary.conn     = '0;
  end

  // DUT
  conn_view_t                      view                     [CONNECTIONS];
  logic          [CONNECTIONS-1:0] unused_retransmit_start;
  logic          [CONNECTIONS-1:0] unused_retransmit_single;
  logic          [CONNECTIONS-1:0] unused_close;
  logic          [CONNECTIONS-1:0] unused_reset_select;
  logic          [CONNECTIONS-1:0] unused_tick_close;
  close_reason_e                   unused_close_reason      [CONNECTIONS];
  logic                            unused_release_valid;
  ack_release_t                    unused_release;
  logic                            unused_decision_valid;
  rx_decision_t                    unused_decision;
  conn_events_t                    unused_events;

  prg_oe_conn #(
      .CONNECTIONS(CONNECTIONS)
  ) u_conn (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_command_valid    (i_command_valid),
      .i_command          (command),
      .i_timer_config     (i_timer_config),
      .i_time             (i_time),
      .i_conn_setup       (i_conn_setup),
      .i_txbuf_empty      (i_txbuf_empty),
      .i_head             (i_head),
      .i_grant_event_valid(i_grant_event_valid),
      .i_grant_event      (grant_event),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback         (rollback),
      .i_frame_done_valid (i_frame_done_valid),
      .i_frame_done       (frame_done),
      .i_summary_valid    (i_summary_valid),
      .i_summary          (summary),
      .o_conn_view        (view),
      .o_retransmit_start (unused_retransmit_start),
      .o_retransmit_single(unused_retransmit_single),
      .o_close            (unused_close),
      .o_close_reason     (unused_close_reason),
      .o_reset_select     (unused_reset_select),
      .o_tick_close       (unused_tick_close),
      .o_release_valid    (unused_release_valid),
      .o_release          (unused_release),
      .o_decision_valid   (unused_decision_valid),
      .o_decision         (unused_decision),
      .o_events           (unused_events)
  );

  assign o_live = view[0].state == CONN_ESTABLISHED || view[0].state == CONN_DRAINING;

  // SPANS
  // Distances modulo 2^32 from snd_una to snd_nxt and snd_gnt, and from snd_nxt to snd_gnt
  logic [SEQ_W-1:0] sent_span;
  logic [SEQ_W-1:0] granted_span;
  logic [SEQ_W-1:0] unsent_span;

  assign sent_span    = view[0].snd_nxt - view[0].snd_una;
  assign granted_span = view[0].snd_gnt - view[0].snd_una;
  assign unsent_span  = view[0].snd_gnt - view[0].snd_nxt;

  // FRAME EVENTS
  // The scheduler grants no more than the send buffer holds, and the frame builder ends or
  // gives back no more bytes than were granted.
  logic             done_current;
  logic [SEQ_W-1:0] granted_bytes;
  logic [SEQ_W-1:0] returned_bytes;
  logic             grant_message;

  assign done_current = i_frame_done_valid && frame_done.kind == FRAME_MESSAGE && !frame_done.stale
      && frame_done.generation == view[0].generation;
  assign grant_message = i_grant_event_valid && grant_event.kind == FRAME_MESSAGE;
  assign granted_bytes = grant_message ? SEQ_W'(grant_event.length) : '0;
  assign returned_bytes = (i_rollback_valid ? SEQ_W'(rollback.length) : '0)
      + (done_current && (frame_done.good || !frame_done.dropped) ? SEQ_W'(frame_done.length) : '0);

  // PROPERTIES
  logic spans_ordered;
  logic late_ack_inside;

  assign spans_ordered = sent_span <= granted_span && granted_span <= SPAN_LIMIT;

  // A segment decided in the cycle before writes snd_una now. Its ACK was above snd_una and
  // at most snd_nxt then, and neither has moved back since.
  assign late_ack_inside = !(u_conn.late_valid_r && u_conn.late_select_r[0]
      && u_conn.late_advance_r) || (u_conn.late_ack_number_r != view[0].snd_una
      && u_conn.late_ack_number_r - view[0].snd_una <= sent_span);

`ifdef FORMAL
  logic first_cycle_r = 1'b1;
  logic summary_before_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_cycle_r    <= 1'b0;
    summary_before_r <= i_rst_n && i_summary_valid;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      summary_every_other_cycle : assume (!(i_summary_valid && summary_before_r));
      if (i_command_valid) begin
        open_only_when_not_live : assume (i_command.kind != CONN_COMMAND_OPEN || !o_live);
        drain_only_when_established :
        assume (i_command.kind != CONN_COMMAND_DRAIN || view[0].state == CONN_ESTABLISHED);
        abort_only_when_live : assume (i_command.kind != CONN_COMMAND_ABORT || o_live);
      end
      if (i_grant_event_valid && grant_event.kind != FRAME_HOST) begin
        grant_only_when_live : assume (o_live);
      end
      if (grant_message) begin
        grant_inside_window :
        assume (grant_event.length != '0
            && 32'(grant_event.length) <= MAX_MESSAGE_BYTES
            && granted_span + granted_bytes <= SPAN_LIMIT);
      end
      if (o_live) begin
        returns_within_granted : assume (returned_bytes <= unsent_span);
      end
    end
  end

  // CHECKS
  always_comb begin
    if (i_rst_n) begin
      if (o_live) begin
        snd_una_not_past_snd_nxt : assert (spans_ordered);
        late_ack_between_una_and_nxt : assert (late_ack_inside);
      end
      if (u_conn.late_valid_r) begin
        late_segment_after_summary : assert (summary_before_r);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_ack_meets_frame_end :
      cover (o_live && u_conn.late_valid_r && u_conn.late_advance_r
          && done_current && frame_done.good && sent_span != '0);
    end
  end
`else
  summary_every_other_cycle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_summary_valid |=> !i_summary_valid);

  open_only_when_not_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_command_valid && i_command.kind == CONN_COMMAND_OPEN |-> !o_live);

  drain_only_when_established :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_command_valid && i_command.kind == CONN_COMMAND_DRAIN
      |-> view[0].state == CONN_ESTABLISHED);

  abort_only_when_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_command_valid && i_command.kind == CONN_COMMAND_ABORT |-> o_live);

  grant_only_when_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_event_valid && grant_event.kind != FRAME_HOST |-> o_live);

  grant_inside_window :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_message |-> grant_event.length != '0
      && 32'(grant_event.length) <= MAX_MESSAGE_BYTES
      && granted_span + granted_bytes <= SPAN_LIMIT);

  returns_within_granted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> returned_bytes <= unsent_span);

  snd_una_not_past_snd_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> spans_ordered);

  late_ack_between_una_and_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> late_ack_inside);

  late_segment_after_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_conn.late_valid_r |-> $past(
      i_summary_valid
  ));
`endif

endmodule
