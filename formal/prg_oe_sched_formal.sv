// Formal harness of the transmit scheduler with free heads, views, verdicts and frame ends.
module prg_oe_sched_formal
  import prg_oe_pkg::*;
#(
    parameter  int unsigned CONNECTIONS = 4,
    localparam int unsigned CONN_BITS   = $clog2(CONNECTIONS)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  msg_head_t                        i_head            [CONNECTIONS],
    input  retx_head_t                       i_retx_head       [CONNECTIONS],
    input  verdict_state_e                   i_verdict_state   [   VERDICTS],
    input  conn_view_t                       i_conn_view       [CONNECTIONS],
    input  logic           [CONNECTIONS-1:0] i_resend_owed,
    input  logic           [CONNECTIONS-1:0] i_close,
    input  logic                             i_end_valid,
    input  msg_end_t                         i_end,
    input  logic                             i_host_pending,
    input  logic                             i_grant_ready,
    input  logic                             i_frame_done_valid,
    input  frame_done_t                      i_frame_done,
    output logic                             o_grant_valid
);

  localparam int unsigned WAIT_BOUND = 2 * CONNECTIONS - 1;  // grants to others, host included
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  // DUT
  grant_t        grant;
  logic          grant_event_valid;
  grant_event_t  grant_event;
  logic          unused_discard_valid;
  discard_t      unused_discard;
  logic          unused_rollback_valid;
  rollback_t     unused_rollback;
  sched_events_t unused_events;
  logic          unused_outputs;

  prg_oe_sched #(
      .CONNECTIONS(CONNECTIONS)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_head             (i_head),
      .i_retx_head        (i_retx_head),
      .i_verdict_state    (i_verdict_state),
      .i_conn_view        (i_conn_view),
      .i_resend_owed      (i_resend_owed),
      .i_close            (i_close),
      .i_close_now        ('0),
      .i_end_valid        (i_end_valid),
      .i_end              (i_end),
      .i_host_pending     (i_host_pending),
      .o_grant_valid      (o_grant_valid),
      .o_grant            (grant),
      .i_grant_ready      (i_grant_ready),
      .o_grant_event_valid(grant_event_valid),
      .o_grant_event      (grant_event),
      .o_discard_valid    (unused_discard_valid),
      .o_discard          (unused_discard),
      .o_rollback_valid   (unused_rollback_valid),
      .o_rollback         (unused_rollback),
      .i_frame_done_valid (i_frame_done_valid),
      .i_frame_done       (i_frame_done),
      .o_events           (unused_events)
  );

  assign unused_outputs = ^{unused_discard_valid, unused_discard, unused_rollback_valid,
                            unused_rollback, unused_events};

  // A frame ends after its grant was taken, and the descriptor of a message in the grant
  // register is not also on the wire
  logic end_names_held_grant;

  assign end_names_held_grant = o_grant_valid && grant.kind == FRAME_MESSAGE && i_frame_done_valid
      && i_frame_done.kind == FRAME_MESSAGE && i_frame_done.conn == grant.conn
      && i_frame_done.desc == grant.desc;

  // NEW GRANTS
  // A grant is new when the register was empty or taken in the cycle before. It was loaded
  // in that cycle, so the inputs it was decided on are the registered ones below.
  logic                      taken_r;
  logic   [ CONNECTIONS-1:0] live_r;
  logic   [ CONNECTIONS-1:0] close_r;
  logic   [GENERATION_W-1:0] generation_r[CONNECTIONS];
  logic   [    VERDICTS-1:0] passed_r;
  grant_t                    grant_r;
  logic                      new_grant;
  logic                      conn_grant;
  logic   [ CONNECTIONS-1:0] live;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      live[conn] = i_conn_view[conn].state == CONN_ESTABLISHED
          || i_conn_view[conn].state == CONN_DRAINING;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b1;
    end else begin
      taken_r <= !o_grant_valid || i_grant_ready;
    end
    live_r  <= live;
    close_r <= i_close;
    grant_r <= grant;
    for (int entry = 0; entry < VERDICTS; entry++) begin
      passed_r[entry] <= i_verdict_state[entry] == VERDICT_PASS;
    end
  end

  assign new_grant  = o_grant_valid && taken_r;
  assign conn_grant = new_grant && grant.kind != FRAME_HOST;

  // UNRESOLVED FRAMES
  // A speculative message granted before its pass stays unresolved until a frame end names its
  // descriptor, and a message granted before its end event until the end event of its
  // connection. A close or an OPEN clears both.
  logic [CONNECTIONS-1:0] spec_open_r;
  logic [CONNECTIONS-1:0] part_open_r;
  logic [DESC_INDEX_W-1:0] spec_desc_r[CONNECTIONS];
  logic [CONNECTIONS-1:0] blocking;
  logic [CONNECTIONS-1:0] blocked_r;  // unresolved in the cycle before

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      blocking[conn] = spec_open_r[conn] || part_open_r[conn];
      if (conn_grant && 32'(grant.conn) == conn && grant.kind == FRAME_MESSAGE) begin
        blocking[conn] = blocking[conn] || (grant.spec && !passed_r[grant.vidx]) || !grant.complete;
      end
    end
  end

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic restart;
    logic message_here;
    logic spec_end;
    logic end_here;  // message end, also of a grant made in the cycle before

    assign restart = i_close[conn] || i_conn_view[conn].generation != generation_r[conn];
    assign message_here = conn_grant && 32'(grant.conn) == conn && grant.kind == FRAME_MESSAGE;
    assign end_here = i_end_valid && 32'(i_end.conn) == conn;
    assign spec_end = i_frame_done_valid && i_frame_done.kind == FRAME_MESSAGE
        && 32'(i_frame_done.conn) == conn && i_frame_done.desc == spec_desc_r[conn];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spec_open_r[conn]  <= 1'b0;
        part_open_r[conn]  <= 1'b0;
        blocked_r[conn]    <= 1'b0;
        generation_r[conn] <= '0;
      end else begin
        if (restart) begin
          spec_open_r[conn] <= 1'b0;
        end else if (message_here && grant.spec && !passed_r[grant.vidx]) begin
          spec_open_r[conn] <= 1'b1;
        end else if (spec_end) begin
          spec_open_r[conn] <= 1'b0;
        end
        if (restart || end_here) begin
          part_open_r[conn] <= 1'b0;
        end else if (message_here && !grant.complete) begin
          part_open_r[conn] <= 1'b1;
        end
        blocked_r[conn]    <= blocking[conn];
        generation_r[conn] <= i_conn_view[conn].generation;
      end
    end

    always_ff @(posedge i_clk) begin
      if (message_here) begin
        spec_desc_r[conn] <= grant.desc;
      end
    end
  end

  // WAIT OF A REQUESTING CONNECTION
  // Grants to others are counted while the connection asks for a frame in every cycle.
  logic [WAIT_W-1:0] waited_r      [CONNECTIONS];
  logic              waits_bounded;

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !u_sched.any_request[conn] || u_sched.conn_load[conn]) begin
        waited_r[conn] <= '0;
      end else if (u_sched.load && waited_r[conn] != '1) begin
        waited_r[conn] <= waited_r[conn] + 1'b1;
      end
    end
  end

  always_comb begin
    waits_bounded = 1'b1;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (32'(waited_r[conn]) > WAIT_BOUND) begin
        waits_bounded = 1'b0;
      end
    end
  end

  // PROPERTIES
  logic grant_to_live;
  logic grant_not_blocked;
  logic grant_kept;
  logic event_with_grant;
  logic one_connection_loaded;

  assign grant_to_live = 32'(grant.conn) < CONNECTIONS && live_r[CONN_BITS'(grant.conn)]
      && !close_r[CONN_BITS'(grant.conn)];
  assign grant_not_blocked = !blocked_r[CONN_BITS'(grant.conn)];
  // Only a close may change a held grant, and only by marking it killed
  always_comb begin
    grant_t grant_fields;
    grant_t grant_fields_r;
    grant_fields          = grant;
    grant_fields_r        = grant_r;
    grant_fields.killed   = 1'b0;
    grant_fields_r.killed = 1'b0;
    grant_kept            = grant_fields == grant_fields_r && (grant.killed || !grant_r.killed);
  end
  assign event_with_grant = grant_event_valid == new_grant && (!new_grant
      || grant_event.kind == grant.kind && grant_event.conn == grant.conn
      && grant_event.length == grant.length);
  assign one_connection_loaded = (u_sched.conn_load & (u_sched.conn_load - 1'b1)) == '0;

`ifdef FORMAL
  logic first_cycle_r = 1'b1;
  logic stalled_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    stalled_r     <= i_rst_n && o_grant_valid && !i_grant_ready;
  end

  // ENVIRONMENT
  // The connection table raises a close in the cycle its view stops being live.
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    close_leaves_live : assume ((i_close & live) == '0);
    if (i_rst_n) begin
      frame_ends_after_take : assume (!end_names_held_grant);
    end
  end

  // CHECKS
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      one_grant_per_cycle : assert (one_connection_loaded);
      grant_event_matches : assert (event_with_grant);
      wait_within_bound : assert (waits_bounded);
      if (conn_grant) begin
        grant_only_to_live : assert (grant_to_live);
        grant_only_when_resolved : assert (grant_not_blocked);
      end
      if (stalled_r) begin
        grant_held_until_taken : assert (o_grant_valid && grant_kept);
      end
    end
  end

  // REACHED STATES
  logic spec_ended_r = 1'b0;  // connection 0 resolved a speculative frame by its end
  logic part_ended_r = 1'b0;  // connection 0 saw the end event of a granted message

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_ended_r <= 1'b0;
      part_ended_r <= 1'b0;
    end else begin
      spec_ended_r <= spec_ended_r || spec_open_r[0] && g_conn[0].spec_end && !g_conn[0].restart;
      part_ended_r <= part_ended_r || part_open_r[0] && g_conn[0].end_here && !g_conn[0].restart;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_wait_at_bound : cover (u_sched.conn_load[0] && 32'(waited_r[0]) == WAIT_BOUND);
      cover_grant_after_spec_end : cover (conn_grant && grant.conn == '0 && spec_ended_r);
      cover_grant_after_message_end : cover (conn_grant && grant.conn == '0 && part_ended_r);
    end
  end
`else
  close_leaves_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_close & live) == '0);

  frame_ends_after_take :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !end_names_held_grant);

  one_grant_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_connection_loaded);

  grant_event_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_with_grant);

  wait_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_bounded);

  grant_only_to_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conn_grant |-> grant_to_live);

  grant_only_when_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conn_grant |-> grant_not_blocked);

  grant_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && !i_grant_ready |=> o_grant_valid && grant_kept);
`endif

endmodule
