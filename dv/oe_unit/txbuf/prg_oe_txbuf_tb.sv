// Self-checking testbench of the send buffer against a transaction model of its contract.
module prg_oe_txbuf_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096,
    parameter int unsigned SEED        = 1,
    parameter int unsigned CYCLES      = 40000
);

  localparam int REGION_WORDS = SEND_BUFFER / BEAT_BYTES;
  localparam int ROOM_WORDS = MAX_MESSAGE_BEATS;
  localparam int READ_LATENCY = 2;  // send-buffer read latency in cycles
  localparam int TAKE_DEADLINE = 3;  // next head after a take, in cycles
  // Next head after a discard or restore. Refills share the descriptor read port with the
  // retransmission walks, taking turns with them.
  localparam int RELOAD_SLACK = 3 * CONNECTIONS + 8;
  localparam int RETX_FIRST = 4;  // retransmission head after a start or a take, idle buffer
  localparam int RETX_SLACK = 4 * DESCRIPTORS + 4 * CONNECTIONS;  // any retransmission head
  localparam int DISCARD_DEADLINE = CONNECTIONS + 4;  // close to its count on the events
  localparam int RELEASE_LAG = 6;  // cycles from an event to the release walk's effect on room
  localparam int FRAME_CYCLES = 4;  // shortest time from a grant to its frame end

  // DUT PORTS
  logic                              clk;
  logic                              rst_n;
  logic          [       TIME_W-1:0] time_count;
  logic                              start_valid;
  msg_start_t                        start;
  logic                              write_valid;
  logic          [       BEAT_W-1:0] write_data;
  logic                              end_valid;
  msg_end_t                          msg_end;
  logic          [  CONNECTIONS-1:0] room;
  msg_head_t                         head              [CONNECTIONS];
  logic                              grant_event_valid;
  grant_event_t                      grant_event;
  logic                              discard_valid;
  discard_t                          discard;
  logic                              frame_done_valid;
  frame_done_t                       frame_done;
  logic                              release_valid;
  ack_release_t                      release_bytes;
  logic                              open_valid;
  logic          [       CONN_W-1:0] open_conn;
  logic                              read_valid;
  logic          [       CONN_W-1:0] read_conn;
  logic          [WORD_OFFSET_W-1:0] read_word;
  logic          [       BEAT_W-1:0] read_data;
  logic          [        SEQ_W-1:0] open_seq;
  conn_view_t                        conn_view         [CONNECTIONS];
  logic          [  CONNECTIONS-1:0] close;
  close_reason_e                     close_reason      [CONNECTIONS];
  logic          [  CONNECTIONS-1:0] retransmit_start;
  logic          [  CONNECTIONS-1:0] retransmit_single;
  retx_head_t                        retx_head         [CONNECTIONS];
  logic          [  CONNECTIONS-1:0] resend_owed;
  logic          [  CONNECTIONS-1:0] empty;
  txbuf_events_t                     events;

  prg_oe_txbuf #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_time             (time_count),
      .i_start_valid      (start_valid),
      .i_start            (start),
      .i_write_valid      (write_valid),
      .i_write_data       (write_data),
      .i_end_valid        (end_valid),
      .i_end              (msg_end),
      .o_room             (room),
      .o_head             (head),
      .i_grant_event_valid(grant_event_valid),
      .i_grant_event      (grant_event),
      .i_discard_valid    (discard_valid),
      .i_discard          (discard),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .i_release_valid    (release_valid),
      .i_release          (release_bytes),
      .i_open_valid       (open_valid),
      .i_open_conn        (open_conn),
      .i_open_seq         (open_seq),
      .i_conn_view        (conn_view),
      .i_close            (close),
      .i_close_reason     (close_reason),
      .i_retransmit_start (retransmit_start),
      .i_retransmit_single(retransmit_single),
      .o_retx_head        (retx_head),
      .o_resend_owed      (resend_owed),
      .o_empty            (empty),
      .o_events           (events),
      .i_read_valid       (read_valid),
      .i_read_conn        (read_conn),
      .i_read_word        (read_word),
      .o_read_data        (read_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MODEL
  // Messages of a connection are kept in push order until released. The head is the oldest
  // unsent one; descriptors are numbered in push order from the last open, and payload words
  // are placed back to back from word 0 of the region, wrapping at its end.
  typedef enum int {
    UNSENT,
    TAKEN,
    SENT,
    VOID
  } status_e;

  typedef struct {
    int          desc;
    int          word_offset;
    int          length;
    bit          spec;
    int          vidx;
    int          due;
    int          sum;
    bit          complete;
    bit          dropped;
    int          generation;
    status_e     status;
    int          pushed_at;
    int unsigned seq;          // given at its good frame end
  } record_t;

  typedef struct {
    frame_kind_e  kind;
    int           conn;
    int           desc;
    int           generation;
    int           length;
    bit           spec;
    int           taken_at;
    // Payload of a retransmitted message when it was granted, which its reads must still see
    int           word_offset;
    int           words;
    int           reads_done;
    logic [127:0] data[MAX_MESSAGE_BEATS];
  } frame_t;

  // Count expected on the events for one close: the model's count, and up to the messages
  // that the model released before the close but the send buffer may not have yet
  typedef struct {
    close_reason_e reason;
    int            low;
    int            high;
    int            deadline;
  } discard_expect_t;

  record_t ring[CONNECTIONS][$];
  int pushes[CONNECTIONS];
  int next_word[CONNECTIONS];
  int generation[CONNECTIONS];
  bit established[CONNECTIONS];
  int credit[CONNECTIONS];
  int sent_bytes[CONNECTIONS];
  int acked_bytes[CONNECTIONS];
  bit unresolved[CONNECTIONS];
  int unresolved_desc[CONNECTIONS];
  int head_due_by[CONNECTIONS];  // cycle from which an unsent message must be shown
  frame_t frames[$];

  // Retransmission walk of the model: messages that ended good, below the limit, not wholly
  // acknowledged, and not before the end of the last one granted since the start
  int unsigned snd_start[CONNECTIONS];
  bit walk_on[CONNECTIONS];
  bit walk_from_set[CONNECTIONS];
  int unsigned walk_from[CONNECTIONS];
  int unsigned walk_limit[CONNECTIONS];
  int walk_serial[CONNECTIONS];  // counts starts and takes, so a late take knows its head
  int retx_flight[CONNECTIONS];
  bit closed[CONNECTIONS];
  longint retx_key[CONNECTIONS];
  int retx_since[CONNECTIONS];
  int retx_bound[CONNECTIONS];
  longint owed_since[CONNECTIONS];  // resends flagged while the model has none, from this cycle
  bit taken_last[CONNECTIONS];  // the last message to resend was taken in the previous cycle
  int unsettled_releases[CONNECTIONS];
  int activity_at[CONNECTIONS];

  // Expected head as it was checked at the start of this cycle
  bit shown_valid[CONNECTIONS];
  int unsigned shown_seq[CONNECTIONS];
  int shown_length[CONNECTIONS];
  int shown_desc[CONNECTIONS];
  longint shown_key[CONNECTIONS];
  int shown_word_offset[CONNECTIONS];
  int shown_serial[CONNECTIONS];

  // Requests of this cycle, applied to the model at its end
  bit restart_now[CONNECTIONS];
  bit restart_single[CONNECTIONS];
  bit advance_now[CONNECTIONS];
  int unsigned advance_to[CONNECTIONS];
  bit close_now[CONNECTIONS];
  close_reason_e close_now_reason[CONNECTIONS];

  // A retransmission grant that arrives one cycle after the head it took, as the scheduler's do
  bit late_take_valid;
  int late_take_conn;
  int unsigned late_take_seq;
  int late_take_serial;
  frame_t late_take_frame;

  discard_expect_t discard_expects[$];
  longint model_acked_total;
  longint model_discarded_total;
  longint dut_acked_total;
  longint dut_discarded_total;

  logic [BEAT_W-1:0] memory[CONNECTIONS][REGION_WORDS];
  int written_at[CONNECTIONS][REGION_WORDS];

  // Message in progress
  bit current_active;
  bit current_orphan;
  int current_conn;
  int current_desc;
  int current_word;
  int current_writes;  // beats still to write
  int current_end_at;
  bit current_ok;
  int current_sum;

  // Reads in flight
  typedef struct {
    bit           valid;
    logic [127:0] data;
    int           conn;
    int           word;
  } read_t;
  read_t reads[READ_LATENCY];

  int now;
  int release_settled;  // cycle after which room must match the model exactly
  int last_take;
  int errors;
  int checks;

  // Coverage of the bench
  int count_start, count_take, count_discard, count_restore, count_abandon, count_good;
  int count_multi_release, count_read, count_wrap, count_open, count_end_with_take;
  int count_end_with_load, count_orphan, count_due_late, count_room_low;
  int count_retx_start, count_retx_single, count_retx_take, count_retx_late_take;
  int count_retx_void_skip, count_retx_withdrawn, count_retx_restart, count_retx_held;
  int count_owed_lag, count_owed_last_take;
  int count_retx_read, count_close, count_close_events, count_multi_close, count_reopen;
  int count_empty_seen, count_wrap_seq;

  // KNOBS
  int p_start = 60;
  int p_take = 30;
  int p_discard = 4;
  int p_done = 40;
  int p_abort = 30;
  int p_drop = 10;
  int p_release = 20;
  int p_read = 60;
  int p_other_kind = 5;
  int p_retx = 2;
  int p_retx_take = 40;
  int long_due = 10;
  bit random_on = 1'b0;
  bit [CONNECTIONS-1:0] conn_enabled = '1;

  // Connection and word numbers are ints, of which an array index uses only the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  function automatic int words_of(int length);
    return (length + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int unsent_index(int conn);
    foreach (ring[conn][i]) begin
      if (ring[conn][i].status == UNSENT) return i;
    end
    return -1;
  endfunction

  // A message pushed in this cycle that is now the oldest unsent one is shown in the next cycle.
  function automatic int next_head_by(int conn, int otherwise);
    int index = unsent_index(conn);
    if (index >= 0 && ring[conn][index].pushed_at == now) return now + 1;
    return otherwise;
  endfunction

  function automatic int find_desc(int conn, int desc);
    foreach (ring[conn][i]) begin
      if (ring[conn][i].desc == desc) return i;
    end
    return -1;
  endfunction

  function automatic int used_words(int conn);
    int used = 0;
    foreach (ring[conn][i]) used += words_of(ring[conn][i].length);
    return used;
  endfunction

  function automatic bit model_room(int conn);
    return (REGION_WORDS - used_words(conn) >= ROOM_WORDS) && (ring[conn].size() < DESCRIPTORS);
  endfunction

  // Releases what the acknowledged bytes cover and what is void, from the oldest message on.
  // Nothing is released while a retransmission frame of the connection is in flight.
  function automatic void walk(int conn);
    int released = 0;
    if (retx_flight[conn] != 0) begin
      if (ring[conn].size() != 0 && credit[conn] >= ring[conn][0].length) count_retx_held++;
      return;
    end
    while (ring[conn].size() != 0) begin
      if (ring[conn][0].status == VOID) begin
        void'(ring[conn].pop_front());
      end else if (ring[conn][0].status == SENT && credit[conn] >= ring[conn][0].length) begin
        credit[conn] -= ring[conn][0].length;
        void'(ring[conn].pop_front());
        model_acked_total++;
        unsettled_releases[conn]++;
      end else begin
        break;
      end
      released++;
    end
    if (released != 0) begin
      if (release_settled < now + RELEASE_LAG) release_settled = now + RELEASE_LAG;
      release_settled += released;
    end
    if (released > 1) count_multi_release++;
  endfunction

  // Modulo 2^32 order
  function automatic bit seq_before(int unsigned a, int unsigned b);
    return int'(a - b) < 0;
  endfunction

  function automatic int unsigned snd_una(int conn);
    return snd_start[conn] + int'(acked_bytes[conn]);
  endfunction

  function automatic int unsigned snd_nxt(int conn);
    return snd_start[conn] + int'(sent_bytes[conn]);
  endfunction

  function automatic void update_view(int conn);
    conn_view[conn].snd_una = snd_una(conn);
    conn_view[conn].snd_nxt = snd_nxt(conn);
    conn_view[conn].snd_gnt = snd_nxt(conn);
  endfunction

  // The message the retransmission head must show, as an index into the ring, or -1
  // An ACK at or past the limit leaves nothing to resend, and withdraws a fast retransmission.
  function automatic int expected_retx(int conn);
    if (!walk_on[conn]) return -1;
    if (!seq_before(snd_una(conn), walk_limit[conn])) return -1;
    foreach (ring[conn][i]) begin
      if (ring[conn][i].status == VOID) continue;
      if (ring[conn][i].status != SENT) return -1;
      if (!seq_before(ring[conn][i].seq, walk_limit[conn])) return -1;
      if (walk_from_set[conn] && seq_before(ring[conn][i].seq, walk_from[conn])) continue;
      if (!seq_before(snd_una(conn), ring[conn][i].seq + ring[conn][i].length)) continue;
      return i;
    end
    return -1;
  endfunction

  // Accepted messages held: ended ok, not void, not released
  function automatic int held_accepted(int conn);
    int count = 0;
    foreach (ring[conn][i]) begin
      if (ring[conn][i].status != VOID && ring[conn][i].complete && !ring[conn][i].dropped) begin
        count++;
      end
    end
    return count;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CHECKS
  task automatic check_retransmission(int conn);
    int index = expected_retx(conn);
    longint key = -1;
    if (index >= 0) key = longint'(ring[conn][index].seq) + (longint'(walk_serial[conn]) << 32);
    if (key != retx_key[conn]) begin
      retx_key[conn]   = key;
      retx_since[conn] = now;
    end
    shown_valid[conn]  = index >= 0 && retx_head[conn].valid;
    shown_serial[conn] = walk_serial[conn];
    checks++;
    if (retx_head[conn].valid) begin
      if (index < 0) begin
        fail($sformatf(
             "connection %0d shows retransmission seq %h, none expected", conn, retx_head[conn].seq
             ));
      end else begin
        record_t expected = ring[conn][index];
        shown_seq[conn] = expected.seq;
        shown_length[conn] = expected.length;
        shown_desc[conn] = expected.desc;
        shown_word_offset[conn] = expected.word_offset;
        if (index > 0 && ring[conn][index-1].status == VOID && key != shown_key[conn]) begin
          count_retx_void_skip++;
        end
        shown_key[conn] = key;
        if (retx_head[conn].desc != DESC_INDEX_W'(expected.desc)
            || retx_head[conn].word_offset != WORD_OFFSET_W'(expected.word_offset)
            || retx_head[conn].length != LENGTH_W'(expected.length)
            || retx_head[conn].sum != SUM_W'(expected.sum)
            || retx_head[conn].seq != SEQ_W'(expected.seq)
            || retx_head[conn].generation != GENERATION_W'(expected.generation)) begin
          fail($sformatf(
               "connection %0d retransmission desc %0d offset %0d length %0d sum %h seq %h, expected desc %0d offset %0d length %0d sum %h seq %h",
               conn,
               retx_head[conn].desc,
               retx_head[conn].word_offset,
               retx_head[conn].length,
               retx_head[conn].sum,
               retx_head[conn].seq,
               expected.desc,
               expected.word_offset,
               expected.length,
               16'(expected.sum),
               expected.seq
               ));
        end
      end
    end else if (index >= 0 && now > retx_since[conn] + retx_bound[conn]) begin
      fail($sformatf(
           "connection %0d shows no retransmission of seq %h since cycle %0d",
           conn,
           ring[conn][index].seq,
           retx_since[conn]
           ));
      retx_since[conn] = now;
    end

    // Resends owed: flagged while the model has a message to resend, and no longer than the
    // walk takes to find that none is left. The take of the last one ends the flag at once.
    checks++;
    if (index >= 0 && !resend_owed[conn]) begin
      fail($sformatf(
           "connection %0d owes the resend of seq %h without the flag", conn, ring[conn][index].seq
           ));
    end
    if (index < 0 && resend_owed[conn]) begin
      if (owed_since[conn] < 0) owed_since[conn] = now;
      if (taken_last[conn]) begin
        fail($sformatf("connection %0d flags resends after the take of the last one", conn));
      end
      if (now > owed_since[conn] + retx_bound[conn]) begin
        fail($sformatf(
             "connection %0d flags resends with none left since cycle %0d", conn, owed_since[conn]
             ));
        owed_since[conn] = now;
      end
      count_owed_lag++;
    end else begin
      owed_since[conn] = -1;
    end
    if (taken_last[conn]) count_owed_last_take++;
  endtask

  // Empty may lag the model, which releases at once, but never leads it.
  task automatic check_empty(int conn);
    bit model_empty = ring[conn].size() == 0 && !(current_active && current_conn == conn);
    checks++;
    if (empty[conn] && !model_empty) begin
      fail($sformatf("connection %0d empty with %0d messages held", conn, ring[conn].size()));
    end
    if (!empty[conn] && model_empty && now > release_settled + 2 && now > activity_at[conn] + 3
        && retx_flight[conn] == 0) begin
      fail($sformatf("connection %0d not empty", conn));
    end
    if (empty[conn] && ring[conn].size() == 0 && activity_at[conn] > 0) count_empty_seen++;
  endtask

  task automatic check_events();
    dut_acked_total += longint'(events.acked);
    if (events.discarded != '0) begin
      int found = -1;
      int count = int'(events.discarded);
      dut_discarded_total += longint'(count);
      count_close_events++;
      foreach (discard_expects[i]) begin
        if (found < 0 && discard_expects[i].reason == events.discard_reason
            && count >= discard_expects[i].low && count <= discard_expects[i].high) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("close count %0d with reason %0d not expected", count, events.discard_reason
             ));
      end else begin
        discard_expects.delete(found);
      end
    end
    for (int i = discard_expects.size() - 1; i >= 0; i--) begin
      if (now > discard_expects[i].deadline) begin
        if (discard_expects[i].low > 0) begin
          fail($sformatf(
               "close count %0d to %0d with reason %0d never came",
               discard_expects[i].low,
               discard_expects[i].high,
               discard_expects[i].reason
               ));
        end
        discard_expects.delete(i);
      end
    end
  endtask

  // Acknowledged and discarded messages add up to the model's once every release is done.
  task automatic check_totals();
    checks++;
    if (dut_acked_total + dut_discarded_total != model_acked_total + model_discarded_total
        || discard_expects.size() != 0) begin
      fail($sformatf(
           "acked %0d and discarded %0d, expected %0d and %0d in all, %0d close counts waiting",
           dut_acked_total,
           dut_discarded_total,
           model_acked_total,
           model_discarded_total,
           discard_expects.size()
           ));
    end
  endtask

  task automatic check_outputs();
    if (now > release_settled) begin
      for (int conn = 0; conn < CONNECTIONS; conn++) unsettled_releases[conn] = 0;
    end
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      int index = unsent_index(conn);
      checks++;
      if (head[conn].valid) begin
        if (index < 0) begin
          fail($sformatf("connection %0d shows a head but has no unsent message", conn));
        end else begin
          record_t expected = ring[conn][index];
          bit due = now >= expected.due;
          if (head[conn].desc != DESC_INDEX_W'(expected.desc)
              || head[conn].word_offset != WORD_OFFSET_W'(expected.word_offset)
              || head[conn].length != LENGTH_W'(expected.length)
              || head[conn].spec != expected.spec
              || head[conn].vidx != VERDICT_INDEX_W'(expected.vidx)
              || head[conn].generation != GENERATION_W'(expected.generation)
              || head[conn].complete != expected.complete
              || (expected.complete && head[conn].dropped != expected.dropped)
              || (expected.complete && !expected.dropped && head[conn].sum != SUM_W'(expected.sum)))
          begin
            fail($sformatf(
                 "connection %0d head desc %0d offset %0d length %0d complete %0d dropped %0d sum %h, expected desc %0d offset %0d length %0d complete %0d dropped %0d sum %h",
                 conn,
                 head[conn].desc,
                 head[conn].word_offset,
                 head[conn].length,
                 head[conn].complete,
                 head[conn].dropped,
                 head[conn].sum,
                 expected.desc,
                 expected.word_offset,
                 expected.length,
                 expected.complete,
                 expected.dropped,
                 16'(expected.sum)
                 ));
          end
          if (head[conn].due != due) begin
            fail($sformatf(
                 "connection %0d head due %0d, expected %0d (due cycle %0d)",
                 conn,
                 head[conn].due,
                 due,
                 expected.due
                 ));
          end
        end
      end else if (index >= 0 && now >= head_due_by[conn]) begin
        fail($sformatf("connection %0d shows no head since cycle %0d", conn, head_due_by[conn]));
      end

      if (room[conn] && !model_room(conn)) begin
        fail($sformatf(
             "connection %0d claims room with %0d words and %0d messages held",
             conn,
             used_words(
                 conn
             ),
             ring[conn].size()
             ));
      end
      if (now > release_settled && retx_flight[conn] == 0 && room[conn] != model_room(conn)) begin
        fail($sformatf("connection %0d room %0d, expected %0d", conn, room[conn], model_room(conn)
             ));
      end
      if (!room[conn]) count_room_low++;

      check_retransmission(conn);
      check_empty(conn);
    end
    check_events();

    if (reads[READ_LATENCY-1].valid) begin
      checks++;
      if (read_data !== reads[READ_LATENCY-1].data) begin
        fail($sformatf(
             "read of connection %0d word %0d gave %h, expected %h",
             reads[READ_LATENCY-1].conn,
             reads[READ_LATENCY-1].word,
             read_data,
             reads[READ_LATENCY-1].data
             ));
      end
    end
  endtask

  // STIMULUS
  task automatic idle_inputs();
    start_valid = 1'b0;
    start = '0;
    write_valid = 1'b0;
    write_data = '0;
    end_valid = 1'b0;
    msg_end = '0;
    grant_event_valid = 1'b0;
    grant_event = '0;
    discard_valid = 1'b0;
    discard = '0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    release_valid = 1'b0;
    release_bytes = '0;
    open_valid = 1'b0;
    open_conn = '0;
    read_valid = 1'b0;
    read_conn = '0;
    read_word = '0;
    open_seq = '0;
    close = '0;
    retransmit_start = '0;
    retransmit_single = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      close_reason[conn] = CLOSE_ABORT;
      restart_now[conn] = 1'b0;
      advance_now[conn] = 1'b0;
      close_now[conn] = 1'b0;
    end
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Writes the next beat of the message in progress and ends it when its plan says so.
  task automatic drive_message();
    if (!current_active || end_valid) return;
    if (current_writes > 0 && !(start_valid)) begin
      logic [BEAT_W-1:0] data = {$urandom, $urandom, $urandom, $urandom};
      write_valid = 1'b1;
      write_data = data;
      memory[current_conn][current_word] = data;
      written_at[current_conn][current_word] = now;
      current_word = (current_word + 1) % REGION_WORDS;
      current_writes--;
    end
    if (now == current_end_at) begin
      int index = current_orphan ? -1 : find_desc(current_conn, current_desc);
      activity_at[current_conn] = now;
      end_valid = 1'b1;
      msg_end.conn = CONN_W'(current_conn);
      msg_end.ok = current_ok;
      msg_end.sum = SUM_W'(current_sum);
      current_active = 1'b0;
      if (index >= 0) begin
        ring[current_conn][index].complete = 1'b1;
        ring[current_conn][index].dropped = !current_ok;
        ring[current_conn][index].sum = current_sum;
        if (grant_event_valid && grant_event.conn == CONN_W'(current_conn)) begin
          count_end_with_take++;
        end
        if (!head[current_conn].valid) count_end_with_load++;
        if (unresolved[current_conn] && unresolved_desc[current_conn] == current_desc
            && !ring[current_conn][index].spec) begin
          unresolved[current_conn] = 1'b0;
        end
      end
    end
  endtask

  // Starts a message: length 1 to 256, placed at the next word of its connection.
  task automatic begin_message(int conn, int length, bit spec, int delay, bit ok, int writes,
                               int end_after);
    record_t message;
    bit was_empty;
    if (current_active && now == current_end_at) drive_message();
    if (current_active) fail("bench started a message while another was arriving");
    was_empty = unsent_index(conn) < 0;
    message.desc = pushes[conn] % DESCRIPTORS;
    message.word_offset = next_word[conn];
    message.length = length;
    message.spec = spec;
    message.vidx = $urandom_range(VERDICTS - 1);
    message.due = now + delay;
    message.sum = 0;
    message.complete = 1'b0;
    message.dropped = 1'b0;
    message.generation = generation[conn];
    message.status = UNSENT;
    message.pushed_at = now;
    ring[conn].push_back(message);
    pushes[conn]++;
    if (next_word[conn] + words_of(length) > REGION_WORDS) count_wrap++;
    next_word[conn] = (next_word[conn] + words_of(length)) % REGION_WORDS;
    if (was_empty) head_due_by[conn] = now + 1;

    start_valid = 1'b1;
    start.conn = CONN_W'(conn);
    start.length = LENGTH_W'(length);
    start.spec = spec;
    start.vidx = VERDICT_INDEX_W'(message.vidx);
    start.due_time = TIME_W'(message.due);

    current_active = 1'b1;
    current_orphan = 1'b0;
    current_conn = conn;
    current_desc = message.desc;
    current_word = message.word_offset;
    current_ok = ok;
    current_sum = $urandom_range(32'hFFFF);
    current_end_at = now + end_after;
    activity_at[conn] = now;
    count_start++;

    // The first beat comes with the start
    begin
      logic [BEAT_W-1:0] data = {$urandom, $urandom, $urandom, $urandom};
      write_valid = 1'b1;
      write_data = data;
      memory[conn][current_word] = data;
      written_at[conn][current_word] = now;
      current_word = (current_word + 1) % REGION_WORDS;
      current_writes = writes - 1;
    end
  endtask

  task automatic random_message(int conn);
    int length;
    int beats;
    int delay;
    bit ok;
    int writes;
    int end_after;
    case ($urandom_range(
        3
    ))
      0: length = $urandom_range(1, 16);
      1: length = $urandom_range(17, 64);
      2: length = $urandom_range(1, 256);
      default: length = chance(50) ? 256 : 255;
    endcase
    beats = words_of(length);
    delay = chance(long_due) ? $urandom_range(20, 250) : $urandom_range(1, 6);
    ok = !chance(p_drop);
    if (ok) begin
      writes = beats;
      end_after = beats;
    end else begin
      writes = $urandom_range(1, beats);
      end_after = writes + $urandom_range(1);
    end
    begin_message(conn, length, chance(40), delay, ok, writes, end_after);
  endtask

  task automatic take(int conn);
    int index = unsent_index(conn);
    record_t message = ring[conn][index];
    frame_t frame;
    grant_event_valid = 1'b1;
    grant_event.kind = FRAME_MESSAGE;
    frame.kind = FRAME_MESSAGE;
    grant_event.conn = CONN_W'(conn);
    grant_event.length = LENGTH_W'(message.length);
    ring[conn][index].status = TAKEN;
    frame.conn = conn;
    frame.desc = message.desc;
    frame.generation = message.generation;
    frame.length = message.length;
    frame.spec = message.spec;
    frame.taken_at = now;
    frames.push_back(frame);
    if (message.spec || !message.complete) begin
      unresolved[conn] = 1'b1;
      unresolved_desc[conn] = message.desc;
    end
    head_due_by[conn] = next_head_by(conn, now + TAKE_DEADLINE);
    last_take = now;
    count_take++;
  endtask

  task automatic discard_head(int conn);
    int index = unsent_index(conn);
    discard_valid = 1'b1;
    discard.conn = CONN_W'(conn);
    discard.spec = ring[conn][index].spec;
    discard.vidx = VERDICT_INDEX_W'(ring[conn][index].vidx);
    discard.dropped = ring[conn][index].dropped;
    discard.generation = GENERATION_W'(ring[conn][index].generation);
    ring[conn][index].status = VOID;
    head_due_by[conn] = next_head_by(conn, now + RELOAD_SLACK);
    walk(conn);
    count_discard++;
  endtask

  // Ends the oldest frame. Its message must have ended, as the start rule guarantees.
  // A frame of a closed connection ends with the abort mark and changes nothing.
  task automatic finish_frame(bit abort);
    frame_t frame = frames[0];
    int index = frame.kind == FRAME_MESSAGE ? find_desc(frame.conn, frame.desc) : -1;
    bit current_generation = frame.generation == generation[frame.conn] && !closed[frame.conn];
    if (current_generation && index >= 0 && !ring[frame.conn][index].complete) return;
    if (now < frame.taken_at + FRAME_CYCLES) return;
    void'(frames.pop_front());
    frame_done_valid = 1'b1;
    frame_done.kind = frame.kind;
    frame_done.conn = CONN_W'(frame.conn);
    frame_done.length = LENGTH_W'(frame.length);
    frame_done.spec = frame.spec;
    frame_done.desc = DESC_INDEX_W'(frame.desc);
    frame_done.generation = GENERATION_W'(frame.generation);
    if (frame.kind == FRAME_RETRANSMIT) begin
      frame_done.good = !abort && current_generation;
      if (current_generation) begin
        retx_flight[frame.conn]--;
        walk(frame.conn);
        // Releases held behind the frame may all come now
        if (release_settled < now + RELEASE_LAG + DESCRIPTORS) begin
          release_settled = now + RELEASE_LAG + DESCRIPTORS;
        end
      end
      return;
    end
    if (!current_generation || index < 0) begin
      frame_done.good = !abort && !closed[frame.conn];
      return;
    end
    if (unresolved[frame.conn] && unresolved_desc[frame.conn] == frame.desc) begin
      unresolved[frame.conn] = 1'b0;
    end
    if (ring[frame.conn][index].dropped) begin
      frame_done.dropped = 1'b1;
      ring[frame.conn][index].status = VOID;
      walk(frame.conn);
      count_abandon++;
    end else if (frame.spec && abort) begin
      ring[frame.conn][index].status = UNSENT;
      head_due_by[frame.conn] = now + RELOAD_SLACK;
      count_restore++;
    end else begin
      frame_done.good = 1'b1;
      ring[frame.conn][index].status = SENT;
      ring[frame.conn][index].seq = snd_nxt(frame.conn);
      if (snd_nxt(frame.conn) + frame.length < snd_nxt(frame.conn)) count_wrap_seq++;
      sent_bytes[frame.conn] += frame.length;
      update_view(frame.conn);
      count_good++;
    end
  endtask

  task automatic acknowledge(int conn, int bytes);
    if (bytes <= 0 || acked_bytes[conn] + bytes > sent_bytes[conn]) begin
      fail($sformatf("bench acknowledged %0d bytes of connection %0d not sent", bytes, conn));
    end
    release_valid = 1'b1;
    release_bytes.conn = CONN_W'(conn);
    release_bytes.bytes = ACKED_W'(bytes);
    acked_bytes[conn] += bytes;
    credit[conn] += bytes;
    update_view(conn);
    walk(conn);
  endtask

  // Sequence numbers start anywhere, often just below the wrap of 2^32.
  task automatic open_connection(int conn);
    snd_start[conn] = chance(50) ? 32'hFFFF_FFFF - $urandom_range(600) : $urandom;
    open_valid = 1'b1;
    open_conn = CONN_W'(conn);
    open_seq = SEQ_W'(snd_start[conn]);
    if (closed[conn]) count_reopen++;
    closed[conn] = 1'b0;
    walk_on[conn] = 1'b0;
    retx_flight[conn] = 0;
    activity_at[conn] = now;
    ring[conn].delete();
    pushes[conn] = 0;
    next_word[conn] = 0;
    generation[conn] = (generation[conn] + 1) % (1 << GENERATION_W);
    credit[conn] = 0;
    sent_bytes[conn] = 0;
    acked_bytes[conn] = 0;
    unresolved[conn] = 1'b0;
    established[conn] = 1'b1;
    update_view(conn);
    if (current_active && current_conn == conn) begin
      current_orphan = 1'b1;
      count_orphan++;
    end
    count_open++;
  endtask

  // RETRANSMISSION AND CLOSE
  // A go-back resends up to snd_nxt, a fast retransmission the message that holds snd_una.
  // The limit is taken from the view as it stands at the end of the cycle.
  task automatic retransmit(int conn, bit single);
    retransmit_start[conn] = 1'b1;
    retransmit_single[conn] = single;
    conn_view[conn].recover = snd_nxt(conn);
    restart_now[conn] = 1'b1;
    restart_single[conn] = single;
    if (expected_retx(conn) >= 0) count_retx_restart++;
    if (single) count_retx_single++;
    count_retx_start++;
  endtask

  // The frame of the head shown at the start of this cycle, with the payload it must read
  function automatic frame_t retransmit_frame(int conn);
    frame_t frame;
    frame.kind = FRAME_RETRANSMIT;
    frame.conn = conn;
    frame.generation = generation[conn];
    frame.length = shown_length[conn];
    frame.desc = shown_desc[conn];
    frame.spec = 1'b0;
    frame.taken_at = now;
    frame.word_offset = shown_word_offset[conn];
    frame.words = words_of(frame.length);
    frame.reads_done = 0;
    for (int word = 0; word < frame.words; word++) begin
      frame.data[word] = memory[conn][(frame.word_offset+word)%REGION_WORDS];
    end
    return frame;
  endfunction

  // Takes the retransmission head shown at the start of this cycle.
  task automatic retransmit_take(int conn);
    if (!shown_valid[conn]) fail("bench took a retransmission head that was not shown");
    grant_event_valid  = 1'b1;
    grant_event.kind   = FRAME_RETRANSMIT;
    grant_event.conn   = CONN_W'(conn);
    grant_event.length = LENGTH_W'(shown_length[conn]);
    frames.push_back(retransmit_frame(conn));
    retx_flight[conn]++;
    advance_now[conn] = 1'b1;
    advance_to[conn] = shown_seq[conn] + shown_length[conn];
    last_take = now;
    count_retx_take++;
  endtask

  // Samples the head now and sends its grant event in the next cycle, as the scheduler does.
  // The walk moves on only if the head is still shown when the event arrives.
  task automatic retransmit_take_late(int conn);
    late_take_valid = 1'b1;
    late_take_conn = conn;
    late_take_seq = shown_seq[conn];
    late_take_serial = shown_serial[conn];
    late_take_frame = retransmit_frame(conn);
    last_take = now + 1;
  endtask

  task automatic late_take_event();
    int conn = late_take_conn;
    late_take_valid = 1'b0;
    if (grant_event_valid || !conn_enabled[conn] || closed[conn] || open_valid) return;
    grant_event_valid = 1'b1;
    grant_event.kind = FRAME_RETRANSMIT;
    grant_event.conn = CONN_W'(conn);
    grant_event.length = LENGTH_W'(late_take_frame.length);
    late_take_frame.taken_at = now;
    frames.push_back(late_take_frame);
    retx_flight[conn]++;
    if (shown_valid[conn] && shown_serial[conn] == late_take_serial
        && shown_seq[conn] == late_take_seq) begin
      advance_now[conn] = 1'b1;
      advance_to[conn]  = late_take_seq + late_take_frame.length;
    end else begin
      count_retx_withdrawn++;
    end
    count_retx_late_take++;
  endtask

  task automatic close_connection(int conn, close_reason_e reason);
    close[conn] = 1'b1;
    close_reason[conn] = reason;
    close_now[conn] = 1'b1;
    close_now_reason[conn] = reason;
    established[conn] = 1'b0;
  endtask

  // Applies the requests of the cycle once every input of it is in place.
  task automatic finish_cycle();
    int closes = 0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (restart_now[conn]) begin
        walk_on[conn] = 1'b1;
        walk_from_set[conn] = 1'b0;
        walk_limit[conn] = restart_single[conn] ? snd_una(conn) + 1 : snd_nxt(conn);
        walk_serial[conn]++;
        retx_bound[conn] = retransmit_bound(conn);
      end else if (advance_now[conn]) begin
        walk_from_set[conn] = 1'b1;
        walk_from[conn] = advance_to[conn];
        walk_serial[conn]++;
        retx_bound[conn] = retransmit_bound(conn);
      end
      taken_last[conn] = advance_now[conn] && !restart_now[conn] && !close_now[conn]
          && expected_retx(conn) < 0;
      if (close_now[conn]) begin
        discard_expect_t expectation;
        expectation.reason = close_now_reason[conn];
        expectation.low = held_accepted(conn);
        expectation.high = expectation.low + unsettled_releases[conn];
        expectation.deadline = now + DISCARD_DEADLINE;
        discard_expects.push_back(expectation);
        model_discarded_total += expectation.low;
        if (expectation.low != 0) count_close++;
        closes++;
        ring[conn].delete();
        pushes[conn] = 0;
        next_word[conn] = 0;
        credit[conn] = 0;
        unresolved[conn] = 1'b0;
        walk_on[conn] = 1'b0;
        retx_flight[conn] = 0;
        closed[conn] = 1'b1;
        activity_at[conn] = now;
        if (current_active && current_conn == conn) begin
          current_orphan = 1'b1;
          current_ok = 1'b0;
          count_orphan++;
        end
      end
    end
    if (closes > 1) count_multi_close++;
  endtask

  // Cycles the walk may take to show a head: three per message it passes, plus turns at the
  // read port
  function automatic int retransmit_bound(int conn);
    return 3 * ring[conn].size() + 2 * CONNECTIONS + RETX_FIRST + 4;
  endfunction

  task automatic retransmit_read();
    foreach (frames[i]) begin
      if (frames[i].kind == FRAME_RETRANSMIT && frames[i].generation == generation[frames[i].conn]
          && !closed[frames[i].conn] && frames[i].reads_done < frames[i].words) begin
        int conn = frames[i].conn;
        int word = (frames[i].word_offset + frames[i].reads_done) % REGION_WORDS;
        if (written_at[conn][word] > now - READ_LATENCY) return;
        read_valid = 1'b1;
        read_conn = CONN_W'(conn);
        read_word = WORD_OFFSET_W'(word);
        reads[0].valid = 1'b1;
        reads[0].data = frames[i].data[frames[i].reads_done];
        reads[0].conn = conn;
        reads[0].word = word;
        frames[i].reads_done++;
        count_retx_read++;
        return;
      end
    end
  endtask

  task automatic random_read();
    int conn = $urandom_range(CONNECTIONS - 1);
    int word = $urandom_range(REGION_WORDS - 1);
    if (written_at[conn][word] < 0 || written_at[conn][word] > now - READ_LATENCY) return;
    read_valid = 1'b1;
    read_conn = CONN_W'(conn);
    read_word = WORD_OFFSET_W'(word + REGION_WORDS * $urandom_range(1));  // the region wraps
    reads[0].valid = 1'b1;
    reads[0].data = memory[conn][word];
    reads[0].conn = conn;
    reads[0].word = word;
    count_read++;
  endtask

  // Random traffic for one cycle, after any directed inputs of the cycle are in place.
  task automatic random_cycle();
    int first = $urandom_range(CONNECTIONS - 1);

    if (late_take_valid) late_take_event();

    // Message input
    if (!start_valid && (!current_active || now == current_end_at) && chance(p_start)) begin
      for (int offset = 0; offset < CONNECTIONS; offset++) begin
        int conn = (first + offset) % CONNECTIONS;
        if (established[conn] && conn_enabled[conn] && room[conn]) begin
          random_message(conn);
          break;
        end
      end
    end

    // Scheduler: takes at most one frame in four cycles, a retransmission first, discards at
    // any time
    if (!grant_event_valid && !late_take_valid && now >= last_take + 4 && chance(p_retx_take)) begin
      for (int offset = 0; offset < CONNECTIONS; offset++) begin
        int conn = (first + offset) % CONNECTIONS;
        if (shown_valid[conn] && conn_enabled[conn] && !close[conn]) begin
          if (chance(30)) retransmit_take_late(conn);
          else retransmit_take(conn);
          break;
        end
      end
    end
    if (!grant_event_valid && now >= last_take + 4 && chance(p_take)) begin
      for (int offset = 0; offset < CONNECTIONS; offset++) begin
        int conn = (first + offset) % CONNECTIONS;
        if (head[conn].valid && conn_enabled[conn] && !unresolved[conn] && !close[conn]) begin
          take(conn);
          break;
        end
      end
    end else if (!grant_event_valid && chance(p_other_kind)) begin
      grant_event_valid = 1'b1;
      grant_event.kind  = FRAME_ACK;
      grant_event.conn  = CONN_W'($urandom_range(CONNECTIONS - 1));
    end
    if (!discard_valid && chance(p_discard)) begin
      int conn = $urandom_range(CONNECTIONS - 1);
      if (head[conn].valid && conn_enabled[conn]
          && !(grant_event_valid && grant_event.conn == CONN_W'(conn))) begin
        discard_head(conn);
      end
    end

    // Frame builder
    if (!frame_done_valid && frames.size() != 0 && chance(p_done)) begin
      finish_frame(chance(p_abort));
    end else if (!frame_done_valid && chance(p_other_kind)) begin
      frame_done_valid = 1'b1;
      frame_done.kind  = FRAME_ACK;
      frame_done.conn  = CONN_W'($urandom_range(CONNECTIONS - 1));
      frame_done.good  = 1'b1;
    end
    if (!read_valid && chance(50)) retransmit_read();
    if (!read_valid && chance(p_read)) random_read();

    // Acknowledgements: part of a message, whole messages or all that was sent
    if (!release_valid && chance(p_release)) begin
      int conn = $urandom_range(CONNECTIONS - 1);
      int outstanding = sent_bytes[conn] - acked_bytes[conn];
      if (outstanding > 0 && conn_enabled[conn] && established[conn]) begin
        acknowledge(conn, chance(50) ? int'(outstanding) : $urandom_range(1, int'(outstanding)));
      end
    end

    // Timer expiries and third duplicate ACKs, only with data outstanding
    if (chance(p_retx)) begin
      int conn = $urandom_range(CONNECTIONS - 1);
      if (established[conn] && conn_enabled[conn] && sent_bytes[conn] != acked_bytes[conn]
          && !(release_valid && release_bytes.conn == CONN_W'(conn))) begin
        retransmit(conn, chance(30));
      end
    end
  endtask

  // CYCLE ENGINE
  // Every cycle the outputs are checked, then the directed sequence sets its inputs, then the
  // message in progress and the random traffic add theirs. Keeping this in one process keeps
  // the per-cycle code in one place.
  event cycle_begin;
  bit   engine_on = 1'b0;

  always begin
    @(posedge clk);
    if (engine_on) begin
      #1;
      now++;
      time_count = TIME_W'(now);
      #1;
      check_outputs();
      for (int stage = READ_LATENCY - 1; stage > 0; stage--) reads[stage] = reads[stage-1];
      reads[0].valid = 1'b0;
      idle_inputs();
      ->cycle_begin;
      #1;
      drive_message();
      if (random_on) random_cycle();
      finish_cycle();
    end
  end

  task automatic step();
    @(cycle_begin);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic wait_head(int conn, int limit);
    for (int wait_cycles = 0; wait_cycles < limit && !head[conn].valid; wait_cycles++) step();
    if (!head[conn].valid) fail($sformatf("connection %0d head never came", conn));
  endtask

  task automatic finish_message();
    while (current_active) step();
  endtask

  // Ends the oldest frame as soon as the rules allow it.
  task automatic end_frame(bit abort);
    finish_frame(abort);
    while (!frame_done_valid) begin
      step();
      finish_frame(abort);
    end
  endtask

  task automatic finish_frames();
    while (frames.size() != 0) begin
      end_frame(1'b0);
      step();
    end
  endtask

  // Reset, with room checked low in every reset cycle. With first_access a message starts in
  // the first cycle after reset.
  task automatic reset_all(bit first_access);
    engine_on = 1'b0;
    random_on = 1'b0;
    current_active = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    now = 0;
    time_count = '0;
    release_settled = 0;
    last_take = -100;
    frames.delete();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      ring[conn].delete();
      pushes[conn] = 0;
      next_word[conn] = 0;
      generation[conn] = 0;
      established[conn] = 1'b0;
      credit[conn] = 0;
      sent_bytes[conn] = 0;
      acked_bytes[conn] = 0;
      unresolved[conn] = 1'b0;
      head_due_by[conn] = 0;
      for (int word = 0; word < REGION_WORDS; word++) written_at[conn][word] = -1;
      snd_start[conn] = 0;
      walk_on[conn] = 1'b0;
      walk_serial[conn] = 0;
      retx_flight[conn] = 0;
      closed[conn] = 1'b0;
      retx_key[conn] = -1;
      retx_since[conn] = 0;
      retx_bound[conn] = RETX_SLACK;
      owed_since[conn] = -1;
      taken_last[conn] = 1'b0;
      unsettled_releases[conn] = 0;
      activity_at[conn] = 0;
      shown_valid[conn] = 1'b0;
      conn_view[conn] = '0;
    end
    late_take_valid = 1'b0;
    discard_expects.delete();
    model_acked_total = 0;
    model_discarded_total = 0;
    dut_acked_total = 0;
    dut_discarded_total = 0;
    foreach (reads[stage]) reads[stage].valid = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (room != '0) fail("room shown in reset");
    end
    rst_n = 1'b1;
    if (first_access) begin_message(0, 20, 1'b0, 1, 1'b1, 2, 2);
    engine_on = 1'b1;
    @(cycle_begin);
  endtask

  task automatic open_all();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      open_connection(conn);
      step();
    end
  endtask

  // Drains every connection: no new messages, every head sent, every byte acknowledged.
  task automatic drain();
    int cycles = 0;
    bit busy = 1'b1;
    int saved_start = p_start;
    int saved_abort = p_abort;
    int saved_take = p_take;
    int saved_retx = p_retx;
    bit saved_random = random_on;
    p_start = 0;
    p_abort = 0;
    p_take = 60;
    p_retx = 0;
    random_on = 1'b1;
    while (busy && cycles < 20000) begin
      busy = current_active || frames.size() != 0 || late_take_valid;
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        if (ring[conn].size() != 0) busy = 1'b1;
        if (established[conn] && sent_bytes[conn] != acked_bytes[conn] && !release_valid) begin
          acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
        end
      end
      step();
      cycles++;
    end
    if (busy) fail("drain did not finish");
    steps(RELEASE_LAG + 8);
    while (now <= release_settled + 4) step();
    check_totals();
    p_start = saved_start;
    p_abort = saved_abort;
    p_take = saved_take;
    p_retx = saved_retx;
    random_on = saved_random;
  endtask

  // DIRECTED TESTS
  // Placement, heads and due cycles on an idle buffer, take, reads at the fixed latency.
  task automatic test_basics();
    int conn = CONNECTIONS - 1;
    $display("test basics");
    begin_message(conn, 64, 1'b0, 1, 1'b1, 4, 4);
    step();
    if (!head[conn].valid || !head[conn].due) fail("pushed head not shown and due in cycle 1");
    steps(4);
    if (!head[conn].complete) fail("head not complete after the end event");
    begin_message(conn, 17, 1'b1, 5, 1'b1, 2, 2);
    take(conn);
    steps(2);
    // The head of the second message is due exactly at its due cycle
    for (int wait_cycles = 0; wait_cycles < 8; wait_cycles++) step();
    for (int word = 0; word < 6; word++) begin
      read_valid = 1'b1;
      read_conn = CONN_W'(conn);
      read_word = WORD_OFFSET_W'(word);
      reads[0].valid = 1'b1;
      reads[0].data = memory[conn][word];
      reads[0].conn = conn;
      reads[0].word = word;
      step();
    end
    steps(3);
    finish_frames();
  endtask

  // The end event in the same cycle as a take, a discard and a head reload of that message.
  task automatic test_end_meets_head();
    int conn = 0;
    $display("test end meets head");
    // Take in the end cycle
    begin_message(conn, 48, 1'b0, 1, 1'b1, 3, 3);
    steps(3);
    take(conn);
    steps(3);
    // The head is refilled from the message in progress in the cycle of its end
    begin_message(conn, 16, 1'b0, 1, 1'b1, 1, 1);
    step();
    begin_message(conn, 80, 1'b0, 2, 1'b1, 5, 5);
    steps(4);
    take(conn);
    steps(3);
    take(conn);
    steps(3);
    // Discard in the end cycle
    begin_message(conn, 32, 1'b1, 1, 1'b0, 2, 2);
    steps(2);
    discard_head(conn);
    steps(4);
    // A push in the cycle that the last unsent head leaves
    begin_message(conn, 8, 1'b0, 1, 1'b1, 1, 1);
    steps(2);
    begin_message(conn, 9, 1'b0, 1, 1'b1, 1, 1);
    take(conn);
    step();
    if (!head[conn].valid) fail("message pushed as the last head left is not shown");
    begin_message(conn, 10, 1'b0, 1, 1'b1, 1, 1);
    discard_head(conn);
    step();
    if (!head[conn].valid) fail("message pushed as the last head was discarded is not shown");
    steps(2);
    take(conn);
    steps(3);
    finish_frames();
    steps(4);
  endtask

  // An aborted speculative frame returns its message to the head; a dropped one is void.
  task automatic test_restore();
    int conn = 1 % CONNECTIONS;
    $display("test restore");
    begin_message(conn, 100, 1'b1, 3, 1'b1, 7, 7);
    step();
    take(conn);
    finish_message();
    begin_message(conn, 20, 1'b0, 1, 1'b0, 2, 2);
    finish_message();
    begin_message(conn, 30, 1'b0, 1, 1'b1, 2, 2);
    end_frame(1'b1);
    step();
    wait_head(conn, RELOAD_SLACK);
    if (head[conn].length != LENGTH_W'(100)) fail("restored message is not the head");
    take(conn);
    steps(4);
    end_frame(1'b0);
    step();
    wait_head(conn, TAKE_DEADLINE + 1);
    take(conn);
    steps(4);
    end_frame(1'b0);
    step();
    wait_head(conn, TAKE_DEADLINE + 1);
    take(conn);
    steps(4);
    end_frame(1'b0);
    steps(2);
    acknowledge(conn, 130);
    steps(RELEASE_LAG + 4);
    if (ring[conn].size() != 0) fail("restore test left messages held");
  endtask

  // One acknowledgement releases up to fifteen messages, at one message per cycle.
  task automatic test_release_rate();
    int conn = 0;
    int short_count = ROOM_WORDS - 1;
    int count;
    int bytes;
    int acked_at;
    bit word_bound = REGION_WORDS - short_count <= (DESCRIPTORS - short_count) * ROOM_WORDS;
    $display("test release rate");
    if (!word_bound) begin
      $display("  region too large for the word boundary, one message at the descriptor bound");
      short_count = 0;
    end
    for (int index = 0; index < short_count; index++) begin
      begin_message(conn, 16, 1'b0, 1, 1'b1, 1, 1);
      step();
    end
    while (room[conn]) begin
      begin_message(conn, 256, 1'b0, 1, 1'b1, 16, 16);
      finish_message();
    end
    step();
    count = word_bound ? short_count : 1;
    bytes = word_bound ? 16 * short_count : 256;
    for (int index = 0; index < count; index++) begin
      take(conn);
      steps(4);
      end_frame(1'b0);
    end
    steps(4);
    if (room[conn]) fail("room before the release");
    acknowledge(conn, bytes);
    acked_at = now;
    step();
    while (!room[conn] && now < acked_at + count + 20) step();
    $display("  %0d messages released, room back after %0d cycles", count, now - acked_at);
    if (now > acked_at + count + RELEASE_LAG) fail("release slower than one message per cycle");
    drain();
  endtask

  // Wrap of the region: messages of every size pass the end of the region many times.
  task automatic test_wrap();
    int conn = 2 % CONNECTIONS;
    $display("test wrap");
    for (int round = 0; round < 4 * REGION_WORDS / 8; round++) begin
      int length = $urandom_range(1, 256);
      while (!room[conn]) step();
      begin_message(conn, length, 1'b0, 1, 1'b1, words_of(length), words_of(length));
      finish_message();
      take(conn);
      step();
      for (int word = 0; word < words_of(length); word++) begin
        int address = (ring[conn][ring[conn].size()-1].word_offset + word) % REGION_WORDS;
        read_valid = 1'b1;
        read_conn = CONN_W'(conn);
        read_word = WORD_OFFSET_W'(address);
        reads[0].valid = 1'b1;
        reads[0].data = memory[conn][address];
        reads[0].conn = conn;
        reads[0].word = address;
        if (word == 0) end_frame(1'b0);
        step();
      end
      if (round % 3 == 0) acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
      step();
    end
    drain();
  endtask

  // A head waits long enough for the time base to wrap; the messages behind it stay due.
  task automatic test_sticky_due();
    int conn = 3 % CONNECTIONS;
    $display("test sticky due");
    begin_message(conn, 16, 1'b0, 5, 1'b1, 1, 1);
    step();
    begin_message(conn, 40, 1'b1, 5, 1'b1, 3, 3);
    steps(3);
    begin_message(conn, 200, 1'b0, 240, 1'b1, 13, 13);
    steps(40000);
    take(conn);
    steps(3);
    if (!head[conn].valid || !head[conn].due) fail("message behind a long wait is not due");
    count_due_late++;
    take(conn);
    steps(3);
    begin_message(conn, 10, 1'b0, 200, 1'b1, 1, 1);
    steps(3);
    take(conn);
    steps(8);
    while (frames.size() != 0) begin
      end_frame(1'b0);
      step();
    end
    drain();
  endtask

  // Open empties a connection with held, unsent, in-flight and in-progress messages.
  task automatic test_open();
    int conn = 0;
    $display("test open");
    for (int index = 0; index < 5; index++) begin
      begin_message(conn, 30 + index, index == 2, 1, 1'b1, 2, 2);
      steps(2);
    end
    take(conn);
    steps(4);
    end_frame(1'b0);
    step();
    wait_head(conn, TAKE_DEADLINE + 1);
    take(conn);
    steps(2);
    // Open while a frame of the old generation is in flight and a message is arriving
    begin_message(conn, 64, 1'b0, 1, 1'b1, 4, 4);
    steps(2);
    open_connection(conn);
    step();
    if (head[conn].valid) fail("head shown after open");
    finish_message();
    end_frame(1'b1);
    step();
    if (!room[conn]) fail("no room after open");
    begin_message(conn, 50, 1'b0, 1, 1'b1, 4, 4);
    step();
    if (head[conn].word_offset != '0 || head[conn].desc != '0) fail("open did not empty the ring");
    finish_message();
    take(conn);
    steps(3);
    end_frame(1'b0);
    step();
    acknowledge(conn, 50);
    steps(RELEASE_LAG + 4);
  endtask

  // A message orphaned by an open ends in the cycle that the next message of its connection
  // starts. Both have descriptor 0, so the orphan's end must leave the new head incomplete.
  task automatic test_orphan_end_meets_start();
    int conn = 0;
    $display("test orphan end meets start");
    open_connection(conn);
    step();
    begin_message(conn, 64, 1'b0, 1, 1'b1, 4, 4);
    steps(2);
    open_connection(conn);
    steps(2);
    begin_message(conn, 80, 1'b0, 1, 1'b1, 5, 5);
    step();
    if (!head[conn].valid || head[conn].complete) fail("orphan end completed the new head");
    finish_message();
    step();
    if (!head[conn].complete) fail("head not complete after its own end");
  endtask

  // Sends one message whose frame ends good.
  task automatic send_good(int conn, int length);
    begin_message(conn, length, 1'b0, 1, 1'b1, words_of(length), words_of(length));
    finish_message();
    wait_head(conn, RELOAD_SLACK);
    take(conn);
    steps(FRAME_CYCLES);
    end_frame(1'b0);
    step();
  endtask

  // Waits for the retransmission head and checks that it is the model's; returns the wait.
  task automatic wait_retransmit(int conn, int limit, output int waited);
    int started = now;
    while (!retx_head[conn].valid && now < started + limit) step();
    waited = now - started;
    if (!retx_head[conn].valid) fail($sformatf("connection %0d retransmission never came", conn));
  endtask

  task automatic expect_no_retransmit(int conn, int cycles);
    repeat (cycles) begin
      if (retx_head[conn].valid) fail($sformatf("connection %0d resends past its limit", conn));
      if (expected_retx(conn) >= 0) fail("bench expects a resend past the limit");
      step();
    end
  endtask

  // Go-back over messages with void ones in between, from a partly acknowledged first message,
  // with a new message sent while it runs, and the release held behind the resent frames.
  task automatic test_go_back();
    int conn = 1 % CONNECTIONS;
    int waited;
    int unsigned first_seq;
    longint acked_before;
    $display("test go-back");
    open_connection(conn);
    step();
    first_seq = snd_start[conn];
    send_good(conn, 40);
    // Cancelled before its frame
    begin_message(conn, 30, 1'b1, 1, 1'b1, 2, 2);
    finish_message();
    wait_head(conn, RELOAD_SLACK);
    discard_head(conn);
    step();
    send_good(conn, 100);
    // Dropped after its grant, so its frame ends abandoned
    begin_message(conn, 64, 1'b0, 1, 1'b0, 2, 3);
    step();
    take(conn);
    finish_message();
    steps(FRAME_CYCLES);
    end_frame(1'b1);
    step();
    send_good(conn, 17);
    acknowledge(conn, 20);
    step();

    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    $display("  first retransmission head after %0d cycles", waited + 1);
    if (retx_head[conn].seq != SEQ_W'(first_seq)) fail("go-back did not start at snd_una");
    retransmit_take(conn);
    step();
    wait_retransmit(conn, 3 * 3 + RETX_FIRST, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 40)) fail("go-back did not skip the void");

    // A new message goes while the go-back runs and is not resent by it
    retransmit_take(conn);
    step();
    acked_before = dut_acked_total;
    acknowledge(conn, 120);  // the first two wholly, held behind the frames in flight
    step();
    send_good(conn, 50);
    wait_retransmit(conn, 3 * 3 + RETX_FIRST, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 140)) fail("go-back did not skip the drop");
    steps(4);
    if (dut_acked_total != acked_before) fail("released while a retransmission was in flight");
    retransmit_take(conn);
    step();
    expect_no_retransmit(conn, 20);
    finish_frames();
    steps(RELEASE_LAG + 4);
    if (dut_acked_total != acked_before + 2) fail("release did not resume after the frames");
    acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
    steps(RELEASE_LAG + 8);
  endtask

  // A fast retransmission resends the message at snd_una once; an ACK withdraws one not yet
  // granted. A further start restarts the walk from the release pointer.
  task automatic test_fast_retransmit();
    int conn = 2 % CONNECTIONS;
    int waited;
    int unsigned first_seq;
    $display("test fast retransmission and restart");
    open_connection(conn);
    step();
    first_seq = snd_start[conn];
    send_good(conn, 60);
    send_good(conn, 70);
    send_good(conn, 80);
    send_good(conn, 90);

    retransmit(conn, 1'b1);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    retransmit_take(conn);
    step();
    expect_no_retransmit(conn, 16);
    finish_frames();

    // Withdrawn by an ACK that covers it
    acknowledge(conn, 60);
    step();
    retransmit(conn, 1'b1);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 60)) fail("fast retransmission not at snd_una");
    acknowledge(conn, 70);
    step();
    if (retx_head[conn].valid) fail("fast retransmission not withdrawn by the ACK");
    count_retx_withdrawn++;
    expect_no_retransmit(conn, 16);

    // Restart of a go-back after two takes, then after a partial ACK
    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    retransmit_take(conn);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 210)) fail("go-back second message");
    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 130)) fail("restart not from snd_una");
    acknowledge(conn, 10);
    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    if (retx_head[conn].seq != SEQ_W'(first_seq + 130)) fail("partly acknowledged message lost");
    retransmit_take(conn);
    step();
    finish_frames();
    acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
    steps(RELEASE_LAG + 8);
  endtask

  // A full region, a retransmission in flight and everything acknowledged: no room and no
  // release until the frame ends, and the frame reads its own payload throughout.
  task automatic test_release_hold();
    int conn = 3 % CONNECTIONS;
    int waited;
    longint acked_before;
    $display("test release hold");
    open_connection(conn);
    step();
    while (room[conn]) send_good(conn, 256);
    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    retransmit_take(conn);
    acked_before = dut_acked_total;
    step();
    acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
    for (int cycle = 0; cycle < 40; cycle++) begin
      if (room[conn]) fail("room while a retransmission frame reads the buffer");
      if (!read_valid) retransmit_read();
      step();
    end
    if (dut_acked_total != acked_before) fail("released under a retransmission frame");
    finish_frames();
    steps(RELEASE_LAG + DESCRIPTORS + 4);
    if (!room[conn]) fail("no room after the retransmission ended");
    if (dut_acked_total != model_acked_total + model_discarded_total - dut_discarded_total) begin
      fail("acknowledged count after the hold");
    end
  endtask

  // Closes of several connections in one cycle with their counts and reasons, a message whose
  // end meets the close, a message orphaned by a close, frames ending after a close, an empty
  // connection drained, and reopens with new sequence numbers.
  task automatic test_close();
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3;
    int waited;
    $display("test close");
    foreach (established[conn]) begin
      if (!established[conn]) begin
        open_connection(conn);
        step();
      end
    end
    // d: empty
    send_good(d, 20);
    acknowledge(d, 20);
    // c: one sent, and a message that ends in the close cycle
    send_good(c, 48);
    steps(RELEASE_LAG + 8);
    if (!empty[d]) fail("empty connection not shown empty");
    // a: two sent, one in flight, two unsent
    send_good(a, 33);
    send_good(a, 44);
    begin_message(a, 55, 1'b0, 1, 1'b1, 4, 4);
    finish_message();
    wait_head(a, RELOAD_SLACK);
    take(a);
    begin_message(a, 66, 1'b1, 1, 1'b1, 5, 5);
    finish_message();
    begin_message(a, 77, 1'b1, 1, 1'b1, 5, 5);
    finish_message();
    step();
    begin_message(c, 40, 1'b0, 1, 1'b1, 3, 3);
    while (now != current_end_at) step();
    close_connection(a, CLOSE_ABORT);
    close_connection(c, CLOSE_FAILED);
    close_connection(d, CLOSE_DRAINED);
    step();
    if (head[a].valid || head[c].valid) fail("head shown after close");
    end_frame(1'b1);  // the frame of a, killed
    step();
    steps(DISCARD_DEADLINE + 2);

    // b: one sent, a message in progress at its close, retransmission in flight
    send_good(b, 100);
    retransmit(b, 1'b0);
    step();
    wait_retransmit(b, RETX_FIRST + 1, waited);
    retransmit_take(b);
    begin_message(b, 90, 1'b0, 1, 1'b1, 6, 6);
    steps(2);
    close_connection(b, CLOSE_RESET);
    step();
    if (empty[b]) fail("empty while a message of the connection is arriving");
    finish_message();
    finish_frames();
    steps(DISCARD_DEADLINE + 2);

    // Reopen and check sequence numbers and release from the new start
    for (int conn = 0; conn < 4; conn++) begin
      open_connection(conn);
      step();
    end
    send_good(b, 10);
    send_good(b, 11);
    retransmit(b, 1'b0);
    step();
    wait_retransmit(b, RETX_FIRST + 1, waited);
    if (retx_head[b].seq != SEQ_W'(snd_start[b])) fail("reopened walk not at the new start");
    retransmit_take(b);
    step();
    finish_frames();
    acknowledge(b, 21);
    steps(RELEASE_LAG + 8);
  endtask

  // Events of an older generation change nothing: a discard of the head, a frame end of a
  // retransmission that was in flight when its connection was closed and opened again.
  task automatic test_stale_generation();
    int conn = 0;
    int waited;
    $display("test stale generation");
    send_good(conn, 30);
    retransmit(conn, 1'b0);
    step();
    wait_retransmit(conn, RETX_FIRST + 1, waited);
    retransmit_take(conn);
    step();
    close_connection(conn, CLOSE_ABORT);
    step();
    open_connection(conn);
    step();
    end_frame(1'b1);
    step();
    begin_message(conn, 25, 1'b1, 1, 1'b1, 2, 2);
    finish_message();
    wait_head(conn, RELOAD_SLACK);
    discard_valid = 1'b1;
    discard.conn = CONN_W'(conn);
    discard.spec = 1'b1;
    discard.generation = GENERATION_W'(generation[conn] - 1);
    steps(3);
    if (!head[conn].valid) fail("discard of an older generation removed the head");
    take(conn);
    steps(FRAME_CYCLES);
    end_frame(1'b0);
    step();
    acknowledge(conn, 25);
    steps(RELEASE_LAG + 8);
  endtask

  // Random traffic over every connection with the checks running every cycle.
  task automatic test_random(int cycles);
    $display("test random, %0d cycles", cycles);
    random_on = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      // Phases: balanced, backlog with rare acknowledgements, slow scheduler, long due times
      if (cycle % 2000 == 0) begin
        case ((cycle / 2000) % 4)
          0: {p_release, p_take, long_due} = {32'd20, 32'd30, 32'd10};
          1: {p_release, p_take, long_due} = {32'd1, 32'd60, 32'd5};
          2: {p_release, p_take, long_due} = {32'd20, 32'd4, 32'd10};
          default: {p_release, p_take, long_due} = {32'd10, 32'd30, 32'd60};
        endcase
      end
      // Now and then up to three connections close in one cycle and open again later
      if (cycle % 3000 == 1500) begin
        int count = CONNECTIONS < 3 ? CONNECTIONS : $urandom_range(1, 3);
        int base = $urandom_range(CONNECTIONS - 1);
        close_reason_e reasons[3] = '{CLOSE_ABORT, CLOSE_RESET, CLOSE_FAILED};
        for (int index = 0; index < count; index++) begin
          conn_enabled[(base+index)%CONNECTIONS] = 1'b0;
          close_connection((base + index) % CONNECTIONS, reasons[index]);
        end
        steps($urandom_range(20, 80));
        for (int index = 0; index < count; index++) begin
          open_connection((base + index) % CONNECTIONS);
          step();
        end
        for (int index = 0; index < count; index++) conn_enabled[(base+index)%CONNECTIONS] = 1'b1;
      end
      // Now and then a connection is opened again while live, drained of its own traffic first
      if (cycle % 5000 == 2500) begin
        int conn = $urandom_range(CONNECTIONS - 1);
        conn_enabled[conn] = 1'b0;
        steps(50);
        if (!(current_active && current_conn == conn) || chance(50)) open_connection(conn);
        step();
        conn_enabled[conn] = 1'b1;
      end
      step();
    end
    drain();
    random_on = 1'b0;
  endtask

  // Reset with messages arriving, frames in flight and bytes unacknowledged, then traffic again.
  task automatic test_reset_mid_traffic();
    $display("test reset in mid-traffic");
    random_on = 1'b1;
    steps(3000);
    reset_all(1'b1);
    step();
    if (!head[0].valid) fail("message of the first cycle after reset not shown");
    finish_message();
    open_all();
    test_random(6000);
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    seed   = SEED;
    cycles = CYCLES;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    reset_all(1'b0);
    open_all();
    test_basics();
    test_end_meets_head();
    test_restore();
    drain();
    test_release_rate();
    test_wrap();
    test_open();
    test_orphan_end_meets_start();
    drain();
    test_sticky_due();
    test_go_back();
    drain();
    test_fast_retransmit();
    drain();
    test_release_hold();
    drain();
    test_close();
    drain();
    test_stale_generation();
    drain();
    test_random(int'(cycles));
    test_reset_mid_traffic();

    $display("starts %0d takes %0d discards %0d restores %0d abandoned %0d good %0d", count_start,
             count_take, count_discard, count_restore, count_abandon, count_good);
    $display("multi-message releases %0d reads %0d region wraps %0d opens %0d orphans %0d",
             count_multi_release, count_read, count_wrap, count_open, count_orphan);
    $display("end with take %0d end during reload %0d late due %0d cycles without room %0d",
             count_end_with_take, count_end_with_load, count_due_late, count_room_low);
    $display("retransmission starts %0d single %0d restarts %0d takes %0d late takes %0d",
             count_retx_start, count_retx_single, count_retx_restart, count_retx_take,
             count_retx_late_take);
    $display("void skips %0d withdrawn %0d releases held %0d frame reads %0d sequence wraps %0d",
             count_retx_void_skip, count_retx_withdrawn, count_retx_held, count_retx_read,
             count_wrap_seq);
    $display("resends flagged after the model had none %0d cycles, takes of the last resend %0d",
             count_owed_lag, count_owed_last_take);
    $display("closes with messages %0d close counts %0d several in a cycle %0d reopens %0d",
             count_close, count_close_events, count_multi_close, count_reopen);
    $display("acked %0d discarded %0d, empty seen %0d", dut_acked_total, dut_discarded_total,
             count_empty_seen);
    if (count_take == 0 || count_discard == 0 || count_restore == 0 || count_abandon == 0
        || count_multi_release == 0 || count_read == 0 || count_wrap == 0 || count_open == 0
        || count_orphan == 0 || count_end_with_take == 0 || count_due_late == 0
        || count_retx_take == 0 || count_retx_late_take == 0 || count_retx_single == 0
        || count_retx_restart == 0 || count_retx_void_skip == 0 || count_retx_withdrawn == 0
        || count_retx_held == 0 || count_retx_read == 0 || count_close == 0
        || count_close_events == 0 || count_multi_close == 0 || count_reopen == 0
        || count_empty_seen == 0 || count_wrap_seq == 0 || count_owed_last_take == 0)
      fail("a scenario of the test plan was not reached");
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
