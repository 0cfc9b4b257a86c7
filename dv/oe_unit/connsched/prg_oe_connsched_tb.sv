// Self-checking testbench of the scheduler and the connection table against a model of their rules.
module prg_oe_connsched_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEED        = 1,
    parameter int unsigned CYCLES      = 100000
);

  localparam int VERDICT_LATENCY = 12;
  localparam int MAX_MESSAGES = 1 << 16;
  localparam int HELD_PER_CONNECTION = 8;  // unfinished messages of one connection
  localparam int DISCARD_BOUND = CONNECTIONS + 2;
  localparam int LONGEST_MESSAGE_FRAME = 20;
  localparam int LONGEST_HOST_FRAME = 95;
  localparam longint WAIT_BOUND = LONGEST_HOST_FRAME + LONGEST_MESSAGE_FRAME * CONNECTIONS
      + LONGEST_HOST_FRAME * CONNECTIONS + 3;

  // DUT PORTS
  logic                             clk;
  logic                             rst_n;
  msg_head_t                        head              [CONNECTIONS];
  verdict_state_e                   verdict_state     [   VERDICTS];
  conn_view_t                       conn_view         [CONNECTIONS];
  logic                             end_valid;
  msg_end_t                         msg_end;
  logic                             host_pending;
  logic                             grant_valid;
  grant_t                           grant;
  logic                             grant_ready;
  logic                             grant_event_valid;
  grant_event_t                     grant_event;
  logic                             discard_valid;
  discard_t                         discard;
  logic                             rollback_valid;
  rollback_t                        rollback;
  logic                             frame_done_valid;
  frame_done_t                      frame_done;
  sched_events_t                    sched_events;
  logic                             open_valid;
  conn_command_t                    open_command;
  timer_config_t                    timer_config;
  logic           [     TIME_W-1:0] time_count;
  conn_setup_t                      conn_setup        [CONNECTIONS];
  logic           [CONNECTIONS-1:0] txbuf_empty;
  retx_head_t                       retx_head         [CONNECTIONS];
  logic           [CONNECTIONS-1:0] resend_owed;
  logic           [CONNECTIONS-1:0] close;
  logic           [CONNECTIONS-1:0] reset_select;
  logic           [CONNECTIONS-1:0] tick_close;
  close_reason_e                    close_reason      [CONNECTIONS];
  logic           [CONNECTIONS-1:0] retransmit_start;
  logic           [CONNECTIONS-1:0] retransmit_single;
  logic                             summary_valid;
  seg_summary_t                     summary;
  logic                             release_valid;
  ack_release_t                     release_bytes;
  logic                             decision_valid;
  rx_decision_t                     decision;
  conn_events_t                     conn_events;

  prg_oe_sched #(
      .CONNECTIONS(CONNECTIONS)
  ) u_sched (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_head             (head),
      .i_retx_head        (retx_head),
      .i_resend_owed      (resend_owed),
      .i_verdict_state    (verdict_state),
      .i_conn_view        (conn_view),
      .i_close            (close),
      .i_close_now        (reset_select | tick_close),
      .i_end_valid        (end_valid),
      .i_end              (msg_end),
      .i_host_pending     (host_pending),
      .o_grant_valid      (grant_valid),
      .o_grant            (grant),
      .i_grant_ready      (grant_ready),
      .o_grant_event_valid(grant_event_valid),
      .o_grant_event      (grant_event),
      .o_discard_valid    (discard_valid),
      .o_discard          (discard),
      .o_rollback_valid   (rollback_valid),
      .o_rollback         (rollback),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .o_events           (sched_events)
  );

  prg_oe_conn #(
      .CONNECTIONS(CONNECTIONS)
  ) u_conn (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_command_valid    (open_valid),
      .i_command          (open_command),
      .i_timer_config     (timer_config),
      .i_time             (time_count),
      .i_conn_setup       (conn_setup),
      .i_txbuf_empty      (txbuf_empty),
      .i_head             (head),
      .i_grant_event_valid(grant_event_valid),
      .i_grant_event      (grant_event),
      .i_rollback_valid   (rollback_valid),
      .i_rollback         (rollback),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .i_summary_valid    (summary_valid),
      .i_summary          (summary),
      .o_conn_view        (conn_view),
      .o_retransmit_start (retransmit_start),
      .o_retransmit_single(retransmit_single),
      .o_close            (close),
      .o_close_reason     (close_reason),
      .o_reset_select     (reset_select),
      .o_tick_close       (tick_close),
      .o_release_valid    (release_valid),
      .o_release          (release_bytes),
      .o_decision_valid   (decision_valid),
      .o_decision         (decision),
      .o_events           (conn_events)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // The timers never run out within a test, no retransmission head is shown, and the send
  // buffer is never reported empty, so no connection closes. The table's own testbench covers
  // those rules. The flag of resends owed is driven by the bench, as the send buffer would.
  localparam int RCV_WINDOW = 2048;

  assign timer_config = '{timeout: '1, backoff_limit: '0, retry_limit: '1};
  assign txbuf_empty  = '0;

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_stubs
    assign retx_head[conn] = '0;
    assign conn_setup[conn] = '{
            remote_mac: '0,
            remote_ip: '0,
            local_port: '0,
            remote_port: '0,
            rcv_window: WINDOW_W'(RCV_WINDOW)
        };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_count <= '0;
    end else begin
      time_count <= time_count + 1'b1;
    end
  end

  // MODEL
  // Each message keeps its plan (end event, verdict) and its progress. A connection keeps its
  // sequence fields and the scheduler's view of it: the unresolved frame, the frames in
  // flight and when a new head may be shown.
  typedef enum int {
    UNSENT,
    TAKEN,
    FINISHED
  } status_e;

  typedef struct {
    int      conn;
    int      length;
    bit      spec;
    int      vidx;
    int      desc;
    int      generation;
    int      sum;
    longint  start_at;
    longint  end_at;        // cycle of the end event
    bit      ok;
    longint  due_at;        // earliest arbitration cycle
    longint  verdict_at;    // cycle the verdict is transferred
    bit      pass;
    status_e status;
    bit      take_seen;
    bit      discard_seen;
    bit      aborted;       // a frame of it ended with the abort mark
    longint  granted_at;
  } message_t;

  typedef struct {
    bit          established;
    int          generation;
    logic [31:0] una;
    logic [31:0] gnt;
    logic [31:0] nxt;
    logic [31:0] rcv;
    logic [31:0] wnd;
    logic [31:0] wl1;
    logic [31:0] wl2;
    int          scale;
    bit          pending;
    bit          owed;          // ACK owed after an aborted frame
    bit          fin;
    int          dup_count;
    int          spec_frame;    // message of the unresolved speculative frame, or -1
    int          part_frame;    // message granted before its end event, or -1
    int          in_flight;     // frames granted and not yet ended
    longint      hidden_until;
    int          pushes;
  } conn_model_t;

  typedef struct {
    grant_t grant;
    int     id;
    longint first_at;
    longint offer_at;  // last beat first valid
    longint last_at;   // last beat transferred
    bit     decided;
    bit     mark;
    bit     late;
    bit     dropped;
  } frame_t;

  typedef struct {
    bit           valid;
    int           conn;
    conn_model_t  fields;
    bit           pending;
    bit           release_valid;
    ack_release_t release_value;
    bit           challenge;
    bit           fin;
    bit           dup;
    conn_events_t data_events;    // delivered, trimmed, old or out of order
  } segment_effect_t;

  message_t messages[MAX_MESSAGES];
  int message_count;
  int order[CONNECTIONS][$];  // unfinished messages, oldest first
  conn_model_t model[CONNECTIONS];  // as seen in this cycle
  conn_model_t previous[CONNECTIONS];  // as seen in the previous cycle
  conn_model_t earlier[CONNECTIONS];  // two cycles ago
  int shown[CONNECTIONS];  // message shown as head, or -1
  int shown_before[CONNECTIONS];
  verdict_state_e table_state[VERDICTS];
  verdict_state_e table_before[VERDICTS];
  bit table_done[VERDICTS];
  int table_owner[VERDICTS];
  frame_t frames[$];
  int host_frames[$];  // beats of each buffered host frame
  int host_before;
  longint wire_free;  // first cycle without a frame beat on the MAC stream
  longint in_progress_end;  // end event of the message still arriving

  // Event cycles that the scheduler must wait out
  longint gnt_event_at[CONNECTIONS];
  longint abort_at[CONNECTIONS];
  longint discardable_since[CONNECTIONS];
  int others_since[CONNECTIONS];
  int hosts_since[CONNECTIONS];
  longint eligible_since[CONNECTIONS];

  // Outputs of the previous cycle and what the next cycle must show
  bit can_load_before;
  bit host_in_grant_before;
  bit last_load_host;
  bit expect_decision;
  rx_decision_t expected_decision;
  bit expect_release;
  ack_release_t expected_release;
  conn_events_t expected_conn_events;
  bit expect_rollback;
  rollback_t expected_rollback;
  bit expect_late;
  segment_effect_t arriving;  // effects of the summary of the previous cycle

  longint resend_until[CONNECTIONS];  // resends owed up to this cycle
  bit [CONNECTIONS-1:0] resend_before;  // flag driven in the previous cycle
  longint done_at[CONNECTIONS];  // last frame end of each connection
  bit done_good[CONNECTIONS];
  longint now;
  int errors;
  int checks;

  // Bench coverage
  int count_message_grants, count_ack_grants, count_host_grants, count_discards;
  int count_rollbacks, count_aborts, count_late, count_cut_through, count_deliver, count_trim;
  int count_old, count_out_of_order, count_acks_advanced, count_window_updates;
  int count_pending_kept, count_pending_cleared, count_wraps, count_spec_waits;
  int count_owed_set, count_owed_grants, count_resend_holds;
  longint max_wait;

  // KNOBS
  bit random_on = 1'b0;
  bit ideal_mac = 1'b0;  // MAC ready every cycle, frames back to back
  bit hold_frames = 1'b0;  // frames wait for release_frames
  int p_message = 30;
  int p_spec = 40;
  int p_drop = 5;
  int p_summary = 20;
  int p_host = 2;
  int p_ready = 70;
  int p_stall = 20;
  int p_late = 15;
  int p_cancel = 20;
  int p_resend = 1;
  int head_delay = 2;
  bit [CONNECTIONS-1:0] traffic_mask = '1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int beats_of(int bytes);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int max_of(int first, int second);
    return first > second ? first : second;
  endfunction

  // Modulo-2^32 comparisons
  function automatic longint diff(logic [31:0] later, logic [31:0] earlier);
    logic [31:0] value = later - earlier;
    return value[31] ? longint'(value) - (longint'(1) << 32) : longint'(value);
  endfunction

  function automatic longint offset(logic [31:0] later, logic [31:0] earlier);
    logic [31:0] value = later - earlier;
    return longint'(value);
  endfunction

  function automatic bit window_fits(conn_model_t view, int length);
    return diff(view.gnt + 32'(length), view.una) <= longint'(view.wnd);
  endfunction

  // ELIGIBILITY
  // A message of the head shown in cycle at, against the state seen in that cycle. The
  // reason is empty when the message is eligible.
  function automatic string message_blocked(int conn, longint at, bit strict);
    int id = shown_before[conn];
    message_t message;
    conn_model_t view = previous[conn];
    if (id < 0) return "no head";
    message = messages[id];
    if (!view.established) return "not established";
    if (view.spec_frame >= 0 || view.part_frame >= 0) return "unresolved frame";
    if (resend_before[conn]) return "resends owed";
    if (view.owed && ack_eligible(conn, at)) return "ACK owed";
    if (message.take_seen || message.discard_seen) return "head already taken";
    if (at < message.due_at) return "start time not reached";
    if (message.end_at <= at && !message.ok) return "dropped";
    if (message.spec && table_before[message.vidx] == VERDICT_CANCEL) return "cancelled";
    if (message.aborted && message.spec && table_before[message.vidx] != VERDICT_PASS) begin
      return "aborted and no pass";
    end
    // The room register of the scheduler sees a segment's effect one cycle later, so a grant
    // may use the window of either cycle; a connection whose granted pointer just changed
    // waits two cycles.
    if (!window_fits(view, message.length) && !window_fits(earlier[conn], message.length)) begin
      return "window";
    end
    if (strict) begin
      if (!window_fits(view, message.length) || !window_fits(earlier[conn], message.length)) begin
        return "window not yet settled";
      end
      if (gnt_event_at[conn] >= at - 1) return "granted pointer changed";
      if (abort_at[conn] == at - 1) return "frame aborted";
    end
    return "";
  endfunction

  function automatic bit message_eligible(int conn, longint at, bit strict);
    return message_blocked(conn, at, strict) == "";
  endfunction

  function automatic bit ack_eligible(int conn, longint at);
    conn_model_t view = previous[conn];
    if (!view.established || view.spec_frame >= 0 || view.part_frame >= 0) return 1'b0;
    if (!view.pending || view.in_flight != 0) return 1'b0;
    if (resend_before[conn]) return 1'b0;
    if (gnt_event_at[conn] >= at - 1) return 1'b0;
    if (abort_at[conn] == at - 1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit discardable(int conn, longint at);
    int id = shown_before[conn];
    message_t message;
    if (id < 0) return 1'b0;
    message = messages[id];
    if (message.take_seen || message.discard_seen || message.end_at > at) return 1'b0;
    if (abort_at[conn] == at) return 1'b0;
    return !message.ok || (message.spec && table_before[message.vidx] == VERDICT_CANCEL);
  endfunction

  // HEAD SHOWN BY THE SEND BUFFER
  function automatic int head_of(int conn);
    if (now <= model[conn].hidden_until) return -1;
    foreach (order[conn][index]) begin
      int id = order[conn][index];
      if (messages[id].status == UNSENT) return messages[id].start_at < now ? id : -1;
    end
    return -1;
  endfunction

  task automatic show_heads();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      int id = head_of(conn);
      shown[conn] = id;
      head[conn]  = '0;
      if (id >= 0) begin
        message_t message = messages[id];
        head[conn].valid = 1'b1;
        head[conn].due = now >= message.due_at;
        head[conn].complete = message.end_at < now;
        head[conn].dropped = message.end_at < now && !message.ok;
        head[conn].spec = message.spec;
        head[conn].vidx = VERDICT_INDEX_W'(message.vidx);
        head[conn].length = LENGTH_W'(message.length);
        head[conn].desc = DESC_INDEX_W'(message.desc);
        head[conn].word_offset = WORD_OFFSET_W'(id * 3);
        head[conn].sum = message.end_at < now ? SUM_W'(message.sum) : SUM_W'($urandom);
        head[conn].generation = GENERATION_W'(message.generation);
      end
    end
    for (int index = 0; index < VERDICTS; index++) verdict_state[index] = table_state[index];
  endtask

  // APPLY THE EVENTS OF THE PREVIOUS CYCLE
  // Every rule reads the state as it stood in that cycle; the results are seen from this one.
  bit           seen_grant;
  grant_event_t seen_grant_event;
  bit           seen_discard;
  discard_t     seen_discard_value;
  bit           seen_rollback;
  rollback_t    seen_rollback_value;

  task automatic apply_events();
    conn_model_t old_model[CONNECTIONS] = model;
    verdict_state_e old_table[VERDICTS] = table_state;
    segment_effect_t landing = arriving;

    expect_decision = 1'b0;
    expect_release = 1'b0;
    expect_rollback = 1'b0;
    expect_late = 1'b0;
    expected_conn_events = '0;

    // Open
    if (open_valid) begin
      int conn = int'(open_command.conn);
      model[conn].established = 1'b1;
      model[conn].generation = (old_model[conn].generation + 1) % (1 << GENERATION_W);
      model[conn].una = open_command.snd_nxt;
      model[conn].gnt = open_command.snd_nxt;
      model[conn].nxt = open_command.snd_nxt;
      model[conn].rcv = open_command.rcv_nxt;
      model[conn].wnd = 32'(open_command.snd_window) << open_command.snd_scale;
      model[conn].wl1 = open_command.rcv_nxt - 1;
      model[conn].wl2 = open_command.snd_nxt;
      model[conn].scale = int'(open_command.snd_scale);
      model[conn].pending = 1'b0;
      model[conn].owed = 1'b0;
      model[conn].fin = 1'b0;
      model[conn].dup_count = 0;
      // The scheduler reloads its room register after an OPEN, as after a grant, once the
      // view shows the new generation
      gnt_event_at[conn] = now;
    end

    // Grant, head taken
    if (seen_grant && seen_grant_event.kind == FRAME_MESSAGE) begin
      int conn = int'(seen_grant_event.conn);
      int id = shown_before[conn];
      model[conn].gnt += 32'(seen_grant_event.length);
      if (id >= 0) messages[id].status = TAKEN;
      model[conn].hidden_until = now - 1 + $urandom_range(head_delay);
      gnt_event_at[conn] = now - 1;
    end

    // Head discarded
    if (seen_discard) begin
      int conn = int'(seen_discard_value.conn);
      int id = shown_before[conn];
      if (id >= 0) finish_message(id);
      model[conn].hidden_until = now - 1 + $urandom_range(head_delay);
      if (seen_discard_value.spec) table_done[seen_discard_value.vidx] = 1'b1;
    end

    if (seen_rollback) begin
      int conn = int'(seen_rollback_value.conn);
      model[conn].gnt -= 32'(seen_rollback_value.length);
      gnt_event_at[conn] = now - 1;
      count_rollbacks++;
    end

    // End event of the message in progress
    if (end_valid) begin
      int conn = int'(msg_end.conn);
      foreach (order[conn][index]) begin
        int id = order[conn][index];
        if (messages[id].end_at == now - 1) begin
          if (model[conn].part_frame == id) model[conn].part_frame = -1;
          if (messages[id].take_seen && messages[id].granted_at < now - 1 && !messages[id].ok) begin
            expect_rollback = 1'b1;
            expected_rollback.conn = CONN_W'(conn);
            expected_rollback.length = LENGTH_W'(messages[id].length);
          end
        end
      end
    end

    // Frame end
    if (frame_done_valid && frame_done.kind != FRAME_HOST) begin
      int conn = int'(frame_done.conn);
      done_at[conn]   = now - 1;
      done_good[conn] = frame_done.good;
      model[conn].in_flight--;
      if (frame_done.kind == FRAME_MESSAGE) begin
        int id = frames[0].id;
        if (model[conn].spec_frame == id) model[conn].spec_frame = -1;
        if (frame_done.good) begin
          model[conn].nxt += 32'(frame_done.length);
          finish_message(id);
        end else if (frame_done.dropped) begin
          finish_message(id);
        end else begin
          model[conn].gnt -= 32'(frame_done.length);
          messages[id].status = UNSENT;
          messages[id].take_seen = 1'b0;
          messages[id].aborted = 1'b1;
          model[conn].hidden_until = now - 1 + $urandom_range(head_delay);
          abort_at[conn] = now - 1;
          count_aborts++;
        end
        if (frame_done.spec && (frame_done.good || frame_done.dropped)) begin
          table_done[frame_done.vidx] = 1'b1;
        end
        expect_late = frames[0].late;
      end
      if (frame_done.good && model[conn].pending) begin
        if (frame_done.ack == old_model[conn].rcv) begin
          model[conn].pending = 1'b0;
          count_pending_cleared++;
        end else begin
          count_pending_kept++;
        end
      end
    end
    if (frame_done_valid) void'(frames.pop_front());

    // Segment: decision now, writes in the next cycle, after any pending ACK clear
    arriving = '{default: 0};
    if (summary_valid) apply_summary(old_model[int'(summary.conn)]);
    land_segment(landing);

    // An ACK is owed after a frame that ends with the abort mark while the pending ACK is set
    // at the end of that cycle, a segment of the same cycle included, until a good frame end
    if (frame_done_valid && frame_done.kind != FRAME_HOST) begin
      int conn = int'(frame_done.conn);
      if (frame_done.good) begin
        model[conn].owed = 1'b0;
      end else if (model[conn].pending) begin
        if (!model[conn].owed) count_owed_set++;
        model[conn].owed = 1'b1;
      end
    end

    // Verdicts arrive, and entries whose verdict is known and whose message is done are freed
    for (int index = 0; index < VERDICTS; index++) begin
      int id = table_owner[index];
      if (old_table[index] == VERDICT_WAITING && id >= 0 && messages[id].verdict_at == now - 1)
      begin
        table_state[index] = messages[id].pass ? VERDICT_PASS : VERDICT_CANCEL;
      end
      if (table_state[index] != VERDICT_WAITING && table_state[index] != VERDICT_FREE
          && table_done[index]) begin
        table_state[index] = VERDICT_FREE;
        table_done[index]  = 1'b0;
        table_owner[index] = -1;
      end
    end

    // Host frames: the take leaves the buffer at the end of its cycle
    if (grant_valid_before && grant_ready_before && grant_before.kind == FRAME_HOST) begin
      void'(host_frames.pop_front());
    end
    if (host_arrival) host_frames.push_back(host_arrival_beats);
  endtask

  task automatic finish_message(int id);
    int conn = messages[id].conn;
    messages[id].status = FINISHED;
    foreach (order[conn][index]) begin
      if (order[conn][index] == id) begin
        order[conn].delete(index);
        break;
      end
    end
  endtask

  // The delivery decision follows the summary by one cycle; the table writes, the release and
  // every count by two.
  task automatic apply_summary(conn_model_t old);
    int conn = int'(summary.conn);
    bit good = summary.checksum_ok && summary.fcs_ok && old.established;
    bit has_ack = summary.flags[TCP_ACK];
    bit ack_above = has_ack && diff(summary.ack, old.nxt) > 0;
    int payload = int'(summary.payload_length);
    longint start = diff(summary.seq, old.rcv);
    bit deliver = 1'b0;
    bit trimmed = 1'b0;
    bit newer;

    expect_decision = summary.stored;
    expected_decision = '0;
    expected_decision.conn = summary.conn;
    expected_decision.bytes = summary.payload_length;
    if (!good) return;
    arriving = '{default: 0};
    arriving.valid = 1'b1;
    arriving.conn = conn;
    arriving.fields = old;

    // RST and SYN: a challenge ACK within the window, no other step
    if (summary.flags[TCP_RST]) begin
      logic [31:0] ahead = summary.seq - old.rcv;
      if (ahead == 0) fail("the bench sent a RST at rcv_nxt");
      if (ahead != 0 && ahead < RCV_WINDOW) begin
        arriving.pending   = 1'b1;
        arriving.challenge = 1'b1;
      end
      return;
    end
    if (summary.flags[TCP_SYN]) begin
      arriving.pending   = 1'b1;
      arriving.challenge = 1'b1;
      return;
    end

    // ACK and window
    if (ack_above) begin
      arriving.pending = 1'b1;
      return;
    end
    if (has_ack && diff(summary.ack, old.una) > 0) begin
      arriving.fields.una = summary.ack;
      arriving.release_valid = 1'b1;
      arriving.release_value.conn = summary.conn;
      arriving.release_value.bytes = ACKED_W'(summary.ack - old.una);
      count_acks_advanced++;
      if (old.una > summary.ack) count_wraps++;
    end
    // The window: RFC 9293's test, and every ACK that advances snd_una
    newer = diff(summary.seq, old.wl1) > 0;
    newer |= summary.seq == old.wl1 && diff(summary.ack, old.wl2) >= 0;
    newer |= diff(summary.ack, old.una) > 0;
    if (has_ack && diff(summary.ack, old.una) >= 0 && newer) begin
      arriving.fields.wnd = 32'(summary.window) << old.scale;
      arriving.fields.wl1 = summary.seq;
      arriving.fields.wl2 = summary.ack;
      count_window_updates++;
    end

    // Duplicate ACK: nothing new, the same window, data outstanding
    arriving.dup = has_ack && !summary.flags[TCP_FIN] && payload == 0 && summary.ack == old.una
        && (32'(summary.window) << old.scale) == old.wnd && old.una != old.nxt;

    // Data, and a FIN that follows it in order; nothing is delivered after a FIN
    if (payload == 0) begin
      if (start != 0) begin
        arriving.pending = 1'b1;
      end else if (summary.flags[TCP_FIN] && !old.fin) begin
        arriving.pending = 1'b1;
        arriving.fin = 1'b1;
        arriving.fields.rcv = old.rcv + 1;
      end
      return;
    end
    arriving.pending = 1'b1;
    if (!summary.stored) return;
    if (start == 0) begin
      deliver = !old.fin;
    end else if (start < 0 && start + payload > 0) begin
      if (old.fin) return;
      deliver = 1'b1;
      trimmed = 1'b1;
      expected_decision.skip = PAYLOAD_LENGTH_W'(-start);
      expected_decision.bytes = PAYLOAD_LENGTH_W'(start + payload);
      count_trim++;
    end else if (start + payload <= 0) begin
      arriving.data_events.old_segment = 1'b1;
      count_old++;
    end else begin
      arriving.data_events.out_of_order = 1'b1;
      count_out_of_order++;
    end
    if (deliver) begin
      arriving.fin = summary.flags[TCP_FIN];
      arriving.fields.rcv = summary.seq + 32'(payload) + 32'(arriving.fin);
      expected_decision.deliver = 1'b1;
      arriving.data_events.delivered = 1'b1;
      arriving.data_events.trimmed = trimmed;
      count_deliver++;
    end
  endtask

  // Writes of the segment whose second cycle was the previous one
  task automatic land_segment(segment_effect_t effect);
    int conn = effect.conn;
    if (!effect.valid) return;
    model[conn].una = effect.fields.una;
    model[conn].wnd = effect.fields.wnd;
    model[conn].wl1 = effect.fields.wl1;
    model[conn].wl2 = effect.fields.wl2;
    model[conn].rcv = effect.fields.rcv;
    if (effect.pending) model[conn].pending = 1'b1;
    if (effect.fin) model[conn].fin = 1'b1;
    expected_conn_events.delivered = effect.data_events.delivered;
    expected_conn_events.trimmed = effect.data_events.trimmed;
    expected_conn_events.old_segment = effect.data_events.old_segment;
    expected_conn_events.out_of_order = effect.data_events.out_of_order;
    expected_conn_events.fin = effect.fin;
    expected_conn_events.challenge = effect.challenge;
    expected_conn_events.dup_ack = effect.dup;
    if (effect.release_valid) begin
      model[conn].dup_count = 0;
    end else if (effect.dup) begin
      expected_conn_events.fast_retransmit = model[conn].dup_count == 2;
      if (model[conn].dup_count < 3) model[conn].dup_count++;
    end
    if (effect.release_valid) begin
      expect_release = 1'b1;
      expected_release = effect.release_value;
      expected_conn_events.acked = 1'b1;
    end
  endtask

  // CHECKS OF THIS CYCLE
  task automatic check_views();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_model_t expected = model[conn];
      conn_view_t  view = conn_view[conn];
      checks++;
      if ((view.state == CONN_ESTABLISHED) != expected.established
          || int'(view.generation) != expected.generation) begin
        fail($sformatf(
             "connection %0d state %0d generation %0d, expected established %0d generation %0d",
             conn,
             view.state,
             view.generation,
             expected.established,
             expected.generation
             ));
      end
      if (expected.established && (view.snd_una != expected.una || view.snd_gnt != expected.gnt
          || view.snd_nxt != expected.nxt || view.rcv_nxt != expected.rcv
          || view.snd_wnd != expected.wnd || view.pending_ack != expected.pending
          || view.ack_owed != expected.owed)) begin
        fail($sformatf(
             "connection %0d una %h gnt %h nxt %h rcv %h wnd %h pending %0d owed %0d, expected %h %h %h %h %h %0d %0d",
             conn,
             view.snd_una,
             view.snd_gnt,
             view.snd_nxt,
             view.rcv_nxt,
             view.snd_wnd,
             view.pending_ack,
             view.ack_owed,
             expected.una,
             expected.gnt,
             expected.nxt,
             expected.rcv,
             expected.wnd,
             expected.pending,
             expected.owed
             ));
      end
    end
  endtask

  task automatic check_results();
    checks++;
    if (decision_valid != expect_decision || (expect_decision && decision != expected_decision))
    begin
      fail($sformatf(
           "decision %0d %p, expected %0d %p",
           decision_valid,
           decision,
           expect_decision,
           expected_decision
           ));
    end
    if (release_valid != expect_release || (expect_release && release_bytes != expected_release))
    begin
      fail($sformatf(
           "release %0d %p, expected %0d %p",
           release_valid,
           release_bytes,
           expect_release,
           expected_release
           ));
    end
    if (conn_events != expected_conn_events) begin
      fail($sformatf("connection events %p, expected %p", conn_events, expected_conn_events));
    end
    if (rollback_valid != expect_rollback || (expect_rollback && rollback != expected_rollback))
    begin
      fail($sformatf(
           "rollback %0d %p, expected %0d %p",
           rollback_valid,
           rollback,
           expect_rollback,
           expected_rollback
           ));
    end
    if (sched_events.late_verdict != expect_late) begin
      fail($sformatf("late verdict count %0d, expected %0d", sched_events.late_verdict, expect_late
           ));
    end
    if (expect_late) count_late++;
  endtask

  // A grant loaded at the end of the previous cycle, against the state of that cycle
  task automatic check_grant(longint at);
    int conn = int'(grant.conn);
    checks++;
    if (!grant_valid || grant.kind != grant_event.kind || grant.conn != grant_event.conn
        || grant.length != grant_event.length) begin
      fail($sformatf("grant event %p without its grant %0d %p", grant_event, grant_valid, grant));
      return;
    end
    if (!can_load_before) fail("grant loaded while the grant register was held");
    grant_id = -1;
    grant_wait_from = -1;

    case (grant.kind)
      FRAME_MESSAGE: begin
        int id = shown_before[conn];
        message_t message;
        if (id < 0) begin
          fail($sformatf("message grant of connection %0d without a head", conn));
          return;
        end
        message = messages[id];
        if (!message_eligible(conn, at, 1'b0)) begin
          fail($sformatf(
               "message grant of connection %0d (length %0d) that is not eligible: %s",
               conn,
               message.length,
               message_blocked(
                   conn, at, 1'b0
               )
               ));
        end
        if (int'(grant.length) != message.length || grant.spec != message.spec
            || int'(grant.vidx) != message.vidx || int'(grant.desc) != message.desc
            || grant.word_offset != WORD_OFFSET_W'(id * 3)
            || int'(grant.generation) != message.generation || grant.dropped
            || grant.complete != (message.end_at <= at)
            || (grant.complete && int'(grant.sum) != message.sum)) begin
          fail($sformatf("connection %0d grant %p does not carry its head message", conn, grant));
        end
        if (grant.seq != previous[conn].gnt || grant.ack != previous[conn].rcv) begin
          fail($sformatf(
               "connection %0d grant seq %h ack %h, expected %h %h",
               conn,
               grant.seq,
               grant.ack,
               previous[conn].gnt,
               previous[conn].rcv
               ));
        end
        messages[id].take_seen = 1'b1;
        messages[id].granted_at = at;
        grant_id = id;
        grant_wait_from = eligible_since[conn] >= 0 ? eligible_since[conn] : at;
        if (message.spec && table_before[message.vidx] != VERDICT_PASS) begin
          model[conn].spec_frame = id;
          count_spec_waits++;
        end
        if (message.end_at > at) begin
          model[conn].part_frame = id;
          count_cut_through++;
        end
        model[conn].in_flight++;
        count_message_grants++;
      end
      FRAME_ACK: begin
        if (!previous[conn].established || !previous[conn].pending || previous[conn].in_flight != 0
            || previous[conn].spec_frame >= 0 || previous[conn].part_frame >= 0
            || resend_before[conn]) begin
          fail($sformatf("pure ACK of connection %0d without its conditions", conn));
        end
        if (!previous[conn].owed && message_eligible(conn, at, 1'b1)) begin
          fail($sformatf("pure ACK of connection %0d while a message is eligible", conn));
        end
        if (previous[conn].owed) count_owed_grants++;
        if (grant.seq != previous[conn].gnt || grant.ack != previous[conn].rcv
            || int'(grant.generation) != previous[conn].generation || grant.length != '0) begin
          fail($sformatf(
               "connection %0d pure ACK %p, expected seq %h ack %h",
               conn,
               grant,
               previous[conn].gnt,
               previous[conn].rcv
               ));
        end
        model[conn].in_flight++;
        count_ack_grants++;
      end
      FRAME_HOST: begin
        if (host_before == 0 || host_in_grant_before) fail("host grant without a host frame");
        count_host_grants++;
      end
      default: fail($sformatf("grant of kind %0d", grant.kind));
    endcase
  endtask

  task automatic check_discard(longint at);
    int conn = int'(discard.conn);
    int id = shown_before[conn];
    message_t message;
    checks++;
    if (id < 0 || !discardable(conn, at)) begin
      fail($sformatf("discard of connection %0d whose head is not cancelled or dropped", conn));
      return;
    end
    message = messages[id];
    if (discard.spec != message.spec || int'(discard.vidx) != message.vidx
        || discard.dropped != !message.ok) begin
      fail($sformatf(
           "discard %p of message spec %0d vidx %0d ok %0d",
           discard,
           message.spec,
           message.vidx,
           message.ok
           ));
    end
    if (sched_events.cancelled != message.ok || sched_events.dropped_head != !message.ok) begin
      fail($sformatf("discard counted %p", sched_events));
    end
    messages[id].discard_seen = 1'b1;
    count_discards++;
  endtask

  // Progress and fairness of the arbitration in the previous cycle
  task automatic check_arbitration(longint at);
    bit conn_waiting = 1'b0;
    bit host_waiting = host_before != 0 && !host_in_grant_before;
    bit loaded = grant_event_valid;
    int served = loaded ? int'(grant_event.conn) : -1;
    bit served_host = loaded && grant_event.kind == FRAME_HOST;

    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      bit waiting = message_eligible(conn, at, 1'b1) || ack_eligible(conn, at);
      conn_waiting |= waiting;
      if (!waiting || (loaded && !served_host && served == conn)) begin
        others_since[conn] = 0;
        hosts_since[conn]  = 0;
      end else if (loaded) begin
        if (served_host) hosts_since[conn]++;
        else others_since[conn]++;
        if (others_since[conn] > CONNECTIONS - 1 || hosts_since[conn] > CONNECTIONS) begin
          fail($sformatf(
               "connection %0d passed over by %0d connection and %0d host frames",
               conn,
               others_since[conn],
               hosts_since[conn]
               ));
        end
      end

      // Spec eligibility for the wait measurement
      if (message_eligible(conn, at, 1'b0)) begin
        if (eligible_since[conn] < 0) eligible_since[conn] = at;
      end else if (!(loaded && served == conn)) begin
        eligible_since[conn] = -1;
      end

      // Cancelled and dropped heads leave within a bound
      if (discardable(conn, at)) begin
        if (discardable_since[conn] < 0) discardable_since[conn] = at;
        if (at - discardable_since[conn] > DISCARD_BOUND) begin
          fail($sformatf(
               "connection %0d head not discarded since cycle %0d", conn, discardable_since[conn]));
          discardable_since[conn] = at;
        end
      end else begin
        discardable_since[conn] = -1;
      end
    end

    if (can_load_before && (conn_waiting || host_waiting) && !loaded) begin
      fail($sformatf(
           "no grant with the register free (connection %0d host %0d)", conn_waiting, host_waiting
           ));
    end
    if (loaded && conn_waiting && host_waiting && served_host == last_load_host) begin
      fail("host and connection frames did not take turns");
    end
    if (loaded) last_load_host = served_host;
  endtask

  // FRAME BUILDER STAND-IN
  // A grant is taken when the frame can follow the current one; the frame's last beat waits
  // for the message end, and its abort mark is decided when the last beat is first valid.
  logic   grant_valid_before;
  logic   grant_ready_before;
  grant_t grant_before;
  bit     host_arrival;
  int     host_arrival_beats;
  int     grant_id;
  longint grant_wait_from;
  int     force_last_stall = 0;
  bit     check_wait = 1'b0;
  frame_t frame_log            [$];

  task automatic drive_frames();
    int pending_frames = frames.size();
    bit ready;
    if (ideal_mac) begin
      ready = pending_frames == 0 || (pending_frames == 1 && frames[0].last_at <= now + 2);
    end else begin
      ready = pending_frames < 2 && chance(p_ready);
    end
    grant_ready = ready && !hold_frames;
    if (grant_valid && grant_ready) begin
      frame_t frame;
      int beats;
      frame.grant = grant;
      frame.id = grant.kind == FRAME_MESSAGE ? grant_id : -1;
      frame.decided = 1'b0;
      frame.mark = 1'b0;
      frame.late = 1'b0;
      frame.dropped = 1'b0;
      if (grant.kind == FRAME_HOST) beats = host_frames.size() != 0 ? host_frames[0] : 4;
      else beats = beats_of(HEADER_BYTES + int'(grant.length));
      frame.first_at = now + 2 > wire_free ? now + 2 : wire_free;
      frame.offer_at = frame.first_at + beats - 1;
      if (!ideal_mac && chance(p_stall)) frame.offer_at += $urandom_range(1, 3);
      if (frame.id >= 0 && frame.offer_at < messages[frame.id].end_at + 3) begin
        frame.offer_at = messages[frame.id].end_at + 3;
      end
      frame.last_at = frame.offer_at;
      wire_free = frame.last_at + 1;
      frames.push_back(frame);
      frame_log.push_back(frame);
      if (grant_wait_from >= 0) begin
        longint wait_cycles = frame.first_at - grant_wait_from;
        if (wait_cycles > max_wait) max_wait = wait_cycles;
        if (check_wait && wait_cycles > WAIT_BOUND) begin
          fail($sformatf(
               "connection %0d frame waited %0d cycles, more than %0d",
               grant.conn,
               wait_cycles,
               WAIT_BOUND
               ));
        end
      end
    end

    // Abort mark at the first offer of the last beat
    foreach (frames[index]) begin
      if (!frames[index].decided && frames[index].offer_at == now) begin
        frame_t frame = frames[index];
        frame.decided = 1'b1;
        if (frame.id >= 0) begin
          message_t message = messages[frame.id];
          frame.dropped = !message.ok;
          if (frame.dropped) begin
            frame.mark = 1'b1;
          end else if (message.spec && table_state[message.vidx] != VERDICT_PASS) begin
            frame.mark = 1'b1;
            frame.late = table_state[message.vidx] == VERDICT_WAITING;
          end
        end
        if (force_last_stall > 0 || (!ideal_mac && chance(p_stall))) begin
          frame.last_at = frame.offer_at + (force_last_stall > 0 ? force_last_stall
              : $urandom_range(1, 3));
          force_last_stall = 0;
          for (int later = index + 1; later < frames.size(); later++) begin
            if (frames[later].first_at <= frames[later-1].last_at) begin
              longint shift = frames[later-1].last_at + 1 - frames[later].first_at;
              frames[later].first_at += shift;
              frames[later].offer_at += shift;
              frames[later].last_at += shift;
            end
          end
          wire_free = frames[frames.size()-1].last_at + 1;
        end
        frames[index] = frame;
      end
    end

    if (frames.size() != 0 && frames[0].decided && frames[0].last_at == now - 1) begin
      frame_t frame = frames[0];
      frame_done_valid = 1'b1;
      frame_done.kind = frame.grant.kind;
      frame_done.conn = frame.grant.conn;
      frame_done.length = frame.grant.length;
      frame_done.good = !frame.mark;
      frame_done.late = frame.late;
      frame_done.spec = frame.grant.spec;
      frame_done.dropped = frame.dropped;
      frame_done.vidx = frame.grant.vidx;
      frame_done.desc = frame.grant.desc;
      frame_done.ack = frame.grant.ack;
      frame_done.generation = frame.grant.generation;
    end

    host_pending = host_frames.size() != 0;
  endtask

  // STIMULUS
  task automatic idle_inputs();
    end_valid = 1'b0;
    msg_end = '0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    open_valid = 1'b0;
    open_command = '0;
    summary_valid = 1'b0;
    summary = '0;
    host_arrival = 1'b0;
    host_arrival_beats = 0;
  endtask

  task automatic open_connection(int conn, logic [31:0] snd_start, logic [31:0] rcv_start,
                                 int window, int scale);
    open_valid = 1'b1;
    open_command.conn = CONN_W'(conn);
    open_command.snd_nxt = snd_start;
    open_command.rcv_nxt = rcv_start;
    open_command.snd_window = WINDOW_W'(window);
    open_command.snd_scale = SCALE_W'(scale);
  endtask

  function automatic int free_verdict();
    for (int offset = 0; offset < VERDICTS; offset++) begin
      int index = (int'(now) + offset) % VERDICTS;
      if (table_state[index] == VERDICT_FREE && table_owner[index] < 0) return index;
    end
    return -1;
  endfunction

  // Starts a message in this cycle; it ends after its beats, or is dropped earlier.
  function automatic int start_message(int conn, int length, bit spec, bit ok, int end_after,
                                       int due_extra, int verdict_after, bit pass);
    int id = message_count % MAX_MESSAGES;
    int beats = beats_of(length);
    int frame_beats = beats_of(HEADER_BYTES + length);
    int due = max_of(1, beats - 3);
    message_t message;
    if (spec) due = max_of(due, VERDICT_LATENCY + 2 - frame_beats - 3);
    message.conn = conn;
    message.length = length;
    message.spec = spec;
    message.vidx = spec ? free_verdict() : $urandom_range(VERDICTS - 1);
    message.desc = model[conn].pushes % DESCRIPTORS;
    message.generation = model[conn].generation;
    message.sum = $urandom_range(16'hFFFF);
    message.start_at = now;
    message.end_at = now + (end_after > 0 ? end_after : beats);
    message.ok = ok;
    message.due_at = now + due + due_extra;
    message.verdict_at = now + verdict_after;
    message.pass = pass;
    message.status = UNSENT;
    message.take_seen = 1'b0;
    message.discard_seen = 1'b0;
    message.aborted = 1'b0;
    message.granted_at = -1;
    if (spec && message.vidx < 0) return -1;
    messages[id] = message;
    message_count++;
    model[conn].pushes++;
    order[conn].push_back(id);
    in_progress_end = message.end_at;
    if (spec) begin
      table_state[message.vidx] = VERDICT_WAITING;
      table_owner[message.vidx] = id;
      table_done[message.vidx]  = 1'b0;
    end
    return id;
  endfunction

  // End events of planned messages
  task automatic drive_ends();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      foreach (order[conn][index]) begin
        int id = order[conn][index];
        if (messages[id].end_at == now) begin
          end_valid = 1'b1;
          msg_end.conn = CONN_W'(conn);
          msg_end.ok = messages[id].ok;
          msg_end.sum = SUM_W'(messages[id].sum);
        end
      end
    end
  endtask

  task automatic send_summary(int conn, logic [31:0] seq, logic [31:0] ack, int window,
                              logic [7:0] flags, int payload, bit checksum_ok, bit fcs_ok,
                              bit stored);
    summary_valid = 1'b1;
    summary.conn = CONN_W'(conn);
    summary.seq = seq;
    summary.ack = ack;
    summary.window = WINDOW_W'(window);
    summary.flags = flags;
    summary.payload_length = PAYLOAD_LENGTH_W'(payload);
    summary.checksum_ok = checksum_ok;
    summary.fcs_ok = fcs_ok;
    summary.stored = stored && payload != 0;
  endtask

  localparam logic [7:0] FLAGS_ACK = 8'(1 << TCP_ACK);

  // A segment from the peer with a random mix of acknowledgement, window and data
  task automatic random_summary(int conn);
    conn_model_t view = model[conn];
    logic [31:0] seq = view.rcv;
    logic [31:0] ack = view.nxt;
    logic [7:0] flags = FLAGS_ACK;
    int payload = 0;
    int window_bytes = chance(10) ? 0 : $urandom_range(256, 8192);
    int span = int'(view.nxt - view.una);

    case ($urandom_range(
        9
    ))
      0, 1, 2: payload = 0;
      3, 4, 5, 6: payload = $urandom_range(1, 64);
      default: payload = $urandom_range(1, 1460);
    endcase
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3, 4: seq = view.rcv;
      5: seq = payload > 1 ? view.rcv - 32'($urandom_range(1, payload - 1)) : view.rcv - 1;
      6: seq = view.rcv - 32'(payload) - 32'($urandom_range(0, 100));
      7: seq = view.rcv + 32'($urandom_range(1, 3000));
      default: seq = view.wl1 - 32'($urandom_range(0, 1));
    endcase
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: ack = view.nxt;
      4, 5: ack = view.una + 32'(span > 0 ? $urandom_range(0, span) : 0);
      6: ack = view.una;
      7: ack = view.nxt + 32'($urandom_range(1, 500));
      8: ack = view.una - 32'($urandom_range(1, 500));
      default: ack = view.gnt;
    endcase
    if (chance(8)) flags = 8'h00;
    if (chance(3)) flags |= 8'(1 << TCP_SYN);
    if (chance(3)) flags |= 8'(1 << TCP_RST);
    if (chance(10)) flags |= 8'(1 << TCP_FIN) | 8'(1 << TCP_PSH);
    // A RST at rcv_nxt would reset the connection, which this bench leaves to the table's own
    if (flags[TCP_RST]) seq = view.rcv + 32'($urandom_range(1, 2 * RCV_WINDOW));
    send_summary(conn, seq, ack, window_bytes >> view.scale, flags, payload, !chance(4), !chance(3),
                 !chance(6));
  endtask

  // Random traffic for one cycle, after any directed inputs of the cycle are in place
  task automatic random_cycle();
    int first = $urandom_range(CONNECTIONS - 1);

    if (in_progress_end <= now && chance(p_message)) begin
      for (int offset = 0; offset < CONNECTIONS; offset++) begin
        int conn = (first + offset) % CONNECTIONS;
        if (model[conn].established && traffic_mask[conn]
            && order[conn].size() < HELD_PER_CONNECTION) begin
          int length;
          int beats;
          bit ok = !chance(p_drop);
          bit spec = chance(p_spec);
          int verdict_after;
          case ($urandom_range(
              3
          ))
            0: length = $urandom_range(1, 16);
            1: length = $urandom_range(17, 64);
            2: length = $urandom_range(65, 256);
            default: length = 64;
          endcase
          beats = beats_of(length);
          verdict_after = chance(p_late) ? $urandom_range(VERDICT_LATENCY + 1, 40) :
              $urandom_range(1, VERDICT_LATENCY);
          void'(start_message(
              conn,
              length,
              spec,
              ok,
              ok ? 0 : $urandom_range(
                  1, beats
              ),
              chance(
                  20
              ) ? $urandom_range(
                  1, 6
              ) : 0,
              verdict_after,
              !chance(
                  p_cancel)
          ));
          break;
        end
      end
    end

    if (!summary_valid && !summary_before && chance(p_summary)) begin
      int conn = (first + 1) % CONNECTIONS;
      if (model[conn].established && traffic_mask[conn]) random_summary(conn);
    end

    // Resends owed hold the connection's other frames for a while
    if (chance(p_resend)) begin
      int conn = $urandom_range(CONNECTIONS - 1);
      if (resend_until[conn] < now) begin
        resend_until[conn] = now + $urandom_range(0, 40);
        resend_owed[conn]  = 1'b1;
        count_resend_holds++;
      end
    end

    if (chance(p_host) && host_frames.size() < 3) begin
      host_arrival = 1'b1;
      host_arrival_beats = $urandom_range(4, LONGEST_HOST_FRAME);
    end
  endtask

  // CYCLE ENGINE
  // At the start of every cycle the events of the previous one are applied to the model, the
  // outputs are checked, the directed sequence sets its inputs, and the stand-ins add theirs.
  event cycle_begin;
  bit   engine_on = 1'b0;
  bit   summary_before;

  always begin
    @(posedge clk);
    #1;
    if (engine_on) begin
      now++;
      resend_before = resend_owed;
      apply_events();
      check_views();
      check_results();
      seen_grant = grant_event_valid;
      seen_grant_event = grant_event;
      seen_discard = discard_valid;
      seen_discard_value = discard;
      seen_rollback = rollback_valid;
      seen_rollback_value = rollback;
      if (discard_valid) check_discard(now - 1);
      else if (sched_events.cancelled || sched_events.dropped_head)
        fail("discard count without a discard");
      if (grant_event_valid) check_grant(now - 1);
      check_arbitration(now - 1);

      earlier = previous;
      previous = model;
      table_before = table_state;
      host_before = host_frames.size();
      host_in_grant_before = grant_valid && grant.kind == FRAME_HOST;
      grant_valid_before = grant_valid;
      grant_before = grant;
      summary_before = summary_valid;
      idle_inputs();
      show_heads();
      shown_before = shown;
      drive_ends();
      for (int conn = 0; conn < CONNECTIONS; conn++) resend_owed[conn] = now <= resend_until[conn];
      ->cycle_begin;
      #1;
      if (random_on) random_cycle();
      drive_frames();
      grant_ready_before = grant_ready;
      can_load_before = !grant_valid || grant_ready;
    end
  end

  task automatic step();
    @(cycle_begin);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // Waits until the model has no message or frame in progress. The peer acknowledges all
  // that was sent and opens its window for connections with messages still queued.
  task automatic drain(int limit = 4000);
    int cycles = 0;
    bit busy = 1'b1;
    string what;
    while (busy && cycles < limit) begin
      int conn = (cycles / 4) % CONNECTIONS;
      what = "";
      if (frames.size() != 0) what = {what, " frames"};
      if (grant_valid) what = {what, " grant"};
      if (in_progress_end >= now) what = {what, " message arriving"};
      for (int index = 0; index < CONNECTIONS; index++) begin
        if (order[index].size() != 0) what = {what, $sformatf(" messages of %0d", index)};
        if (model[index].pending) what = {what, $sformatf(" pending ACK of %0d", index)};
      end
      busy = what != "";
      if (cycles % 4 == 0 && !summary_before && !summary_valid && model[conn].established
          && order[conn].size() != 0) begin
        send_summary(conn, model[conn].wl1, model[conn].nxt, 8192 >> model[conn].scale, FLAGS_ACK,
                     0, 1'b1, 1'b1, 1'b1);
      end
      step();
      cycles++;
    end
    if (busy) fail({"traffic did not drain:", what});
  endtask

  task automatic reset_all();
    engine_on = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    for (int conn = 0; conn < CONNECTIONS; conn++) head[conn] = '0;
    for (int index = 0; index < VERDICTS; index++) verdict_state[index] = VERDICT_FREE;
    host_pending = 1'b0;
    grant_ready  = 1'b0;
    resend_owed  = '0;
    repeat (3) @(posedge clk);
    #1;
    checks++;
    if (grant_valid || grant_event_valid || discard_valid || rollback_valid || decision_valid
        || release_valid || frame_done_valid || sched_events != '0 || conn_events != '0) begin
      fail("an event or grant is valid in reset");
    end
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (conn_view[conn].state != CONN_CLOSED || conn_view[conn].generation != '0) begin
        fail($sformatf("connection %0d not closed in reset", conn));
      end
    end
    now = 0;
    frames.delete();
    host_frames.delete();
    wire_free = 0;
    in_progress_end = -1;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      order[conn].delete();
      model[conn] = '{default: 0};
      model[conn].spec_frame = -1;
      model[conn].part_frame = -1;
      model[conn].hidden_until = -1;
      shown[conn] = -1;
      gnt_event_at[conn] = -10;
      abort_at[conn] = -10;
      discardable_since[conn] = -1;
      eligible_since[conn] = -1;
      done_at[conn] = -1;
      done_good[conn] = 1'b0;
      resend_until[conn] = -1;
      others_since[conn] = 0;
      hosts_since[conn] = 0;
    end
    previous = model;
    earlier = model;
    shown_before = shown;
    resend_before = '0;
    for (int index = 0; index < VERDICTS; index++) begin
      table_state[index] = VERDICT_FREE;
      table_done[index]  = 1'b0;
      table_owner[index] = -1;
    end
    table_before = table_state;
    seen_grant = 1'b0;
    seen_discard = 1'b0;
    seen_rollback = 1'b0;
    arriving = '{default: 0};
    grant_valid_before = 1'b0;
    grant_ready_before = 1'b0;
    can_load_before = 1'b1;
    host_before = 0;
    host_in_grant_before = 1'b0;
    last_load_host = 1'b0;
    summary_before = 1'b0;
    rst_n = 1'b1;
    engine_on = 1'b1;
    @(cycle_begin);
  endtask

  // Opens every connection with sequence numbers close to the wrap and a peer window.
  task automatic open_all(int window = 4096, int scale = 0);
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (model[conn].established) continue;
      open_connection(conn, 32'hFFFF_F000 + 32'($urandom_range(0, 4000)),
                      32'hFFFF_F800 + 32'($urandom_range(0, 2000)), window >> scale, scale);
      step();
    end
    step();
  endtask

  // TESTS
  // Steps until the grant register loads for the connection, and returns the cycle.
  task automatic wait_grant(int conn, frame_kind_e kind, int limit, output longint at);
    at = -1;
    for (int cycles = 0; cycles < limit; cycles++) begin
      if (grant_event_valid && int'(grant_event.conn) == conn && grant_event.kind == kind) begin
        at = now;
        return;
      end
      step();
    end
    fail($sformatf("no grant of kind %0d for connection %0d within %0d cycles", kind, conn, limit));
  endtask

  // Steps until the next frame end of the connection has been seen.
  task automatic wait_frame_done(int conn, int limit, output bit good);
    longint last = done_at[conn];
    good = 1'b0;
    for (int cycles = 0; cycles < limit; cycles++) begin
      step();
      if (done_at[conn] != last) begin
        good = done_good[conn];
        return;
      end
    end
    fail($sformatf("no frame end of connection %0d within %0d cycles", conn, limit));
  endtask

  function automatic void expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endfunction

  // A message on an idle engine is arbitrated in the cycle after its first beat, so the grant
  // register is valid in cycle 2; the start rule delays longer and speculative messages.
  task automatic test_grant_timing();
    longint start;
    longint at;
    int id;
    ideal_mac  = 1'b1;
    head_delay = 0;
    open_all();

    start = now;
    id = start_message(0, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1);
    wait_grant(0, FRAME_MESSAGE, 20, at);
    expect_equal("grant cycle of a 64-byte message", at - start, 2);
    expect_equal("its sequence number", longint'(grant.seq), longint'(previous[0].gnt));
    drain();

    start = now;
    id = start_message(1, 64, 1'b1, 1'b1, 0, 0, VERDICT_LATENCY, 1'b1);
    wait_grant(1, FRAME_MESSAGE, 20, at);
    expect_equal("grant cycle of a speculative 64-byte message", at - start, 4);
    expect_equal("its speculative flag", grant.spec, 1);
    drain();

    // The end event in the arbitration cycle completes the grant
    start = now;
    id = start_message(2, 16, 1'b0, 1'b1, 0, 0, 1, 1'b1);
    wait_grant(2, FRAME_MESSAGE, 20, at);
    expect_equal("grant cycle of a 16-byte message", at - start, 2);
    expect_equal("its complete flag", grant.complete, 1);
    expect_equal("its payload sum", grant.sum, messages[id].sum);
    drain();

    // A 256-byte message is granted before its last beat
    start = now;
    id = start_message(3, 256, 1'b0, 1'b1, 0, 0, 1, 1'b1);
    wait_grant(3, FRAME_MESSAGE, 40, at);
    expect_equal("grant cycle of a 256-byte message", at - start, 14);
    expect_equal("its complete flag", grant.complete, 0);
    drain();
    ideal_mac  = 1'b0;
    head_delay = 2;
  endtask

  // Four messages of one connection leave back to back on an idle MAC, each with the next
  // sequence number.
  task automatic test_back_to_back();
    longint at;
    int first_frame;
    logic [31:0] base;
    ideal_mac  = 1'b1;
    head_delay = 0;
    open_all();
    drain();
    base = model[0].gnt;
    first_frame = frame_log.size();
    for (int index = 0; index < 4; index++) begin
      void'(start_message(0, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
      steps(4);
    end
    drain();
    expect_equal("frames of the burst", frame_log.size() - first_frame, 4);
    for (int index = 0; index < 4 && first_frame + index < frame_log.size(); index++) begin
      frame_t frame = frame_log[first_frame+index];
      expect_equal("sequence number of the burst", offset(frame.grant.seq, base), 64 * index);
      if (index > 0) begin
        expect_equal("first beat after the previous frame", frame.first_at,
                     frame_log[first_frame+index-1].last_at + 1);
      end
    end
    ideal_mac  = 1'b0;
    head_delay = 2;
  endtask

  // Late and cancelled speculative frames and messages dropped after their grant move the
  // granted pointer back.
  task automatic test_rollback();
    longint at;
    bit good;
    int late_before;
    int rollbacks_before;
    int aborts_before;
    int discards_before;
    int id;
    open_all();

    // Late verdict: aborted, sent again after the pass
    late_before = count_late;
    aborts_before = count_aborts;
    id = start_message(1, 64, 1'b1, 1'b1, 0, 0, 40, 1'b1);
    wait_grant(1, FRAME_MESSAGE, 30, at);
    wait_frame_done(1, 60, good);
    expect_equal("good end of a frame without its verdict", good, 0);
    step();
    expect_equal("late verdicts", count_late - late_before, 1);
    expect_equal("granted pointer after the abort", longint'(model[1].gnt), longint'(model[1].nxt));
    wait_grant(1, FRAME_MESSAGE, 80, at);
    wait_frame_done(1, 60, good);
    expect_equal("good end after the pass", good, 1);
    drain();

    // Cancel after the grant and before the last beat: aborted, then discarded
    discards_before = count_discards;
    id = start_message(2, 200, 1'b1, 1'b1, 0, 0, 15, 1'b0);
    wait_grant(2, FRAME_MESSAGE, 30, at);
    wait_frame_done(2, 60, good);
    expect_equal("good end of a cancelled frame", good, 0);
    drain();
    expect_equal("discards after the cancel", count_discards - discards_before, 1);

    // Dropped after the grant: rolled back at the end event
    rollbacks_before = count_rollbacks;
    id = start_message(3, 256, 1'b0, 1'b0, 15, 0, 1, 1'b1);
    wait_grant(3, FRAME_MESSAGE, 30, at);
    drain();
    expect_equal("rollbacks of a dropped message", count_rollbacks - rollbacks_before, 1);

    // Cancel and drop known before the grant: discarded without a frame
    discards_before = count_discards;
    id = start_message(0, 64, 1'b1, 1'b1, 0, 0, 1, 1'b0);
    steps(6);
    id = start_message(0, 256, 1'b0, 1'b0, 2, 0, 1, 1'b1);
    drain();
    expect_equal("discards before any frame", count_discards - discards_before, 2);
    expect_equal("aborted frames in this test", count_aborts - aborts_before, 2);
  endtask

  // The pending ACK is cleared only by a good frame end that carried the current rcv_nxt.
  task automatic test_pending_ack();
    longint at;
    bit good;
    int kept_before;
    logic [31:0] rcv;
    open_all();
    drain();

    // Data sets it, a pure ACK clears it
    rcv = model[2].rcv;
    send_summary(2, rcv, model[2].nxt, 1000, FLAGS_ACK, 100, 1'b1, 1'b1, 1'b1);
    wait_grant(2, FRAME_ACK, 20, at);
    expect_equal("acknowledgement number of the pure ACK", longint'(grant.ack),
                 longint'(rcv + 100));
    wait_frame_done(2, 30, good);
    step();
    expect_equal("pending ACK after the pure ACK", model[2].pending, 0);

    // A segment accepted while the pure ACK is held keeps it pending
    kept_before = count_pending_kept;
    hold_frames = 1'b1;
    send_summary(2, model[2].rcv, model[2].nxt, 1000, FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    wait_grant(2, FRAME_ACK, 20, at);
    steps(2);
    send_summary(2, model[2].rcv, model[2].nxt, 1000, FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    steps(3);
    hold_frames = 1'b0;
    wait_frame_done(2, 30, good);
    step();
    expect_equal("pending ACK kept by a newer segment", count_pending_kept - kept_before, 1);
    expect_equal("pending ACK after the older frame", model[2].pending, 1);
    drain();

    // An aborted frame clears nothing
    void'(start_message(4 % CONNECTIONS, 64, 1'b1, 1'b1, 0, 0, 8, 1'b0));
    wait_grant(4 % CONNECTIONS, FRAME_MESSAGE, 20, at);
    send_summary(4 % CONNECTIONS, model[4%CONNECTIONS].rcv, model[4%CONNECTIONS].nxt, 1000,
                 FLAGS_ACK, 5, 1'b1, 1'b1, 1'b1);
    wait_frame_done(4 % CONNECTIONS, 60, good);
    step();
    expect_equal("pending ACK after an aborted frame", model[4%CONNECTIONS].pending, 1);
    drain();

    // A segment whose writes meet a good frame end wins over the clear, and so does one in the
    // cycle of the frame end
    ideal_mac = 1'b1;
    for (int lead = 0; lead < 2; lead++) begin
      int cycles = 0;
      send_summary(1, model[1].rcv, model[1].nxt, 1000, FLAGS_ACK, 1, 1'b1, 1'b1, 1'b1);
      wait_grant(1, FRAME_ACK, 20, at);
      while (!(frames.size() != 0 && frames[0].offer_at == now - 1 + lead) && cycles < 40) begin
        step();
        cycles++;
      end
      send_summary(1, model[1].rcv, model[1].nxt, 1000, FLAGS_ACK, 1, 1'b1, 1'b1, 1'b1);
      steps(3);
      expect_equal("pending ACK after a segment at a frame end", model[1].pending, 1);
      drain();
    end
    ideal_mac = 1'b0;
  endtask

  // An ACK owed after an aborted frame goes ahead of a new message of the connection, and the
  // good end of the pure ACK ends it. A segment whose writes meet the abort counts, a later
  // one does not.
  task automatic test_owed_ack();
    longint at;
    bit good;
    bit message_first;
    int conn = 2 % CONNECTIONS;
    int grants_before = count_owed_grants;
    open_all();
    drain();

    // Late verdict while received data waits for an acknowledgement. The resends owed hold the
    // connection until the pass has come, so the owed ACK and the passed message are eligible
    // together.
    void'(start_message(conn, 64, 1'b1, 1'b1, 0, 0, 30, 1'b1));
    wait_grant(conn, FRAME_MESSAGE, 30, at);
    send_summary(conn, model[conn].rcv, model[conn].nxt, 1000, FLAGS_ACK, 20, 1'b1, 1'b1, 1'b1);
    wait_frame_done(conn, 60, good);
    resend_until[conn] = now + 40;
    resend_owed[conn]  = 1'b1;
    expect_equal("good end of the late frame", good, 0);
    step();
    expect_equal("ACK owed after the aborted frame", conn_view[conn].ack_owed, 1);
    while (now <= resend_until[conn]) step();
    message_first = 1'b0;
    at = -1;
    for (int cycles = 0; cycles < 40 && at < 0; cycles++) begin
      if (grant_event_valid && int'(grant_event.conn) == conn) begin
        if (grant_event.kind == FRAME_ACK) at = now;
        else message_first = 1'b1;
      end
      step();
    end
    expect_equal("pure ACK granted while owed", at >= 0, 1);
    expect_equal("message granted ahead of the owed ACK", message_first, 0);
    wait_frame_done(conn, 40, good);
    step();
    expect_equal("ACK owed after the pure ACK ended good", conn_view[conn].ack_owed, 0);
    drain();
    expect_equal("owed ACKs granted", count_owed_grants - grants_before, 1);

    // Aborted without a pending ACK: nothing owed
    void'(start_message(conn, 64, 1'b1, 1'b1, 0, 0, 10, 1'b0));
    wait_frame_done(conn, 60, good);
    step();
    expect_equal("ACK owed after an abort with nothing pending", conn_view[conn].ack_owed, 0);
    drain();

    // A segment written in the cycle of the abort makes the ACK owed, one a cycle later not
    ideal_mac = 1'b1;
    for (int lead = 0; lead < 2; lead++) begin
      int cycles = 0;
      void'(start_message(conn, 64, 1'b1, 1'b1, 0, 0, 10, 1'b0));
      wait_grant(conn, FRAME_MESSAGE, 30, at);
      while (!(frames.size() != 0 && frames[0].offer_at == now - 1 + lead) && cycles < 40) begin
        step();
        cycles++;
      end
      send_summary(conn, model[conn].rcv, model[conn].nxt, 1000, FLAGS_ACK, 1, 1'b1, 1'b1, 1'b1);
      steps(3);
      expect_equal($sformatf("ACK owed after a segment %0d cycles from the abort", 1 - lead),
                   conn_view[conn].ack_owed, lead);
      drain();
    end
    ideal_mac = 1'b0;
  endtask

  // Resends owed hold the connection's new messages and pure ACKs, while other connections
  // are served. The held message is granted in the first cycle after the flag drops.
  task automatic test_resend_owed();
    longint at;
    int conn = 1;
    int other = 3 % CONNECTIONS;
    bit held_granted = 1'b0;
    bit other_granted = 1'b0;
    open_all();
    drain();
    resend_until[conn] = now + 60;
    resend_owed[conn]  = 1'b1;
    void'(start_message(conn, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    send_summary(conn, model[conn].rcv, model[conn].nxt, 1000, FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    steps(6);
    void'(start_message(other, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    while (now <= resend_until[conn]) begin
      if (grant_event_valid && int'(grant_event.conn) == conn) held_granted = 1'b1;
      if (grant_event_valid && int'(grant_event.conn) == other) other_granted = 1'b1;
      step();
    end
    expect_equal("frames of a connection granted while resends are owed", held_granted, 0);
    expect_equal("another connection granted meanwhile", other_granted, 1);
    wait_grant(conn, FRAME_MESSAGE, 10, at);
    checks++;
    if (at - resend_until[conn] > 2) begin
      fail($sformatf(
           "held message granted %0d cycles after the flag dropped", at - resend_until[conn] - 1));
    end
    drain();
  endtask

  // A connection with an unresolved frame is not granted, pure ACKs included; others are.
  task automatic test_unresolved();
    longint at;
    longint done_at;
    bit good;
    int waits_before = count_spec_waits;
    int id;
    open_all();
    drain();

    // Speculative frame whose verdict comes before its last beat; a message and a pending
    // ACK of the connection wait, another connection is served
    void'(start_message(3, 64, 1'b1, 1'b1, 0, 0, 9, 1'b1));
    steps(4);
    void'(start_message(3, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    steps(4);
    void'(start_message(0, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    send_summary(3, model[3].rcv, model[3].nxt, 1000, FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    wait_frame_done(3, 60, good);
    done_at = now;
    wait_grant(3, FRAME_MESSAGE, 40, at);
    checks++;
    if (at <= done_at) fail("message granted before the speculative frame ended");
    drain();
    expect_equal("speculative frames granted unresolved", count_spec_waits - waits_before, 1);

    // Frame granted before its message end; a pending ACK waits for the end event
    id = start_message(5 % CONNECTIONS, 256, 1'b0, 1'b1, 0, 0, 1, 1'b1);
    steps(2);
    send_summary(5 % CONNECTIONS, model[5%CONNECTIONS].rcv, model[5%CONNECTIONS].nxt, 1000,
                 FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    drain();
    checks++;
    if (!(messages[id].granted_at >= 0 && messages[id].granted_at < messages[id].end_at)) begin
      fail("256-byte message not granted before its end event");
    end
  endtask

  // Waits until every message and frame is done, with no segment from the peer.
  task automatic finish_frames(int limit = 2000);
    int cycles = 0;
    bit busy = 1'b1;
    while (busy && cycles < limit) begin
      busy = frames.size() != 0 || grant_valid || in_progress_end >= now;
      for (int index = 0; index < CONNECTIONS; index++) busy |= order[index].size() != 0;
      step();
      cycles++;
    end
    if (busy) fail("frames did not finish");
  endtask

  // ACK and window processing across the sequence wrap
  task automatic test_ack_window();
    int conn = 4 % CONNECTIONS;
    logic [31:0] una;
    longint at;
    int wraps_before = count_wraps;
    int updates_before;
    ideal_mac = 1'b1;
    open_connection(conn, 32'hFFFF_FFC0, 32'hFFFF_FFF8, 4096 >> 3, 3);
    steps(2);
    for (int index = 0; index < 3; index++) begin
      void'(start_message(conn, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
      steps(4);
    end
    finish_frames();
    una = model[conn].una;
    expect_equal("bytes sent across the wrap", offset(model[conn].nxt, una), 192);

    // Partial, duplicate, above snd_nxt and old ACKs
    send_summary(conn, model[conn].rcv, una + 100, 512, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("snd_una after a partial ACK", offset(model[conn].una, una), 100);
    send_summary(conn, model[conn].rcv, una + 100, 512, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    send_summary(conn, model[conn].rcv, model[conn].nxt + 1, 512, FLAGS_ACK, 30, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("pending ACK after an ACK above snd_nxt", model[conn].pending, 1);
    drain();
    send_summary(conn, model[conn].rcv, una - 5, 512, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    send_summary(conn, model[conn].rcv, model[conn].nxt, 512, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("snd_una after the full ACK", longint'(model[conn].una),
                 longint'(model[conn].nxt));
    checks++;
    if (count_wraps == wraps_before) fail("no ACK crossed the sequence wrap");

    // An ACK that advances snd_una brings its window, even from a segment older than SND.WL1
    void'(start_message(conn, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    finish_frames();
    una = model[conn].wl1;
    send_summary(conn, una + 100, model[conn].una, 50, FLAGS_ACK, 10, 1'b1, 1'b1, 1'b1);
    steps(2);
    send_summary(conn, una, model[conn].nxt, 2, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("window from an advancing ACK of an older segment", longint'(model[conn].wnd), 16);
    drain();

    // Older segments leave the window alone; a zero window holds the next message
    updates_before = count_window_updates;
    send_summary(conn, model[conn].wl1 - 1, model[conn].nxt, 1, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    send_summary(conn, model[conn].wl1, model[conn].wl2 - 1, 2, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("window updates from older segments", count_window_updates - updates_before, 0);
    send_summary(conn, model[conn].wl1, model[conn].wl2, 0, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("window after a zero window", longint'(model[conn].wnd), 0);
    void'(start_message(conn, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    steps(30);
    expect_equal("messages granted into a zero window", longint'(model[conn].gnt),
                 longint'(model[conn].nxt));
    una = model[conn].nxt;
    send_summary(conn, model[conn].wl1, model[conn].wl2, 8, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("window of eight scaled units", longint'(model[conn].wnd), 64);
    drain();
    expect_equal("bytes sent once the window opened", offset(model[conn].nxt, una), 64);
    ideal_mac = 1'b0;
  endtask

  // Every receive outcome (in order, trimmed, old, out of order, empty, keepalive, dropped
  // for room, errors, a RST outside the window and a SYN), with rcv_nxt across the wrap
  task automatic test_receive_table();
    int conn = 5 % CONNECTIONS;
    logic [31:0] rcv;
    int delivered_before = count_deliver;
    int trimmed_before = count_trim;
    int old_before = count_old;
    int order_before = count_out_of_order;
    open_connection(conn, 32'h1000_0000, 32'hFFFF_FFF0, 4096, 0);
    steps(2);

    rcv = model[conn].rcv;
    send_summary(conn, rcv, model[conn].nxt, 4096, FLAGS_ACK, 100, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("rcv_nxt after an in-order segment", offset(model[conn].rcv, rcv), 100);
    expect_equal("decision bytes", decision.bytes, 100);
    drain();

    rcv = model[conn].rcv;
    send_summary(conn, rcv - 30, model[conn].nxt, 4096, FLAGS_ACK, 50, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("skip of a trimmed segment", decision.skip, 30);
    expect_equal("bytes of a trimmed segment", decision.bytes, 20);
    expect_equal("rcv_nxt after a trimmed segment", offset(model[conn].rcv, rcv), 20);
    drain();

    rcv = model[conn].rcv;
    send_summary(conn, rcv - 50, model[conn].nxt, 4096, FLAGS_ACK, 50, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("delivery of a wholly old segment", decision.deliver, 0);
    send_summary(conn, rcv + 10, model[conn].nxt, 4096, FLAGS_ACK, 50, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("delivery of an out-of-order segment", decision.deliver, 0);
    expect_equal("pending ACK after an out-of-order segment", model[conn].pending, 1);
    drain();

    // A segment without data at rcv_nxt leaves the pending ACK clear; a keepalive sets it
    send_summary(conn, model[conn].rcv, model[conn].nxt, 4096, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("pending ACK after an empty segment at rcv_nxt", model[conn].pending, 0);
    send_summary(conn, model[conn].rcv - 1, model[conn].nxt, 4096, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
    steps(2);
    expect_equal("pending ACK after a keepalive", model[conn].pending, 1);
    drain();

    // Dropped for room: nothing delivered, pending set; errors, SYN and RST: no effect
    rcv = model[conn].rcv;
    send_summary(conn, rcv, model[conn].nxt, 4096, FLAGS_ACK, 40, 1'b1, 1'b1, 1'b0);
    steps(2);
    expect_equal("rcv_nxt after a segment dropped for room", offset(model[conn].rcv, rcv), 0);
    expect_equal("pending ACK after a segment dropped for room", model[conn].pending, 1);
    drain();
    send_summary(conn, rcv, model[conn].nxt, 4096, FLAGS_ACK, 40, 1'b0, 1'b1, 1'b1);
    steps(2);
    send_summary(conn, rcv, model[conn].nxt, 4096, FLAGS_ACK, 40, 1'b1, 1'b0, 1'b1);
    steps(2);
    send_summary(conn, rcv - 1, model[conn].nxt, 4096, FLAGS_ACK | 8'(1 << TCP_RST), 40, 1'b1, 1'b1,
                 1'b1);
    steps(2);
    expect_equal("rcv_nxt after bad segments and a RST outside the window", offset(
                 model[conn].rcv, rcv), 0);
    expect_equal("pending ACK after bad segments and a RST outside the window", model[conn].pending,
                 0);
    send_summary(conn, rcv, model[conn].nxt, 4096, FLAGS_ACK | 8'(1 << TCP_SYN), 40, 1'b1, 1'b1,
                 1'b1);
    steps(2);
    expect_equal("rcv_nxt after a SYN", offset(model[conn].rcv, rcv), 0);
    expect_equal("pending ACK after a SYN", model[conn].pending, 1);
    expect_equal("delivered segments", count_deliver - delivered_before, 2);
    expect_equal("trimmed segments", count_trim - trimmed_before, 1);
    expect_equal("old segments", count_old - old_before, 1);
    expect_equal("out-of-order segments", count_out_of_order - order_before, 1);
    drain();
  endtask

  // Every connection always has a message and a host frame always waits: the grants take
  // turns, no connection is passed over, and no frame waits longer than the stated bound.
  task automatic test_fairness(int cycles, bit check);
    int grants_before[CONNECTIONS];
    check_wait = check;
    ideal_mac  = 1'b1;
    head_delay = 2;
    open_all(65535 << 3, 3);
    drain();
    for (int conn = 0; conn < CONNECTIONS; conn++) grants_before[conn] = 0;
    max_wait = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      int first = $urandom_range(CONNECTIONS - 1);
      if (in_progress_end <= now) begin
        for (int offset = 0; offset < CONNECTIONS; offset++) begin
          int conn = (first + offset) % CONNECTIONS;
          if (order[conn].size() < 3) begin
            void'(start_message(conn, 256, 1'b0, 1'b1, 0, 0, 1, 1'b1));
            break;
          end
        end
      end
      if (host_frames.size() < 2 && !host_arrival) begin
        host_arrival = 1'b1;
        host_arrival_beats = LONGEST_HOST_FRAME;
      end
      if (!summary_before && cycle % 8 == 0) begin
        int conn = (cycle / 8) % CONNECTIONS;
        send_summary(conn, model[conn].rcv, model[conn].nxt, 65535, FLAGS_ACK, 0, 1'b1, 1'b1, 1'b1);
      end
      if (grant_event_valid && grant_event.kind == FRAME_MESSAGE) begin
        grants_before[int'(grant_event.conn)]++;
      end
      step();
    end
    host_frames.delete();
    drain(20000);
    $display("fairness: longest wait %0d cycles, bound %0d", max_wait, WAIT_BOUND);
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      checks++;
      if (grants_before[conn] < cycles / (CONNECTIONS * 2 * (LONGEST_HOST_FRAME + 20))) begin
        fail($sformatf("connection %0d granted %0d times", conn, grants_before[conn]));
      end
    end
    ideal_mac = 1'b0;
  endtask

  task automatic test_random(int cycles);
    open_all(8192, 1);
    random_on = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      // Light load, heavy load, back pressure and a mix, in turn
      if (cycle % 2500 == 0) begin
        case ((cycle / 2500) % 4)
          0:
          {p_message, p_summary, p_ready, p_stall, p_host, head_delay, p_drop} = {
            32'd6, 32'd8, 32'd95, 32'd10, 32'd0, 32'd0, 32'd20
          };
          1:
          {p_message, p_summary, p_ready, p_stall, p_host, head_delay, p_drop} = {
            32'd60, 32'd5, 32'd95, 32'd5, 32'd2, 32'd0, 32'd5
          };
          2:
          {p_message, p_summary, p_ready, p_stall, p_host, head_delay, p_drop} = {
            32'd20, 32'd40, 32'd30, 32'd40, 32'd2, 32'd2, 32'd5
          };
          default:
          {p_message, p_summary, p_ready, p_stall, p_host, head_delay, p_drop} = {
            32'd15, 32'd20, 32'd60, 32'd20, 32'd1, 32'd1, 32'd5
          };
        endcase
      end
      step();
    end
    random_on = 1'b0;
    drain(20000);
  endtask

  // Reset in mid-traffic, then an open and a message in the first cycles after it
  task automatic test_reset();
    longint at;
    open_all(8192, 1);
    random_on = 1'b1;
    steps(1500 + $urandom_range(500));
    random_on = 1'b0;
    reset_all();
    open_connection(0, 32'h7FFF_FFF0, 32'h0, 4096, 0);
    step();
    void'(start_message(0, 64, 1'b0, 1'b1, 0, 0, 1, 1'b1));
    wait_grant(0, FRAME_MESSAGE, 10, at);
    drain();
    open_all(8192, 1);
    random_on = 1'b1;
    steps(1500);
    random_on = 1'b0;
    drain(20000);
  endtask

  // A cancel transferred while the MAC holds the last beat of a speculative frame whose
  // verdict was not known at the first offer: the frame is late and then cancelled.
  task automatic test_late_cancel_stall();
    longint at;
    bit good;
    int late_before = count_late;
    int discards_before = count_discards;
    int id;
    open_all();
    id = start_message(1, 64, 1'b1, 1'b1, 0, 0, 100, 1'b0);
    wait_grant(1, FRAME_MESSAGE, 30, at);
    while (!(frames.size() != 0 && frames[0].id == id && frames[0].offer_at == now)) step();
    force_last_stall = 3;
    messages[id].verdict_at = now + 1;
    wait_frame_done(1, 20, good);
    drain();
    expect_equal("late verdicts of a frame cancelled during its stalled last beat",
                 count_late - late_before, 1);
    expect_equal("discards after the late cancel", count_discards - discards_before, 1);
  endtask

  initial begin
    int unsigned seed = SEED;
    int unsigned cycles = CYCLES;
    string test = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("test=%s", test));
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    message_count = 0;
    max_wait = 0;
    reset_all();
    case (test)
      "grant_timing": test_grant_timing();
      "back_to_back": test_back_to_back();
      "rollback": test_rollback();
      "pending_ack": test_pending_ack();
      "unresolved": test_unresolved();
      "ack_window": test_ack_window();
      "receive_table": test_receive_table();
      "fairness": test_fairness(int'(cycles) / 2, 1'b0);
      "worst_case_wait": test_fairness(int'(cycles) / 2, 1'b1);
      "random": test_random(int'(cycles));
      "reset": test_reset();
      "late_cancel_stall": test_late_cancel_stall();
      "owed_ack": test_owed_ack();
      "resend_owed": test_resend_owed();
      "all": begin
        test_grant_timing();
        test_back_to_back();
        test_rollback();
        test_pending_ack();
        test_unresolved();
        test_owed_ack();
        test_resend_owed();
        test_ack_window();
        test_receive_table();
        test_random(int'(cycles));
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("grants: message %0d ACK %0d host %0d; discards %0d rollbacks %0d aborts %0d late %0d",
             count_message_grants, count_ack_grants, count_host_grants, count_discards,
             count_rollbacks, count_aborts, count_late);
    $display(
        "cut-through %0d speculative waits %0d; delivered %0d trimmed %0d old %0d out of order %0d",
        count_cut_through, count_spec_waits, count_deliver, count_trim, count_old,
        count_out_of_order);
    $display(
        "ACKs advanced %0d across the wrap %0d window updates %0d; pending ACK cleared %0d kept %0d",
        count_acks_advanced, count_wraps, count_window_updates, count_pending_cleared,
        count_pending_kept);
    $display("ACKs owed %0d, granted while owed %0d; resend holds %0d", count_owed_set,
             count_owed_grants, count_resend_holds);
    if (test == "random" && (count_message_grants == 0 || count_ack_grants == 0
        || count_host_grants == 0 || count_discards == 0 || count_rollbacks == 0
        || count_aborts == 0 || count_late == 0 || count_cut_through == 0 || count_trim == 0
        || count_old == 0 || count_out_of_order == 0 || count_pending_kept == 0))
      fail("a scenario of the random test was not reached");
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
