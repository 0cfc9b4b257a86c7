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
    output logic          [  CONNECTIONS-1:0] o_resend_owed,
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
  localparam int unsigned RING_W = DESC_INDEX_W + 1;  // ring pointer with its lap bit
  localparam int unsigned AGE_TICK_W = 8;  // descriptor ages are counted in ticks of 256 cycles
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
    logic [CONN_BITS-1:0]    conn;
    logic [DESC_INDEX_W-1:0] desc;
    descriptor_t             fields;
  } current_t;

  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  // HELPERS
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
    logic [RING_W-1:0] accepted_after;

    prg_oe_txbuf_walk #(
        .CONNECTIONS(CONNECTIONS),
        .SEND_BUFFER(SEND_BUFFER),
        .CONN_INDEX (conn)
    ) u_walk (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_time              (i_time),
        .i_tick              (tick),
        .i_start_valid       (i_start_valid),
        .i_start_conn        (start_conn),
        .i_start             (i_start),
        .i_end_valid         (i_end_valid),
        .i_end               (i_end),
        .i_current_valid     (current_valid_r),
        .i_current_active    (current_active_r),
        .i_current_void      (current_void_r),
        .i_current_conn      (current_r.conn),
        .i_current_desc      (current_r.desc),
        .i_current_fields    (current_r.fields),
        .o_push_pointer      (push_pointer[conn]),
        .o_free_word         (free_word[conn]),
        .o_generation        (generation[conn]),
        .o_room              (o_room[conn]),
        .o_head              (o_head[conn]),
        .i_take_valid        (take_valid),
        .i_retx_take_valid   (retx_take_valid),
        .i_grant_conn        (i_grant_event.conn),
        .i_discard_valid     (i_discard_valid),
        .i_discard_conn      (i_discard.conn),
        .i_discard_generation(i_discard.generation),
        .i_done_valid        (done_valid),
        .i_retx_done_valid   (retx_done_valid),
        .i_done_conn         (i_frame_done.conn),
        .i_done_generation   (i_frame_done.generation),
        .i_done_good         (i_frame_done.good),
        .i_done_dropped      (i_frame_done.dropped),
        .i_done_desc         (i_frame_done.desc),
        .o_discard_of_current(discard_of_current[conn]),
        .o_load_request      (load_request[conn]),
        .o_load_urgent       (load_urgent[conn]),
        .o_load_target       (load_target[conn]),
        .o_load_target_old   (load_target_old[conn]),
        .i_load_grant        (load_grant[conn]),
        .i_load_valid        (load_valid_r),
        .i_load_conn         (load_conn_r),
        .i_load_old          (load_old_r),
        .i_load_data         (load_data),
        .o_walk_request      (walk_request[conn]),
        .o_walk_target       (walk_target[conn]),
        .i_walk_grant        (walk_grant[conn]),
        .o_fetch_request     (fetch_request[conn]),
        .o_fetch_target      (fetch_target[conn]),
        .i_fetch_grant       (fetch_grant[conn]),
        .i_fetch_valid       (fetch_valid_r),
        .i_fetch_conn        (fetch_conn_r),
        .i_fetch_data        (fetch_data),
        .i_release_valid     (i_release_valid),
        .i_release           (i_release),
        .i_open_valid        (i_open_valid),
        .i_open_conn         (i_open_conn),
        .i_open_seq          (i_open_seq),
        .o_acked             (acked[conn]),
        .o_empty             (o_empty[conn]),
        .i_snd_una           (i_conn_view[conn].snd_una),
        .i_recover           (i_conn_view[conn].recover),
        .i_close             (i_close[conn]),
        .i_retransmit_start  (i_retransmit_start[conn]),
        .i_retransmit_single (i_retransmit_single[conn]),
        .o_retx_head         (o_retx_head[conn]),
        .o_resend_owed       (o_resend_owed[conn]),
        .o_accepted_after    (accepted_after)
    );

    // CLOSE DISCARDS
    // Several connections can close in one cycle, so each keeps its count until it is sent.
    logic pending_r;
    logic [DISCARD_W-1:0] pending_count_r;
    close_reason_e pending_reason_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= 1'b0;
      end else if (i_close[conn]) begin
        pending_r <= accepted_after != '0;
      end else if (pending_pick[conn]) begin
        pending_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_close[conn]) begin
        pending_count_r  <= DISCARD_W'(accepted_after);
        pending_reason_r <= i_close_reason[conn];
      end
    end

    assign pending[conn] = pending_r;
    assign pending_count[conn] = pending_count_r;
    assign pending_reason[conn] = pending_reason_r;

    // ASSERTIONS
`ifndef SYNTHESIS
    close_count_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close[conn] |-> !pending_r);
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
  logic [MESSAGE_WORDS_W-1:0] words_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_left_r <= '0;
    end else if (i_start_valid) begin
      words_left_r <= message_words(i_start.length) - MESSAGE_WORDS_W'(i_write_valid);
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
      take_valid |-> o_head[CONN_BITS'(i_grant_event.conn)].valid
      && o_head[CONN_BITS'(i_grant_event.conn)].length == i_grant_event.length);

  discard_of_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard_valid |-> o_head[CONN_BITS'(i_discard.conn)].valid);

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
