// One connection of the send buffer, with its message ring and head, release walk and retransmission walk.
module prg_oe_txbuf_walk
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096,
    parameter int unsigned CONN_INDEX = 0,
    localparam int unsigned CONN_BITS = $clog2(CONNECTIONS),
    localparam int unsigned REGION_W = $clog2(SEND_BUFFER / BEAT_BYTES),
    localparam int unsigned RING_W = DESC_INDEX_W + 1,  // ring pointer with its lap bit
    localparam int unsigned DESCRIPTOR_W = REGION_W + LENGTH_W + VERDICT_INDEX_W + TIME_W + SUM_W
        + GENERATION_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time,
    input logic i_tick,
    // MESSAGE WRITE
    input logic i_start_valid,
    input logic [CONN_BITS-1:0] i_start_conn,
    input msg_start_t i_start,
    input logic i_end_valid,
    input msg_end_t i_end,
    input logic i_current_valid,
    input logic i_current_active,
    input logic i_current_void,
    input logic [CONN_BITS-1:0] i_current_conn,
    input logic [DESC_INDEX_W-1:0] i_current_desc,
    input logic [DESCRIPTOR_W-1:0] i_current_fields,
    output logic [RING_W-1:0] o_push_pointer,
    output logic [REGION_W-1:0] o_free_word,
    output logic [GENERATION_W-1:0] o_generation,
    output logic o_room,
    // HEAD
    output msg_head_t o_head,
    input logic i_take_valid,
    input logic i_retx_take_valid,
    input logic [CONN_W-1:0] i_grant_conn,
    input logic i_discard_valid,
    input logic [CONN_W-1:0] i_discard_conn,
    input logic [GENERATION_W-1:0] i_discard_generation,
    input logic i_done_valid,
    input logic i_retx_done_valid,
    input logic [CONN_W-1:0] i_done_conn,
    input logic [GENERATION_W-1:0] i_done_generation,
    input logic i_done_good,
    input logic i_done_dropped,
    input logic [DESC_INDEX_W-1:0] i_done_desc,
    output logic o_discard_of_current,
    // DESCRIPTOR READ
    output logic o_load_request,
    output logic o_load_urgent,
    output logic [DESC_INDEX_W-1:0] o_load_target,
    output logic o_load_target_old,
    input logic i_load_grant,
    input logic i_load_valid,
    input logic [CONN_BITS-1:0] i_load_conn,
    input logic i_load_old,
    input logic [DESCRIPTOR_W-1:0] i_load_data,
    output logic o_walk_request,
    output logic [DESC_INDEX_W-1:0] o_walk_target,
    input logic i_walk_grant,
    // LENGTH READ
    output logic o_fetch_request,
    output logic [DESC_INDEX_W-1:0] o_fetch_target,
    input logic i_fetch_grant,
    input logic i_fetch_valid,
    input logic [CONN_BITS-1:0] i_fetch_conn,
    input logic [LENGTH_W-1:0] i_fetch_data,
    // RELEASE AND OPEN
    input logic i_release_valid,
    input ack_release_t i_release,
    input logic i_open_valid,
    input logic [CONN_W-1:0] i_open_conn,
    input logic [SEQ_W-1:0] i_open_seq,
    output logic o_acked,
    output logic o_empty,
    // RETRANSMISSION AND CLOSE
    input logic [SEQ_W-1:0] i_snd_una,
    input logic [SEQ_W-1:0] i_recover,
    input logic i_close,
    input logic i_retransmit_start,
    input logic i_retransmit_single,
    output retx_head_t o_retx_head,
    output logic o_resend_owed,
    output logic [RING_W-1:0] o_accepted_after  // held messages that ended ok after this cycle
);

  localparam int unsigned REGION_WORDS = SEND_BUFFER / BEAT_BYTES;
  localparam int unsigned USED_W = REGION_W + 1;
  localparam int unsigned ROOM_WORDS = MAX_MESSAGE_BEATS;
  localparam int unsigned QUEUE_DEPTH = 3;  // lengths fetched ahead of the release pointer
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FLIGHT_W = 3;  // retransmission frames of one connection in flight

  // TYPES
  // Same layout as the descriptor RAM word of the send buffer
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

  // HELPERS
  function automatic logic time_reached(input logic [TIME_W-1:0] now,
                                        input logic [TIME_W-1:0] due_time);
    logic [TIME_W-1:0] difference;
    difference = now - due_time;
    return !difference[TIME_W-1];
  endfunction

  // Modulo 2^32 order: a is before b
  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  // RAM READ DATA
  descriptor_t load_data;
  descriptor_t current_fields;

  assign load_data = i_load_data;
  assign current_fields = i_current_fields;

  // STATE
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
  logic acked_r;
  logic empty_r;

  // Events of this connection
  logic open_here;
  logic empty_here;
  logic start_here;
  logic end_here;
  logic take_here;
  logic discard_here;
  logic done_here;
  logic restore_here;
  logic abandon_here;
  logic release_in_here;
  logic fetched_here;
  logic retx_take_here;
  logic retx_done_here;

  assign open_here = i_open_valid && i_open_conn == CONN_W'(CONN_INDEX);
  assign empty_here = open_here || i_close;
  assign start_here = i_start_valid && i_start_conn == CONN_BITS'(CONN_INDEX);
  assign end_here = i_end_valid && i_current_valid && i_current_conn == CONN_BITS'(CONN_INDEX);
  assign take_here = i_take_valid && i_grant_conn == CONN_W'(CONN_INDEX) && !closed_r;
  assign discard_here = i_discard_valid && i_discard_conn == CONN_W'(CONN_INDEX)
      && i_discard_generation == generation_r && !closed_r;
  assign done_here = i_done_valid && i_done_conn == CONN_W'(CONN_INDEX)
      && i_done_generation == generation_r && !closed_r;
  assign retx_take_here = i_retx_take_valid && i_grant_conn == CONN_W'(CONN_INDEX) && !closed_r;
  assign retx_done_here = i_retx_done_valid && i_done_conn == CONN_W'(CONN_INDEX)
      && i_done_generation == generation_r && !closed_r;
  assign restore_here = done_here && !i_done_good && !i_done_dropped;
  assign abandon_here = done_here && !i_done_good && i_done_dropped;
  assign release_in_here = i_release_valid && i_release.conn == CONN_W'(CONN_INDEX) && !closed_r;
  assign fetched_here = i_fetch_valid && i_fetch_conn == CONN_BITS'(CONN_INDEX);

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
  assign target_is_current = i_current_valid && i_current_conn == CONN_BITS'(CONN_INDEX)
      && i_current_desc == target;
  assign target_distance = target - DESC_INDEX_W'(release_r);

  assign o_load_request = state_r == HEAD_NEED && !ring_empty && !target_is_current;
  assign o_load_urgent = urgent_r;
  assign o_load_target = target;
  assign o_load_target_old = RING_W'(target_distance) < old_count_r;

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
          end else if (i_load_grant) begin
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
      due_nxt           = i_load_old || time_reached(i_time, load_data.due_time);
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
      head_nxt.desc     = i_current_desc;
      head_nxt.complete = 1'b0;
      head_nxt.fields   = current_fields;
      due_nxt           = time_reached(i_time, current_fields.due_time);
    end

    // The end of the message in progress reaches the head in the same cycle as the RAM.
    if (end_here && head_nxt.desc == i_current_desc && state_r != HEAD_LOADING) begin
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

  assign fetched_ahead   = fetch_r - release_r;
  assign o_fetch_request = fetch_r != push_r && fetched_ahead < RING_W'(QUEUE_DEPTH);
  assign o_fetch_target  = DESC_INDEX_W'(fetch_r);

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
      queue_nxt[kept] = i_fetch_data;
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
      if (i_fetch_grant) begin
        fetch_r <= fetch_r + 1'b1;
      end
      used_r        <= used_nxt;
      credit_r      <= credit_nxt;
      queue_count_r <= queue_count_nxt;
      if (i_tick) begin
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
      restored_desc_r <= i_done_desc;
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
    end else if (i_close) begin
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

  assign o_discard_of_current = discard_here && head_valid && !head_r.complete;
  assign accept_here = end_here && i_end.ok && !i_current_void && !o_discard_of_current;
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

  assign o_accepted_after = accepted_nxt;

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
  logic limit_reached;
  walk_state_e walk_state_nxt;
  logic pass_candidate;  // the cursor moves past the candidate and adds its length
  logic [RING_W-1:0] cursor_nxt;
  logic [SEQ_W-1:0] cursor_seq_nxt;

  assign cursor_is_current = i_current_valid && i_current_conn == CONN_BITS'(CONN_INDEX)
      && i_current_desc == DESC_INDEX_W'(cursor_r);
  assign walk_at_end = cursor_r == send_r || cursor_is_current
      || (restored_r && restored_desc_r == DESC_INDEX_W'(cursor_r));
  assign covered = !seq_before(i_snd_una, candidate_end_r);
  assign beyond_limit = !seq_before(cursor_seq_r, limit_r);
  assign limit_reached = !seq_before(i_snd_una, limit_r);

  candidate_t candidate_load;

  always_comb begin
    candidate_load.word_offset = load_data.word_offset;
    candidate_load.length      = load_data.length;
    candidate_load.sum         = load_data.sum;
    candidate_load.dropped     = load_data.dropped;
    candidate_load.generation  = load_data.generation;
  end

  assign o_walk_request = walk_state_r == WALK_NEED && !walk_at_end;
  assign o_walk_target  = DESC_INDEX_W'(cursor_r);

  always_comb begin
    walk_state_nxt = walk_state_r;
    cursor_nxt = cursor_r;
    pass_candidate = 1'b0;
    case (walk_state_r)
      WALK_NEED: begin
        if (walk_at_end) begin
          walk_state_nxt = WALK_IDLE;
        end else if (i_walk_grant) begin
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

    // An ACK at or past the limit leaves nothing to resend. For a fast retransmission it is
    // the advancing ACK that withdraws it, even when it ends inside the message.
    if (walk_state_r != WALK_IDLE && limit_reached) begin
      walk_state_nxt = WALK_IDLE;
    end

    if (i_retransmit_start) begin
      walk_state_nxt = WALK_NEED;
      cursor_nxt = release_nxt;
    end
  end

  // The sequence number is picked by one AND-OR after the adders, with its selects formed
  // beside them, because the release add and the ACK compare would not fit in series.
  logic to_release;
  logic release_adds;

  assign to_release = i_retransmit_start || i_close || (release_now && cursor_r == release_r);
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
    if (i_retransmit_start) begin
      limit_r <= i_retransmit_single ? i_snd_una + 1'b1 : i_recover;
    end
    if (walk_state_r == WALK_LOADING) begin
      candidate_r      <= candidate_load;
      candidate_void_r <= void_r[DESC_INDEX_W'(cursor_r)];
      candidate_end_r  <= cursor_seq_r + SEQ_W'(load_data.length);
    end
  end

  // RESENDS OWED
  // Set by the start itself and cleared once no message before the limit is left to resend,
  // so the scheduler holds the connection's other frames for exactly that long. The walk
  // shows no head between its messages, which is why the head alone cannot tell.
  logic owed_r;
  logic last_passed;

  assign last_passed = pass_candidate && !seq_before(candidate_end_r, limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || empty_here) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= i_retransmit_start || (owed_r && walk_state_nxt != WALK_IDLE && !last_passed);
    end
  end

  assign o_resend_owed = i_retransmit_start || owed_r;

  always_comb begin
    o_retx_head.valid       = walk_state_r == WALK_SHOW;
    o_retx_head.desc        = DESC_INDEX_W'(cursor_r);
    o_retx_head.word_offset = WORD_OFFSET_W'(candidate_r.word_offset);
    o_retx_head.length      = candidate_r.length;
    o_retx_head.sum         = candidate_r.sum;
    o_retx_head.seq         = cursor_seq_r;
    o_retx_head.generation  = candidate_r.generation;
  end

  // EMPTY AND ACKED
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_r <= 1'b0;
      empty_r <= 1'b1;
    end else begin
      acked_r <= release_now && !release_void;
      empty_r <= push_r == release_r && !start_here
          && !(i_current_active && i_current_conn == CONN_BITS'(CONN_INDEX));
    end
  end

  assign o_acked = acked_r;
  assign o_empty = empty_r;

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
        void_r[i_done_desc] <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign o_push_pointer = push_r;
  assign o_free_word = free_word_r;
  assign o_generation = generation_r;
  // Room takes part in the top's connection ready, which must be low in reset.
  assign o_room = i_rst_n && used_r <= USED_W'(REGION_WORDS - ROOM_WORDS)
      && held != RING_W'(DESCRIPTORS);

  always_comb begin
    o_head.valid       = head_valid;
    o_head.due         = due_now;
    o_head.complete    = head_r.complete;
    o_head.dropped     = head_r.fields.dropped;
    o_head.spec        = head_r.fields.spec;
    o_head.vidx        = head_r.fields.vidx;
    o_head.length      = head_r.fields.length;
    o_head.desc        = head_r.desc;
    o_head.word_offset = WORD_OFFSET_W'(head_r.fields.word_offset);
    o_head.sum         = head_r.fields.sum;
    o_head.generation  = head_r.fields.generation;
  end
  // Fields that only the shared part of the send buffer uses
  logic unused_inputs;
  assign unused_inputs = ^{i_start.conn, i_end.conn};

  // ASSERTIONS
`ifndef SYNTHESIS
  loading_has_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == HEAD_LOADING |-> i_load_valid && i_load_conn == CONN_BITS'(CONN_INDEX));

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
      RING_W'(DESC_INDEX_W'(i_done_desc - DESC_INDEX_W'(release_r)))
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

  shown_while_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_state_r == WALK_SHOW |-> owed_r);

  owed_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r |-> walk_state_r != WALK_IDLE);

  accepted_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted_r <= held);

`endif
endmodule
