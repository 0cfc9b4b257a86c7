// Send buffer, per-connection message rings with their heads, retransmission walks and release.
module prg_oe_txbuf
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic          [       TIME_W-1:0] i_time,
    // MESSAGE WRITE
    input  logic                              i_start_valid,
    input  msg_start_t                        i_start,
    input  logic                              i_write_valid,
    input  logic          [       BEAT_W-1:0] i_write_data,
    input  logic                              i_end_valid,
    input  msg_end_t                          i_end,
    output logic          [  CONNECTIONS-1:0] o_room,
    // HEADS
    output msg_head_t                         o_head             [CONNECTIONS],
    input  logic                              i_grant_event_valid,
    input  grant_event_t                      i_grant_event,
    input  logic                              i_discard_valid,
    input  discard_t                          i_discard,
    input  logic                              i_frame_done_valid,
    input  frame_done_t                       i_frame_done,
    // RELEASE AND OPEN
    input  logic                              i_release_valid,
    input  ack_release_t                      i_release,
    input  logic                              i_open_valid,
    input  logic          [       CONN_W-1:0] i_open_conn,
    input  logic          [        SEQ_W-1:0] i_open_seq,
    // RETRANSMISSION AND CLOSE
    input  conn_view_t                        i_conn_view        [CONNECTIONS],
    input  logic          [  CONNECTIONS-1:0] i_close,
    input  close_reason_e                     i_close_reason     [CONNECTIONS],
    input  logic          [  CONNECTIONS-1:0] i_retransmit_start,
    input  logic          [  CONNECTIONS-1:0] i_retransmit_single,
    output retx_head_t                        o_retx_head        [CONNECTIONS],
    output logic          [  CONNECTIONS-1:0] o_empty,
    output txbuf_events_t                     o_events,
    // PAYLOAD READ
    input  logic                              i_read_valid,
    input  logic          [       CONN_W-1:0] i_read_conn,
    input  logic          [WORD_OFFSET_W-1:0] i_read_word,
    output logic          [       BEAT_W-1:0] o_read_data
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned REGION_WORDS = SEND_BUFFER / BEAT_BYTES;
  localparam int unsigned REGION_W = $clog2(REGION_WORDS);
  localparam int unsigned USED_W = REGION_W + 1;
  localparam int unsigned RING_W = DESC_INDEX_W + 1;  // ring pointer with its lap bit
  localparam int unsigned WORDS_W = $clog2(MAX_MESSAGE_BEATS + 1);
  localparam int unsigned ROOM_WORDS = MAX_MESSAGE_BEATS;
  localparam int unsigned QUEUE_DEPTH = 3;  // lengths fetched ahead of the release pointer
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned AGE_TICK_W = 8;  // descriptor ages are counted in ticks of 256 cycles
  localparam int unsigned FLIGHT_W = 3;  // retransmission frames of one connection in flight
  localparam int unsigned DISCARD_W = DESC_INDEX_W + 1;

  // TYPES
  typedef struct packed {
    logic [REGION_W-1:0]        word_offset;
    logic [LENGTH_W-1:0]        length;
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [TIME_W-1:0]          due_time;
    logic [SUM_W-1:0]           sum;
    logic                       dropped;
    logic [GENERATION_W-1:0]    generation;
  } descriptor_t;

  typedef struct packed {
    logic [DESC_INDEX_W-1:0] desc;
    logic                    complete;
    descriptor_t             fields;
  } head_entry_t;

  typedef struct packed {
    logic [CONN_BITS-1:0]    conn;
    logic [DESC_INDEX_W-1:0] desc;
    descriptor_t             fields;
  } current_t;

  typedef enum logic [1:0] {
    HEAD_EMPTY   = 2'd0,  // no unsent message
    HEAD_NEED    = 2'd1,  // the head register must be refilled
    HEAD_LOADING = 2'd2,  // descriptor read in flight
    HEAD_VALID   = 2'd3
  } head_state_e;

  // Descriptor fields a retransmission needs
  typedef struct packed {
    logic [REGION_W-1:0]     word_offset;
    logic [LENGTH_W-1:0]     length;
    logic [SUM_W-1:0]        sum;
    logic                    dropped;
    logic [GENERATION_W-1:0] generation;
  } candidate_t;

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_NEED    = 3'd1,  // descriptor at the cursor must be read
    WALK_LOADING = 3'd2,  // descriptor read in flight
    WALK_CHECK   = 3'd3,  // descriptor and its sequence range held for the compares
    WALK_SHOW    = 3'd4   // retransmission head presented
  } walk_state_e;

  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  // HELPERS
  function automatic logic [WORDS_W-1:0] message_words(input logic [LENGTH_W-1:0] length);
    logic [LENGTH_W:0] rounded;
    rounded = {1'b0, length} + (LENGTH_W + 1)'(BEAT_BYTES - 1);
    return WORDS_W'(rounded >> BEAT_BYTES_W);
  endfunction

  function automatic logic time_reached(input logic [TIME_W-1:0] now,
                                        input logic [TIME_W-1:0] due_time);
    logic [TIME_W-1:0] difference;
    difference = now - due_time;
    return !difference[TIME_W-1];
  endfunction

  function automatic conn_mask_t lowest_request(input conn_mask_t request);
    return request & (~request + 1'b1);
  endfunction

  // Requests above the previous grant go first, then the lowest one from the bottom.
  function automatic conn_mask_t round_robin(input conn_mask_t request, input conn_mask_t last);
    conn_mask_t above;
    conn_mask_t masked;
    above  = ~((last << 1) - 1'b1);
    masked = request & above;
    return (masked != '0) ? lowest_request(masked) : lowest_request(request);
  endfunction

  // Descriptor index of the granted connection, as an AND-OR select beside the index encode
  function automatic logic [DESC_INDEX_W-1:0] granted_desc(
      input conn_mask_t onehot, input logic [DESC_INDEX_W-1:0] desc[CONNECTIONS]);
    logic [DESC_INDEX_W-1:0] selected;
    selected = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      selected |= onehot[conn] ? desc[conn] : '0;
    end
    return selected;
  endfunction

  function automatic logic [CONN_BITS-1:0] onehot_index(input conn_mask_t onehot);
    logic [CONN_BITS-1:0] index;
    index = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      index |= onehot[conn] ? CONN_BITS'(conn) : '0;
    end
    return index;
  endfunction

  // Modulo 2^32 order: a is before b
  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  function automatic logic [CONN_W:0] count_ones(input conn_mask_t bits);
    logic [CONN_W:0] total;
    total = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      total += (CONN_W + 1)'(bits[conn]);
    end
    return total;
  endfunction

  // SHARED STATE
  current_t current_r;
  logic current_valid_r;  // message in progress whose descriptor is still wanted
  logic current_active_r;  // message in progress, even if an open orphaned it
  logic write_valid_r;
  logic [CONN_BITS-1:0] write_conn_r;
  logic [REGION_W-1:0] write_word_r;
  logic [BEAT_W-1:0] write_data_r;
  logic [CONN_BITS-1:0] write_next_conn_r;
  logic [REGION_W-1:0] write_next_word_r;
  logic load_valid_r;
  logic [CONN_BITS-1:0] load_conn_r;
  logic load_old_r;
  conn_mask_t load_last_r;
  conn_mask_t walk_last_r;
  logic head_turn_r;  // a head refill goes before a walk read if both wait
  logic current_void_r;  // the message in progress was discarded before its end
  logic fetch_valid_r;
  logic [CONN_BITS-1:0] fetch_conn_r;
  conn_mask_t fetch_last_r;
  logic read_pending_r;
  logic [BEAT_W-1:0] read_data_r;

  // Per-connection values that the shared selects pick from
  logic [RING_W-1:0] push_pointer[CONNECTIONS];
  logic [REGION_W-1:0] free_word[CONNECTIONS];
  logic [DESC_INDEX_W-1:0] load_target[CONNECTIONS];
  conn_mask_t load_target_old;
  logic [DESC_INDEX_W-1:0] fetch_target[CONNECTIONS];
  logic [GENERATION_W-1:0] generation[CONNECTIONS];
  head_state_e head_state[CONNECTIONS];
  conn_mask_t load_request;
  conn_mask_t load_urgent;
  conn_mask_t load_grant;
  conn_mask_t fetch_request;
  conn_mask_t fetch_grant;
  logic [DESC_INDEX_W-1:0] walk_target[CONNECTIONS];
  conn_mask_t walk_request;
  conn_mask_t walk_grant;
  conn_mask_t discard_of_current;
  conn_mask_t acked;
  conn_mask_t pending;
  conn_mask_t pending_pick;
  logic [DISCARD_W-1:0] pending_count[CONNECTIONS];
  close_reason_e pending_reason[CONNECTIONS];

  // RAM read data
  descriptor_t load_data;
  logic [LENGTH_W-1:0] fetch_data;

  // EVENT DECODE
  logic [CONN_BITS-1:0] start_conn;
  logic [CONN_BITS-1:0] end_conn;
  logic take_valid;
  logic done_valid;
  logic retx_take_valid;
  logic retx_done_valid;
  logic tick;

  assign start_conn = CONN_BITS'(i_start.conn);
  assign end_conn = current_r.conn;
  assign take_valid = i_grant_event_valid && i_grant_event.kind == FRAME_MESSAGE;
  assign done_valid = i_frame_done_valid && i_frame_done.kind == FRAME_MESSAGE
      && !i_frame_done.stale;
  assign retx_take_valid = i_grant_event_valid && i_grant_event.kind == FRAME_RETRANSMIT;
  assign retx_done_valid = i_frame_done_valid && i_frame_done.kind == FRAME_RETRANSMIT
      && !i_frame_done.stale;
  assign tick = i_time[AGE_TICK_W-1:0] == '1;

  conn_mask_t open_mask;
  conn_mask_t empty_mask;  // rings emptied at the end of this cycle

  always_comb begin
    open_mask = '0;
    if (i_open_valid) begin
      open_mask[CONN_BITS'(i_open_conn)] = 1'b1;
    end
  end

  assign empty_mask = open_mask | i_close;

  // MESSAGE IN PROGRESS
  // The descriptor is written to the RAM once, at the message end, so the push and the end
  // update never compete for the write port. Until then the fields live here.
  current_t current_nxt;

  always_comb begin
    current_nxt = current_r;
    if (i_start_valid) begin
      current_nxt.conn               = start_conn;
      current_nxt.desc               = DESC_INDEX_W'(push_pointer[start_conn]);
      current_nxt.fields.word_offset = free_word[start_conn];
      current_nxt.fields.length      = i_start.length;
      current_nxt.fields.spec        = i_start.spec;
      current_nxt.fields.vidx        = i_start.vidx;
      current_nxt.fields.due_time    = i_start.due_time;
      current_nxt.fields.sum         = '0;
      current_nxt.fields.dropped     = 1'b0;
      current_nxt.fields.generation  = generation[start_conn];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r  <= 1'b0;
      current_active_r <= 1'b0;
    end else if (i_start_valid) begin
      current_valid_r  <= 1'b1;
      current_active_r <= 1'b1;
    end else begin
      if (i_end_valid) begin
        current_valid_r  <= 1'b0;
        current_active_r <= 1'b0;
      end
      if (empty_mask[current_r.conn]) begin
        current_valid_r <= 1'b0;
      end
    end
  end

  // A message discarded before its end is never held, whatever its end reports.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start_valid) begin
      current_void_r <= 1'b0;
    end else if (discard_of_current != '0) begin
      current_void_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    current_r <= current_nxt;
  end

  // PAYLOAD WRITE
  // Beats are registered once before the RAM, so a word written by beat k can be read from
  // cycle k + 2 on, which is before any frame can ask for it.
  logic [CONN_BITS-1:0] write_conn;
  logic [ REGION_W-1:0] write_word;

  always_comb begin
    if (i_start_valid) begin
      write_conn = start_conn;
      write_word = free_word[start_conn];
    end else begin
      write_conn = write_next_conn_r;
      write_word = write_next_word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      write_conn_r      <= write_conn;
      write_word_r      <= write_word;
      write_data_r      <= i_write_data;
      write_next_conn_r <= write_conn;
      write_next_word_r <= write_word + 1'b1;
    end
  end

  // PAYLOAD RAM
  logic [BEAT_W-1:0] payload_rdata;

  prg_ram_1r1w #(
      .DEPTH(CONNECTIONS * REGION_WORDS),
      .WIDTH(BEAT_W)
  ) u_payload (
      .i_clk          (i_clk),
      .i_read         (i_read_valid),
      .i_read_address ({CONN_BITS'(i_read_conn), REGION_W'(i_read_word)}),
      .o_rdata        (payload_rdata),
      .i_write        (write_valid_r),
      .i_write_address({write_conn_r, write_word_r}),
      .i_wdata        (write_data_r)
  );

  // PAYLOAD READ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      read_data_r <= payload_rdata;
    end
  end

  assign o_read_data = read_data_r;

  // DESCRIPTOR RAM
  descriptor_t end_descriptor;
  logic [CONN_BITS-1:0] load_conn;

  always_comb begin
    end_descriptor         = current_r.fields;
    end_descriptor.sum     = i_end.sum;
    end_descriptor.dropped = !i_end.ok;
  end

  logic [CONN_BITS-1:0] walk_conn;
  logic [CONN_BITS-1:0] read_conn;
  logic [DESC_INDEX_W-1:0] read_desc;

  assign load_conn = onehot_index(load_grant);
  assign walk_conn = onehot_index(walk_grant);
  assign read_conn = (load_grant != '0) ? load_conn : walk_conn;
  assign read_desc = (load_grant != '0) ? granted_desc(
      load_grant, load_target
  ) : granted_desc(
      walk_grant, walk_target
  );

  prg_ram_1r1w #(
      .DEPTH(CONNECTIONS * DESCRIPTORS),
      .WIDTH($bits(descriptor_t))
  ) u_descriptors (
      .i_clk          (i_clk),
      .i_read         ((load_grant | walk_grant) != '0),
      .i_read_address ({read_conn, read_desc}),
      .o_rdata        (load_data),
      .i_write        (i_end_valid && current_valid_r),
      .i_write_address({end_conn, current_r.desc}),
      .i_wdata        (end_descriptor)
  );

  // DESCRIPTOR READ SELECT
  // A refill after a take goes first, so the next head of that connection is never held up by
  // refills of other connections. Other refills and walk reads take turns while both wait.
  logic load_urgent_any;
  logic load_turn;

  assign load_urgent_any = (load_request & load_urgent) != '0;
  assign load_turn = load_request != '0 && (walk_request == '0 || head_turn_r);

  always_comb begin
    load_grant = '0;
    walk_grant = '0;
    if (load_urgent_any) begin
      load_grant = lowest_request(load_request & load_urgent);
    end else if (load_turn) begin
      load_grant = round_robin(load_request, load_last_r);
    end else begin
      walk_grant = round_robin(walk_request, walk_last_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      load_last_r  <= '0;
      walk_last_r  <= '0;
      head_turn_r  <= 1'b0;
    end else begin
      load_valid_r <= load_grant != '0;
      if (load_grant != '0) begin
        load_last_r <= load_grant;
      end
      if (walk_grant != '0) begin
        walk_last_r <= walk_grant;
        head_turn_r <= 1'b1;
      end else if (!load_urgent_any && load_turn) begin
        head_turn_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    load_conn_r <= load_conn;
    load_old_r  <= (load_grant & load_target_old) != '0;
  end

  // LENGTH RAM
  // The release walk needs the length of every message behind the send pointer. A copy of the
  // lengths, written at the push, is read ahead into small per-connection queues so that the walk
  // itself only looks at registers.
  logic [CONN_BITS-1:0] fetch_conn;

  assign fetch_conn  = onehot_index(fetch_grant);
  assign fetch_grant = round_robin(fetch_request, fetch_last_r);

  prg_ram_1r1w #(
      .DEPTH(CONNECTIONS * DESCRIPTORS),
      .WIDTH(LENGTH_W)
  ) u_lengths (
      .i_clk          (i_clk),
      .i_read         (fetch_grant != '0),
      .i_read_address ({fetch_conn, granted_desc(fetch_grant, fetch_target)}),
      .o_rdata        (fetch_data),
      .i_write        (i_start_valid),
      .i_write_address({start_conn, DESC_INDEX_W'(push_pointer[start_conn])}),
      .i_wdata        (i_start.length)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_last_r  <= '0;
    end else begin
      fetch_valid_r <= (fetch_grant & ~empty_mask) != '0;
      if (fetch_grant != '0) begin
        fetch_last_r <= fetch_grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_conn_r <= fetch_conn;
  end

  // CONNECTIONS
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_conn
    logic [RING_W-1:0] push_r;
    logic [RING_W-1:0] send_r;
    logic [RING_W-1:0] release_r;
    logic [RING_W-1:0] fetch_r;
    logic restored_r;
    logic [DESC_INDEX_W-1:0] restored_desc_r;
    logic [REGION_W-1:0] free_word_r;
    logic [USED_W-1:0] used_r;
    logic [ACKED_W-1:0] credit_r;
    logic [GENERATION_W-1:0] generation_r;
    logic [DESCRIPTORS-1:0] void_r;
    head_state_e state_r;
    head_entry_t head_r;
    logic due_r;
    logic urgent_r;
    logic [LENGTH_W-1:0] queue_r[QUEUE_DEPTH];
    logic [QUEUE_COUNT_W-1:0] queue_count_r;
    logic [RING_W-1:0] old_count_r;  // descriptors from the release pointer pushed two ticks ago
    logic [RING_W-1:0] recent_count_r;  // the same, one tick ago
    logic closed_r;  // closed since the last open, so late events of the connection are ignored
    logic [SEQ_W-1:0] release_seq_r;
    logic [RING_W-1:0] accepted_r;  // held messages that ended ok and were not discarded
    logic [FLIGHT_W-1:0] flight_r;  // retransmission frames between grant and end
    logic pending_r;
    logic [DISCARD_W-1:0] pending_count_r;
    close_reason_e pending_reason_r;
    logic acked_r;
    logic empty_r;

    // Events of this connection
    logic open_here;
    logic close_here;
    logic empty_here;
    logic start_here;
    logic end_here;
    logic take_here;
    logic discard_here;
    logic done_here;
    logic restore_here;
    logic abandon_here;
    logic release_in_here;
    logic load_here;
    logic fetch_here;
    logic fetched_here;
    logic retx_take_here;
    logic retx_done_here;

    assign open_here = i_open_valid && i_open_conn == CONN_W'(conn);
    assign close_here = i_close[conn];
    assign empty_here = open_here || close_here;
    assign start_here = i_start_valid && start_conn == CONN_BITS'(conn);
    assign end_here = i_end_valid && current_valid_r && end_conn == CONN_BITS'(conn);
    assign take_here = take_valid && i_grant_event.conn == CONN_W'(conn) && !closed_r;
    assign discard_here = i_discard_valid && i_discard.conn == CONN_W'(conn)
        && i_discard.generation == generation_r && !closed_r;
    assign done_here = done_valid && i_frame_done.conn == CONN_W'(conn)
        && i_frame_done.generation == generation_r && !closed_r;
    assign retx_take_here = retx_take_valid && i_grant_event.conn == CONN_W'(conn) && !closed_r;
    assign retx_done_here = retx_done_valid && i_frame_done.conn == CONN_W'(conn)
        && i_frame_done.generation == generation_r && !closed_r;
    assign restore_here = done_here && !i_frame_done.good && !i_frame_done.dropped;
    assign abandon_here = done_here && !i_frame_done.good && i_frame_done.dropped;
    assign release_in_here = i_release_valid && i_release.conn == CONN_W'(conn) && !closed_r;
    assign load_here = load_grant[conn];
    assign fetch_here = fetch_grant[conn];
    assign fetched_here = fetch_valid_r && fetch_conn_r == CONN_BITS'(conn);

    // HEAD TARGET
    logic head_valid;
    logic leave;
    logic ring_empty;
    logic [DESC_INDEX_W-1:0] target;
    logic target_is_current;
    logic [DESC_INDEX_W-1:0] target_distance;

    assign head_valid = state_r == HEAD_VALID;
    assign leave = head_valid && (take_here || discard_here);
    assign ring_empty = !restored_r && send_r == push_r;
    assign target = restored_r ? restored_desc_r : DESC_INDEX_W'(send_r);
    assign target_is_current = current_valid_r && current_r.conn == CONN_BITS'(conn)
        && current_r.desc == target;
    assign target_distance = target - DESC_INDEX_W'(release_r);

    assign load_request[conn] = state_r == HEAD_NEED && !ring_empty && !target_is_current;
    assign load_urgent[conn] = urgent_r;
    assign load_target[conn] = target;
    assign load_target_old[conn] = RING_W'(target_distance) < old_count_r;

    // HEAD STATE
    // A message pushed when no other unsent one is left, counting a head that leaves in the
    // same cycle, goes straight into the head register so that it is shown in the next cycle.
    logic last_leaves;
    logic load_from_start;
    head_state_e state_nxt;

    assign last_leaves = leave && (restored_r ? send_r == push_r : send_r + 1'b1 == push_r);
    assign load_from_start = start_here && (state_r == HEAD_VALID ? last_leaves : ring_empty);

    always_comb begin
      state_nxt = state_r;
      if (empty_here) begin
        state_nxt = HEAD_EMPTY;
      end else if (restore_here) begin
        state_nxt = HEAD_NEED;
      end else if (load_from_start) begin
        state_nxt = HEAD_VALID;
      end else begin
        case (state_r)
          HEAD_VALID: begin
            if (leave) begin
              state_nxt = HEAD_NEED;
            end
          end
          HEAD_NEED: begin
            if (ring_empty) begin
              state_nxt = HEAD_EMPTY;
            end else if (target_is_current) begin
              state_nxt = HEAD_VALID;
            end else if (load_here) begin
              state_nxt = HEAD_LOADING;
            end
          end
          HEAD_LOADING: state_nxt = HEAD_VALID;
          default: ;
        endcase
      end
    end

    // HEAD REGISTER
    // The due flag is held as "due before this cycle"; the output adds the equality with the
    // current time, so a head loaded at the push is due exactly in its due cycle.
    logic due_now;
    head_entry_t head_nxt;
    logic due_nxt;

    assign due_now = due_r || i_time == head_r.fields.due_time;

    always_comb begin
      head_nxt = head_r;
      due_nxt  = due_now;
      if (state_r == HEAD_LOADING) begin
        head_nxt.desc     = DESC_INDEX_W'(target);
        head_nxt.complete = 1'b1;
        head_nxt.fields   = load_data;
        due_nxt           = load_old_r || time_reached(i_time, load_data.due_time);
      end else if (load_from_start) begin
        head_nxt.desc               = DESC_INDEX_W'(push_r);
        head_nxt.complete           = 1'b0;
        head_nxt.fields.word_offset = free_word_r;
        head_nxt.fields.length      = i_start.length;
        head_nxt.fields.spec        = i_start.spec;
        head_nxt.fields.vidx        = i_start.vidx;
        head_nxt.fields.due_time    = i_start.due_time;
        head_nxt.fields.sum         = '0;
        head_nxt.fields.dropped     = 1'b0;
        head_nxt.fields.generation  = generation_r;
        due_nxt                     = 1'b0;
      end else if (state_r == HEAD_NEED) begin
        head_nxt.desc     = current_r.desc;
        head_nxt.complete = 1'b0;
        head_nxt.fields   = current_r.fields;
        due_nxt           = time_reached(i_time, current_r.fields.due_time);
      end

      // The end of the message in progress reaches the head in the same cycle as the RAM.
      if (end_here && head_nxt.desc == current_r.desc && state_r != HEAD_LOADING) begin
        head_nxt.complete       = 1'b1;
        head_nxt.fields.sum     = i_end.sum;
        head_nxt.fields.dropped = !i_end.ok;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r  <= HEAD_EMPTY;
        urgent_r <= 1'b0;
      end else begin
        state_r  <= state_nxt;
        urgent_r <= (state_nxt == HEAD_NEED) && (urgent_r || (leave && take_here));
      end
    end

    always_ff @(posedge i_clk) begin
      head_r <= head_nxt;
      due_r  <= due_nxt;
    end

    // RELEASE WALK
    // The message at the release pointer goes when it is void or the acknowledged bytes cover
    // it. Unsent and in-flight messages are never covered, because acknowledged bytes never
    // pass the good frame ends. Nothing goes while a retransmission frame of the connection
    // may still read the buffer, from the presented head that a grant may be taking to the
    // frame's end.
    logic release_now;
    logic release_void;
    logic release_held;
    logic [LENGTH_W-1:0] release_length;
    logic [RING_W-1:0] release_nxt;
    logic [SEQ_W-1:0] release_seq_sum;
    logic [SEQ_W-1:0] release_seq_nxt;
    walk_state_e walk_state_r;
    logic [RING_W-1:0] cursor_r;

    assign release_length = queue_r[0];
    assign release_void = void_r[DESC_INDEX_W'(release_r)];
    assign release_held = flight_r != '0 || retx_take_here
        || (walk_state_r == WALK_SHOW && cursor_r == release_r);
    assign release_now = queue_count_r != '0 && !release_held
        && (release_void || credit_r >= ACKED_W'(release_length));
    assign release_nxt = release_r + RING_W'(release_now);
    assign release_seq_sum = release_seq_r + SEQ_W'(release_length);
    assign release_seq_nxt = (release_now && !release_void) ? release_seq_sum : release_seq_r;

    logic [RING_W-1:0] fetched_ahead;

    assign fetched_ahead = fetch_r - release_r;
    assign fetch_request[conn] = fetch_r != push_r && fetched_ahead < RING_W'(QUEUE_DEPTH);
    assign fetch_target[conn] = DESC_INDEX_W'(fetch_r);

    // LENGTH QUEUE
    logic [LENGTH_W-1:0] queue_nxt[QUEUE_DEPTH];
    logic [QUEUE_COUNT_W-1:0] queue_count_nxt;

    always_comb begin
      logic [QUEUE_COUNT_W-1:0] kept;
      queue_nxt = queue_r;
      kept = queue_count_r;
      if (release_now) begin
        for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
          queue_nxt[entry] = queue_r[entry+1];
        end
        kept = queue_count_r - 1'b1;
      end
      queue_count_nxt = kept;
      if (fetched_here) begin
        queue_nxt[kept] = fetch_data;
        queue_count_nxt = kept + 1'b1;
      end
    end

    // COUNTS
    logic [ACKED_W-1:0] credit_added;
    logic [ACKED_W-1:0] credit_nxt;
    logic [ USED_W-1:0] used_nxt;
    logic [ RING_W-1:0] held;

    assign credit_added = credit_r + (release_in_here ? i_release.bytes : '0);
    assign credit_nxt = (release_now && !release_void)
        ? credit_added - ACKED_W'(release_length) : credit_added;
    assign used_nxt = used_r + (start_here ? USED_W'(message_words(
        i_start.length
    )) : '0) - (release_now ? USED_W'(message_words(
        release_length
    )) : '0);
    assign held = push_r - release_r;

    function automatic logic [RING_W-1:0] count_down(input logic [RING_W-1:0] count,
                                                     input logic released);
      return (released && count != '0) ? count - 1'b1 : count;
    endfunction

    // POINTERS AND COUNTS
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || empty_here) begin
        push_r         <= '0;
        send_r         <= '0;
        release_r      <= '0;
        fetch_r        <= '0;
        restored_r     <= 1'b0;
        free_word_r    <= '0;
        used_r         <= '0;
        credit_r       <= '0;
        queue_count_r  <= '0;
        old_count_r    <= '0;
        recent_count_r <= '0;
      end else begin
        if (start_here) begin
          push_r      <= push_r + 1'b1;
          free_word_r <= free_word_r + REGION_W'(message_words(i_start.length));
        end
        if (leave && !restored_r) begin
          send_r <= send_r + 1'b1;
        end
        if (restore_here) begin
          restored_r <= 1'b1;
        end else if (leave) begin
          restored_r <= 1'b0;
        end
        if (release_now) begin
          release_r <= release_r + 1'b1;
        end
        if (fetch_here) begin
          fetch_r <= fetch_r + 1'b1;
        end
        used_r        <= used_nxt;
        credit_r      <= credit_nxt;
        queue_count_r <= queue_count_nxt;
        if (tick) begin
          old_count_r    <= count_down(recent_count_r, release_now);
          recent_count_r <= held - RING_W'(release_now);
        end else begin
          old_count_r    <= count_down(old_count_r, release_now);
          recent_count_r <= count_down(recent_count_r, release_now);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (restore_here) begin
        restored_desc_r <= i_frame_done.desc;
      end
      queue_r <= queue_nxt;
    end

    // The generation counts the opens of the connection since reset.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        generation_r <= '0;
      end else if (open_here) begin
        generation_r <= generation_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        closed_r <= 1'b0;
      end else if (open_here) begin
        closed_r <= 1'b0;
      end else if (close_here) begin
        closed_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        release_seq_r <= '0;
      end else if (open_here) begin
        release_seq_r <= i_open_seq;
      end else begin
        release_seq_r <= release_seq_nxt;
      end
    end

    // ACCEPTED MESSAGES HELD
    // Counted here so that a close knows how many it discards without walking the ring.
    logic accept_here;
    logic cancel_here;
    logic [RING_W-1:0] accepted_nxt;

    assign discard_of_current[conn] = discard_here && head_valid && !head_r.complete;
    assign accept_here = end_here && i_end.ok && !current_void_r && !discard_of_current[conn];
    assign cancel_here = discard_here && head_valid && head_r.complete && !head_r.fields.dropped;
    assign accepted_nxt = accepted_r + RING_W'(accept_here) - RING_W'(cancel_here)
        - RING_W'(release_now && !release_void);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || empty_here) begin
        accepted_r <= '0;
      end else begin
        accepted_r <= accepted_nxt;
      end
    end

    // CLOSE DISCARDS
    // Several connections can close in one cycle, so each keeps its count until it is sent.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= 1'b0;
      end else if (close_here) begin
        pending_r <= accepted_nxt != '0;
      end else if (pending_pick[conn]) begin
        pending_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (close_here) begin
        pending_count_r  <= DISCARD_W'(accepted_nxt);
        pending_reason_r <= i_close_reason[conn];
      end
    end

    assign pending[conn] = pending_r;
    assign pending_count[conn] = pending_count_r;
    assign pending_reason[conn] = pending_reason_r;

    // RETRANSMISSION FRAMES IN FLIGHT
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || empty_here) begin
        flight_r <= '0;
      end else begin
        flight_r <= flight_r + FLIGHT_W'(retx_take_here) - FLIGHT_W'(retx_done_here);
      end
    end

    // RETRANSMISSION WALK
    // The descriptor holds no sequence number, so the walk carries the sequence number of the
    // message at its cursor and adds the length of every non-void message it passes. A message
    // below the limit has ended good, so its descriptor is written and its length is right.
    // Messages from the limit on, in flight or unsent, stop the walk before their length is used.
    logic [SEQ_W-1:0] cursor_seq_r;
    logic [SEQ_W-1:0] limit_r;
    logic [SEQ_W-1:0] candidate_end_r;
    logic candidate_void_r;
    candidate_t candidate_r;
    logic shown_r;
    logic walk_at_end;
    logic cursor_is_current;
    logic covered;
    logic beyond_limit;
    walk_state_e walk_state_nxt;
    logic pass_candidate;  // the cursor moves past the candidate and adds its length
    logic [RING_W-1:0] cursor_nxt;
    logic [SEQ_W-1:0] cursor_seq_nxt;

    assign cursor_is_current = current_valid_r && current_r.conn == CONN_BITS'(conn)
        && current_r.desc == DESC_INDEX_W'(cursor_r);
    assign walk_at_end = cursor_r == send_r || cursor_is_current
        || (restored_r && restored_desc_r == DESC_INDEX_W'(cursor_r));
    assign covered = !seq_before(i_conn_view[conn].snd_una, candidate_end_r);
    assign beyond_limit = !seq_before(cursor_seq_r, limit_r);

    candidate_t candidate_load;

    always_comb begin
      candidate_load.word_offset = load_data.word_offset;
      candidate_load.length      = load_data.length;
      candidate_load.sum         = load_data.sum;
      candidate_load.dropped     = load_data.dropped;
      candidate_load.generation  = load_data.generation;
    end

    assign walk_request[conn] = walk_state_r == WALK_NEED && !walk_at_end;
    assign walk_target[conn]  = DESC_INDEX_W'(cursor_r);

    always_comb begin
      walk_state_nxt = walk_state_r;
      cursor_nxt = cursor_r;
      pass_candidate = 1'b0;
      case (walk_state_r)
        WALK_NEED: begin
          if (walk_at_end) begin
            walk_state_nxt = WALK_IDLE;
          end else if (walk_grant[conn]) begin
            walk_state_nxt = WALK_LOADING;
          end
        end
        WALK_LOADING: walk_state_nxt = WALK_CHECK;
        WALK_CHECK: begin
          if (candidate_void_r) begin
            walk_state_nxt = WALK_NEED;
            cursor_nxt = cursor_r + 1'b1;
          end else if (beyond_limit || candidate_r.dropped) begin
            walk_state_nxt = WALK_IDLE;
          end else if (covered) begin
            walk_state_nxt = WALK_NEED;
            cursor_nxt = cursor_r + 1'b1;
            pass_candidate = 1'b1;
          end else begin
            walk_state_nxt = WALK_SHOW;
          end
        end
        WALK_SHOW: begin
          if (covered || retx_take_here) begin
            walk_state_nxt = WALK_NEED;
            cursor_nxt = cursor_r + 1'b1;
            pass_candidate = 1'b1;
          end
        end
        default: ;
      endcase

      // The cursor never falls behind the release pointer.
      if (release_now && cursor_r == release_r) begin
        cursor_nxt = release_nxt;
        if (walk_state_r != WALK_IDLE) begin
          walk_state_nxt = WALK_NEED;
        end
      end

      if (i_retransmit_start[conn]) begin
        walk_state_nxt = WALK_NEED;
        cursor_nxt = release_nxt;
      end
    end

    // The sequence number is picked by one AND-OR after the adders, with its selects formed
    // beside them, because the release add and the ACK compare would not fit in series.
    logic to_release;
    logic release_adds;

    assign to_release = i_retransmit_start[conn] || close_here
        || (release_now && cursor_r == release_r);
    assign release_adds = release_now && !release_void;
    assign cursor_seq_nxt = ({SEQ_W{to_release && release_adds}} & release_seq_sum)
        | ({SEQ_W{to_release && !release_adds}} & release_seq_r)
        | ({SEQ_W{!to_release && pass_candidate}} & candidate_end_r)
        | ({SEQ_W{!to_release && !pass_candidate}} & cursor_seq_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || empty_here) begin
        walk_state_r <= WALK_IDLE;
        cursor_r     <= '0;
        shown_r      <= 1'b0;
      end else begin
        walk_state_r <= walk_state_nxt;
        cursor_r     <= cursor_nxt;
        shown_r      <= walk_state_r == WALK_SHOW;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cursor_seq_r <= '0;
      end else if (open_here) begin
        cursor_seq_r <= i_open_seq;
      end else begin
        cursor_seq_r <= cursor_seq_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_retransmit_start[conn]) begin
        limit_r <= i_retransmit_single[conn] ? i_conn_view[conn].snd_una + 1'b1
            : i_conn_view[conn].recover;
      end
      if (walk_state_r == WALK_LOADING) begin
        candidate_r      <= candidate_load;
        candidate_void_r <= void_r[DESC_INDEX_W'(cursor_r)];
        candidate_end_r  <= cursor_seq_r + SEQ_W'(load_data.length);
      end
    end

    always_comb begin
      o_retx_head[conn].valid       = walk_state_r == WALK_SHOW;
      o_retx_head[conn].desc        = DESC_INDEX_W'(cursor_r);
      o_retx_head[conn].word_offset = WORD_OFFSET_W'(candidate_r.word_offset);
      o_retx_head[conn].length      = candidate_r.length;
      o_retx_head[conn].sum         = candidate_r.sum;
      o_retx_head[conn].seq         = cursor_seq_r;
      o_retx_head[conn].generation  = candidate_r.generation;
    end

    // EMPTY AND ACKED
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        acked_r <= 1'b0;
        empty_r <= 1'b1;
      end else begin
        acked_r <= release_now && !release_void;
        empty_r <= push_r == release_r && !start_here
            && !(current_active_r && current_r.conn == CONN_BITS'(conn));
      end
    end

    assign acked[conn]   = acked_r;
    assign o_empty[conn] = empty_r;

    // VOID MESSAGES
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        void_r <= '0;
      end else begin
        if (start_here) begin
          void_r[DESC_INDEX_W'(push_r)] <= 1'b0;
        end
        if (discard_here && head_valid) begin
          void_r[head_r.desc] <= 1'b1;
        end
        if (abandon_here) begin
          void_r[i_frame_done.desc] <= 1'b1;
        end
      end
    end

    // OUTPUTS
    assign push_pointer[conn] = push_r;
    assign free_word[conn] = free_word_r;
    assign generation[conn] = generation_r;
    assign head_state[conn] = state_r;
    // Room takes part in the top's connection ready, which must be low in reset.
    assign o_room[conn] = i_rst_n && used_r <= USED_W'(REGION_WORDS - ROOM_WORDS)
        && held != RING_W'(DESCRIPTORS);

    always_comb begin
      o_head[conn].valid       = head_valid;
      o_head[conn].due         = due_now;
      o_head[conn].complete    = head_r.complete;
      o_head[conn].dropped     = head_r.fields.dropped;
      o_head[conn].spec        = head_r.fields.spec;
      o_head[conn].vidx        = head_r.fields.vidx;
      o_head[conn].length      = head_r.fields.length;
      o_head[conn].desc        = head_r.desc;
      o_head[conn].word_offset = WORD_OFFSET_W'(head_r.fields.word_offset);
      o_head[conn].sum         = head_r.fields.sum;
      o_head[conn].generation  = head_r.fields.generation;
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    loading_has_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == HEAD_LOADING |-> load_valid_r && load_conn_r == CONN_BITS'(conn));

    used_within_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= USED_W'(REGION_WORDS));

    ring_within_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held <= RING_W'(DESCRIPTORS) && RING_W'(send_r - release_r) <= held
        && fetched_ahead <= held);

    queue_matches_fetches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        RING_W'(queue_count_r) + RING_W'(fetched_here) <= fetched_ahead);

    credit_never_wraps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || open_here)
        release_in_here |-> ACKED_W'(credit_r + i_release.bytes) >= credit_r);

    restore_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || open_here)
        restore_here |-> !restored_r);

    restore_behind_send :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || open_here)
        restore_here |->
        RING_W'(DESC_INDEX_W'(i_frame_done.desc - DESC_INDEX_W'(release_r)))
        < RING_W'(send_r - release_r));

    release_behind_send :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_now |-> release_r != send_r
        && !(restored_r && restored_desc_r == DESC_INDEX_W'(release_r)));

    cursor_from_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        RING_W'(cursor_r - release_r) <= RING_W'(send_r - release_r)
        && (cursor_r != release_r || cursor_seq_r == release_seq_r));

    no_release_in_retransmission :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_now |-> flight_r == '0 && !retx_take_here);

    retransmit_behind_send :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_state_r == WALK_SHOW |-> RING_W'(cursor_r - release_r) < RING_W'(send_r - release_r)
        && !(restored_r && restored_desc_r == DESC_INDEX_W'(cursor_r)) && !cursor_is_current
        && !candidate_void_r && !candidate_r.dropped && seq_before(
        cursor_seq_r, limit_r
    ));

    retransmit_take_of_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retx_take_here |-> walk_state_r == WALK_SHOW || shown_r);

    flight_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || empty_here)
        (retx_take_here |-> flight_r != '1) and (retx_done_here |-> flight_r != '0));

    accepted_within_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted_r <= held);

    close_count_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) close_here |-> !pending_r);
`endif
  end

  // EVENTS
  // One pending close count goes out per cycle, lowest connection first.
  logic [DISCARD_W-1:0] pick_count;
  close_reason_e pick_reason;
  txbuf_events_t events_r;
  conn_mask_t acked_bits_r;

  assign pending_pick = lowest_request(pending);

  always_comb begin
    logic [DISCARD_W-1:0] count;
    logic [1:0] reason;
    count  = '0;
    reason = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      count |= pending_pick[conn] ? pending_count[conn] : '0;
      reason |= pending_pick[conn] ? pending_reason[conn] : '0;
    end
    pick_count  = count;
    pick_reason = close_reason_e'(reason);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_bits_r <= '0;
      events_r     <= '0;
    end else begin
      acked_bits_r            <= acked;
      events_r.acked          <= count_ones(acked_bits_r);
      events_r.discarded      <= pick_count;
      events_r.discard_reason <= pick_reason;
    end
  end

  assign o_events = events_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WORDS_W-1:0] words_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_left_r <= '0;
    end else if (i_start_valid) begin
      words_left_r <= message_words(i_start.length) - WORDS_W'(i_write_valid);
    end else if (i_write_valid) begin
      words_left_r <= words_left_r - 1'b1;
    end
  end

  start_with_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> i_write_valid);

  start_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> 32'(i_start.conn) < CONNECTIONS && o_room[start_conn]
      && i_start.length != '0 && 32'(i_start.length) <= MAX_MESSAGE_BYTES);

  one_message_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && current_active_r |-> i_end_valid);

  end_of_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> current_active_r && CONN_BITS'(i_end.conn) == current_r.conn);

  writes_within_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && !i_start_valid |-> current_active_r && words_left_r != '0);

  take_of_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_valid |-> head_state[CONN_BITS'(i_grant_event.conn)] == HEAD_VALID
      && o_head[CONN_BITS'(i_grant_event.conn)].length == i_grant_event.length);

  discard_of_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard_valid |-> head_state[CONN_BITS'(i_discard.conn)] == HEAD_VALID);

  read_never_meets_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && write_valid_r |->
      {CONN_BITS'(i_read_conn), REGION_W'(i_read_word)} != {write_conn_r, write_word_r});

  connections_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_read_valid || 32'(i_read_conn) < CONNECTIONS)
      && (!i_grant_event_valid || 32'(i_grant_event.conn) < CONNECTIONS)
      && (!i_discard_valid || 32'(i_discard.conn) < CONNECTIONS)
      && (!i_frame_done_valid || 32'(i_frame_done.conn) < CONNECTIONS)
      && (!i_release_valid || 32'(i_release.conn) < CONNECTIONS)
      && (!i_open_valid || 32'(i_open_conn) < CONNECTIONS));
`endif

  // Fields that only the other units use
  logic unused_view;

  always_comb begin
    unused_view = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      unused_view ^= ^{
        i_conn_view[conn].state,
        i_conn_view[conn].generation,
        i_conn_view[conn].snd_gnt,
        i_conn_view[conn].snd_nxt,
        i_conn_view[conn].rcv_nxt,
        i_conn_view[conn].snd_wnd,
        i_conn_view[conn].pending_ack,
        i_conn_view[conn].fin_received,
        i_conn_view[conn].go_back,
        i_conn_view[conn].probe,
        i_conn_view[conn].dup_count,
        i_conn_view[conn].retries,
        i_conn_view[conn].backoff,
        i_conn_view[conn].timer_running,
        i_conn_view[conn].timer_ticks
      };
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    i_discard.spec,
    i_discard.vidx,
    i_discard.dropped,
    i_discard.late,
    i_frame_done.length,
    i_frame_done.late,
    i_frame_done.spec,
    i_frame_done.vidx,
    i_frame_done.ack,
    i_end.conn,
    i_grant_event.length,
    i_read_conn,
    i_read_word,
    i_start.conn
  };

endmodule
