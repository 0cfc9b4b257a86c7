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
  localparam int RELOAD_SLACK = 2 * CONNECTIONS + 4;  // next head after a discard or restore
  localparam int RELEASE_LAG = 6;  // cycles from an event to the release walk's effect on room
  localparam int FRAME_CYCLES = 4;  // shortest time from a grant to its frame end

  // DUT PORTS
  logic                             clk;
  logic                             rst_n;
  logic         [       TIME_W-1:0] time_count;
  logic                             start_valid;
  msg_start_t                       start;
  logic                             write_valid;
  logic         [       BEAT_W-1:0] write_data;
  logic                             end_valid;
  msg_end_t                         msg_end;
  logic         [  CONNECTIONS-1:0] room;
  msg_head_t                        head              [CONNECTIONS];
  logic                             grant_event_valid;
  grant_event_t                     grant_event;
  logic                             discard_valid;
  discard_t                         discard;
  logic                             frame_done_valid;
  frame_done_t                      frame_done;
  logic                             release_valid;
  ack_release_t                     release_bytes;
  logic                             open_valid;
  logic         [       CONN_W-1:0] open_conn;
  logic                             read_valid;
  logic         [       CONN_W-1:0] read_conn;
  logic         [WORD_OFFSET_W-1:0] read_word;
  logic         [       BEAT_W-1:0] read_data;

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
    int      desc;
    int      word_offset;
    int      length;
    bit      spec;
    int      vidx;
    int      due;
    int      sum;
    bit      complete;
    bit      dropped;
    int      generation;
    status_e status;
    int      pushed_at;
  } record_t;

  typedef struct {
    int conn;
    int desc;
    int generation;
    int length;
    bit spec;
    int taken_at;
  } frame_t;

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
  function automatic void walk(int conn);
    int released = 0;
    while (ring[conn].size() != 0) begin
      if (ring[conn][0].status == VOID) begin
        void'(ring[conn].pop_front());
      end else if (ring[conn][0].status == SENT && credit[conn] >= ring[conn][0].length) begin
        credit[conn] -= ring[conn][0].length;
        void'(ring[conn].pop_front());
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

  /* verilator lint_on UNUSEDSIGNAL */

  // CHECKS
  task automatic check_outputs();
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
      if (now > release_settled && room[conn] != model_room(conn)) begin
        fail($sformatf("connection %0d room %0d, expected %0d", conn, room[conn], model_room(conn)
             ));
      end
      if (!room[conn]) count_room_low++;
    end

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
    ring[conn][index].status = VOID;
    head_due_by[conn] = next_head_by(conn, now + RELOAD_SLACK);
    walk(conn);
    count_discard++;
  endtask

  // Ends the oldest frame. Its message must have ended, as the start rule guarantees.
  task automatic finish_frame(bit abort);
    frame_t frame = frames[0];
    int index = find_desc(frame.conn, frame.desc);
    bit current_generation = frame.generation == generation[frame.conn];
    if (current_generation && index >= 0 && !ring[frame.conn][index].complete) return;
    if (now < frame.taken_at + FRAME_CYCLES) return;
    void'(frames.pop_front());
    frame_done_valid = 1'b1;
    frame_done.kind = FRAME_MESSAGE;
    frame_done.conn = CONN_W'(frame.conn);
    frame_done.length = LENGTH_W'(frame.length);
    frame_done.spec = frame.spec;
    frame_done.desc = DESC_INDEX_W'(frame.desc);
    frame_done.generation = GENERATION_W'(frame.generation);
    if (!current_generation || index < 0) begin
      frame_done.good = !abort;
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
      sent_bytes[frame.conn] += frame.length;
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
    walk(conn);
  endtask

  task automatic open_connection(int conn);
    open_valid = 1'b1;
    open_conn  = CONN_W'(conn);
    ring[conn].delete();
    pushes[conn] = 0;
    next_word[conn] = 0;
    generation[conn] = (generation[conn] + 1) % (1 << GENERATION_W);
    credit[conn] = 0;
    sent_bytes[conn] = 0;
    acked_bytes[conn] = 0;
    unresolved[conn] = 1'b0;
    established[conn] = 1'b1;
    if (current_active && current_conn == conn) begin
      current_orphan = 1'b1;
      count_orphan++;
    end
    count_open++;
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

    // Scheduler: takes at most one frame in four cycles, discards at any time
    if (!grant_event_valid && now >= last_take + 4 && chance(p_take)) begin
      for (int offset = 0; offset < CONNECTIONS; offset++) begin
        int conn = (first + offset) % CONNECTIONS;
        if (head[conn].valid && conn_enabled[conn] && !unresolved[conn]) begin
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
    if (!read_valid && chance(p_read)) random_read();

    // Acknowledgements: part of a message, whole messages or all that was sent
    if (!release_valid && chance(p_release)) begin
      int conn = $urandom_range(CONNECTIONS - 1);
      int outstanding = sent_bytes[conn] - acked_bytes[conn];
      if (outstanding > 0 && conn_enabled[conn]) begin
        acknowledge(conn, chance(50) ? int'(outstanding) : $urandom_range(1, int'(outstanding)));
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
    end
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
    bit saved_random = random_on;
    p_start = 0;
    p_abort = 0;
    p_take = 60;
    random_on = 1'b1;
    while (busy && cycles < 20000) begin
      busy = current_active || frames.size() != 0;
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        if (ring[conn].size() != 0) busy = 1'b1;
        if (sent_bytes[conn] != acked_bytes[conn] && !release_valid) begin
          acknowledge(conn, int'(sent_bytes[conn] - acked_bytes[conn]));
        end
      end
      step();
      cycles++;
    end
    if (busy) fail("drain did not finish");
    steps(RELEASE_LAG + 8);
    p_start = saved_start;
    p_abort = saved_abort;
    p_take = saved_take;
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
      // Now and then a connection is closed, drained of its own traffic and opened again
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
    test_random(int'(cycles));
    test_reset_mid_traffic();

    $display("starts %0d takes %0d discards %0d restores %0d abandoned %0d good %0d", count_start,
             count_take, count_discard, count_restore, count_abandon, count_good);
    $display("multi-message releases %0d reads %0d region wraps %0d opens %0d orphans %0d",
             count_multi_release, count_read, count_wrap, count_open, count_orphan);
    $display("end with take %0d end during reload %0d late due %0d cycles without room %0d",
             count_end_with_take, count_end_with_load, count_due_late, count_room_low);
    if (count_take == 0 || count_discard == 0 || count_restore == 0 || count_abandon == 0
        || count_multi_release == 0 || count_read == 0 || count_wrap == 0 || count_open == 0
        || count_orphan == 0 || count_end_with_take == 0 || count_due_late == 0)
      fail("a scenario of the test plan was not reached");
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
