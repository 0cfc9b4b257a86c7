// Message input: framing checks, payload sum, send-buffer writes and the verdict queue.
module prg_oe_txin
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // MESSAGE IN
    input  logic                             i_msg_tvalid,
    output logic                             o_msg_tready,
    input  logic           [     BEAT_W-1:0] i_msg_tdata,
    input  logic                             i_msg_tlast,
    input  logic           [ MSG_USER_W-1:0] i_msg_tuser,
    // VERDICT IN
    input  logic                             i_verdict_valid,
    output logic                             o_verdict_ready,
    input  logic                             i_verdict_pass,
    // STATE OF THE ENGINE
    input  logic           [CONNECTIONS-1:0] i_conn_ready,
    input  logic           [CONNECTIONS-1:0] i_conn_established,
    input  conn_view_t                       i_conn_view       [CONNECTIONS],
    input  logic           [CONNECTIONS-1:0] i_close,
    input  logic           [     TIME_W-1:0] i_time,
    input  logic           [            7:0] i_verdict_latency,
    // SEND BUFFER
    output logic                             o_start_valid,
    output msg_start_t                       o_start,
    output logic                             o_write_valid,
    output logic           [     BEAT_W-1:0] o_write_data,
    output logic                             o_end_valid,
    output msg_end_t                         o_end,
    // VERDICT TABLE
    output verdict_state_e                   o_verdict_state   [   VERDICTS],
    input  logic                             i_frame_done_valid,
    input  frame_done_t                      i_frame_done,
    input  logic                             i_discard_valid,
    input  discard_t                         i_discard,
    // EVENT COUNTS
    output txin_events_t                     o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned WORDS_PER_BEAT = BEAT_W / SUM_W;
  localparam int unsigned BEATS_W = $clog2(2 * MAX_MESSAGE_BEATS + 1);  // beats of any tuser length
  localparam int unsigned EARLIEST_DELAY = 1;
  localparam int unsigned START_LEAD = 3;  // cycles from arbitration to the first frame beat

  typedef enum logic [1:0] {
    INPUT_IDLE    = 2'd0,  // waiting for a first beat
    INPUT_RECEIVE = 2'd1,  // beats of an accepted message
    INPUT_DISCARD = 2'd2   // beats of a dropped message, up to its tlast
  } input_state_e;

  typedef logic [VERDICTS-1:0] verdict_mask_t;

  // ONES' COMPLEMENT SUM
  // Carry-save rows work modulo 2^16 - 1 when the carry out of bit 15 wraps into bit 0. The
  // running sum stays a pair of words, so a beat passes only full-adder rows between the input
  // and the register, and the one add that propagates a carry follows the end register.
  typedef logic [SUM_W-1:0] word_t;

  function automatic logic [2*SUM_W-1:0] carry_save(input word_t first, input word_t second,
                                                    input word_t third);
    word_t sum;
    word_t carry;
    sum   = first ^ second ^ third;
    carry = (first & second) | (first & third) | (second & third);
    return {sum, carry[SUM_W-2:0], carry[SUM_W-1]};
  endfunction

  // The pair and eight words reduce to two in five rows of 10, 7, 5, 4, 3 and 2 words
  function automatic logic [2*SUM_W-1:0] beat_sum(input logic [2*SUM_W-1:0] running,
                                                  input logic [BEAT_W-1:0] data);
    word_t row0[10];
    word_t row1[ 7];
    word_t row2[ 5];
    word_t row3[ 4];
    word_t row4[ 3];
    {row0[0], row0[1]} = running;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      row0[word+2] = {data[16*word+:8], data[16*word+8+:8]};  // byte 2k is the high byte
    end
    for (int group = 0; group < 3; group++) begin
      {row1[2*group], row1[2*group+1]} =
          carry_save(row0[3*group], row0[3*group+1], row0[3*group+2]);
    end
    row1[6] = row0[9];
    for (int group = 0; group < 2; group++) begin
      {row2[2*group], row2[2*group+1]} =
          carry_save(row1[3*group], row1[3*group+1], row1[3*group+2]);
    end
    row2[4] = row1[6];
    {row3[0], row3[1]} = carry_save(row2[0], row2[1], row2[2]);
    row3[2] = row2[3];
    row3[3] = row2[4];
    {row4[0], row4[1]} = carry_save(row3[0], row3[1], row3[2]);
    row4[2] = row3[3];
    return carry_save(row4[0], row4[1], row4[2]);
  endfunction

  function automatic verdict_mask_t lowest_free(input verdict_mask_t free);
    return free & (~free + 1'b1);
  endfunction

  function automatic logic [VERDICT_INDEX_W-1:0] verdict_index(input verdict_mask_t onehot);
    logic [VERDICT_INDEX_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < VERDICTS; entry++) begin
      index |= onehot[entry] ? VERDICT_INDEX_W'(entry) : '0;
    end
    return index;
  endfunction

  // STATE
  input_state_e state_r;
  logic [BEATS_W-1:0] expected_r;  // beats still due up to the expected last beat
  logic [BEAT_BYTES_W-1:0] last_byte_r;  // index of the last payload byte in the last beat
  logic [CONN_W-1:0] conn_r;
  logic [2*SUM_W-1:0] sum_r;  // carry-save pair
  logic end_valid_r;
  logic [CONN_W-1:0] end_conn_r;
  logic end_ok_r;
  logic [2*SUM_W-1:0] end_sum_r;
  txin_events_t events_r;
  verdict_state_e verdict_r[VERDICTS];
  verdict_mask_t done_r;
  logic [CONN_W-1:0] entry_conn_r[VERDICTS];
  logic [GENERATION_W-1:0] entry_generation_r[VERDICTS];

  // FIRST BEAT FIELDS
  logic [LENGTH_W-1:0] tuser_length;
  logic [CONN_W-1:0] tuser_conn;
  logic tuser_spec;
  logic [BEATS_W-1:0] tuser_beats;
  logic length_ok;
  logic conn_in_range;
  logic conn_open;
  logic conn_ok;
  logic start_ok;

  assign tuser_length = i_msg_tuser[MSG_USER_LENGTH_LSB+:LENGTH_W];
  assign tuser_conn = i_msg_tuser[MSG_USER_CONN_LSB+:CONN_W];
  assign tuser_spec = i_msg_tuser[MSG_USER_SPEC_BIT];
  assign tuser_beats = BEATS_W'(({1'b0, tuser_length} + (LENGTH_W + 1)'(BEAT_BYTES - 1))
      >> BEAT_BYTES_W);
  assign length_ok = tuser_length != '0 && 32'(tuser_length) <= MAX_MESSAGE_BYTES;
  assign conn_in_range = 32'(tuser_conn) < CONNECTIONS;
  assign conn_open = conn_in_range && i_conn_established[CONN_BITS'(tuser_conn)];
  assign conn_ok = conn_in_range && i_conn_ready[CONN_BITS'(tuser_conn)];
  assign start_ok = length_ok && conn_ok;

  // HANDSHAKE
  logic verdict_transfer;
  logic full;
  logic transfer;
  logic first_beat;
  logic body_beat;
  logic expected_last;
  logic closing;

  assign o_msg_tready = i_rst_n && (expected_r != '0 || !full);
  assign transfer = i_msg_tvalid && o_msg_tready;
  assign first_beat = transfer && state_r == INPUT_IDLE;
  assign body_beat = transfer && state_r == INPUT_RECEIVE;
  assign expected_last = expected_r == BEATS_W'(1);
  assign closing = i_close[CONN_BITS'(conn_r)];

  // DUE TIME
  // The earliest arbitration cycle is the latest of the cycle after the first beat, the one
  // that lets the payload sum arrive (n - 3), and for a speculative message the one that puts
  // the last frame beat after the verdict (VERDICT_LATENCY + 2 - fb - 3). With the length split
  // as 16 h + l, n = h + (l != 0) and fb = h + 4 + (l >= 11). The time-base terms come from
  // registers, so only one add with a carry-in follows the length field, and the choice is
  // made on small sums beside it.
  logic [4:0] length_high;
  logic [3:0] length_low;
  logic beats_round;  // l != 0
  logic frame_round;  // l >= 11
  logic [TIME_W-1:0] time_beats;
  logic [TIME_W-1:0] time_verdict;
  logic [TIME_W-1:0] due_earliest;
  logic [TIME_W-1:0] due_beats;
  logic [TIME_W-1:0] due_verdict;
  logic [7:0] verdict_floor;  // smallest latency for which the verdict term exceeds 1
  logic [7:0] verdict_beats_floor;  // smallest latency for which it exceeds the beats term
  logic beats_later;
  logic verdict_later;

  always_comb begin
    length_high = tuser_length[8:4];
    length_low = tuser_length[3:0];
    beats_round = length_low != '0;
    frame_round = length_low >= 4'd11;

    time_beats = i_time - TIME_W'(START_LEAD);
    time_verdict = i_time + TIME_W'(i_verdict_latency) - TIME_W'(START_LEAD + 2);
    due_earliest = i_time + TIME_W'(EARLIEST_DELAY);
    due_beats = time_beats + TIME_W'(length_high) + TIME_W'(beats_round);
    due_verdict = time_verdict + ~TIME_W'(length_high) + TIME_W'(!frame_round);

    verdict_floor = 8'(length_high) + 8'(frame_round) + 8'(EARLIEST_DELAY + START_LEAD + 2);
    verdict_beats_floor = {2'b0, length_high, 1'b0} + 8'(beats_round) + 8'(frame_round) + 8'd2;
    beats_later = tuser_length > LENGTH_W'((START_LEAD + EARLIEST_DELAY) * BEAT_BYTES);
    verdict_later = tuser_spec && i_verdict_latency > verdict_floor
        && i_verdict_latency > verdict_beats_floor;
  end

  // SEND-BUFFER STREAM
  verdict_mask_t free_entries;
  verdict_mask_t allocate;

  assign allocate = lowest_free(free_entries);

  always_comb begin
    o_start_valid  = first_beat && start_ok;
    o_start.conn   = tuser_conn;
    o_start.length = tuser_length;
    o_start.spec   = tuser_spec;
    o_start.vidx   = verdict_index(allocate);
    if (verdict_later) begin
      o_start.due_time = due_verdict;
    end else if (beats_later) begin
      o_start.due_time = due_beats;
    end else begin
      o_start.due_time = due_earliest;
    end
    o_write_valid = o_start_valid || body_beat;
    o_write_data  = i_msg_tdata;
  end

  // MESSAGE STATE
  input_state_e state_nxt;
  logic [BEATS_W-1:0] expected_nxt;
  logic end_nxt;
  logic end_ok_nxt;
  txin_events_t events_nxt;

  always_comb begin
    state_nxt    = state_r;
    expected_nxt = (transfer && expected_r != '0) ? expected_r - 1'b1 : expected_r;
    end_nxt      = 1'b0;
    end_ok_nxt   = 1'b0;
    events_nxt   = '0;

    case (state_r)
      INPUT_IDLE: begin
        if (first_beat) begin
          expected_nxt = (tuser_beats != '0) ? tuser_beats - 1'b1 : '0;
          if (!length_ok) begin
            events_nxt.drop_length = 1'b1;
          end else if (!conn_open) begin
            events_nxt.drop_connection = 1'b1;
          end else if (!conn_ok) begin
            events_nxt.drop_room = 1'b1;
          end
          if (!start_ok) begin
            state_nxt = i_msg_tlast ? INPUT_IDLE : INPUT_DISCARD;
          end else if (tuser_beats == BEATS_W'(1)) begin
            end_nxt    = 1'b1;
            end_ok_nxt = i_msg_tlast;
            events_nxt.accepted = i_msg_tlast;
            events_nxt.drop_long = !i_msg_tlast;
            state_nxt = i_msg_tlast ? INPUT_IDLE : INPUT_DISCARD;
          end else if (i_msg_tlast) begin
            end_nxt = 1'b1;
            events_nxt.drop_short = 1'b1;
          end else begin
            state_nxt = INPUT_RECEIVE;
          end
        end
      end
      INPUT_RECEIVE: begin
        // The connection is already closed when a beat of this cycle arrives, the last included
        if (closing) begin
          end_nxt = 1'b1;
          events_nxt.drop_connection = 1'b1;
          state_nxt = (transfer && i_msg_tlast) ? INPUT_IDLE : INPUT_DISCARD;
        end else if (!i_msg_tvalid) begin
          end_nxt = 1'b1;
          events_nxt.drop_gap = 1'b1;
          state_nxt = INPUT_DISCARD;
        end else if (expected_last) begin
          end_nxt    = 1'b1;
          end_ok_nxt = i_msg_tlast;
          events_nxt.accepted = i_msg_tlast;
          events_nxt.drop_long = !i_msg_tlast;
          state_nxt = i_msg_tlast ? INPUT_IDLE : INPUT_DISCARD;
        end else if (i_msg_tlast) begin
          end_nxt = 1'b1;
          events_nxt.drop_short = 1'b1;
          state_nxt = INPUT_IDLE;
        end
      end
      default: begin
        if (transfer && i_msg_tlast) begin
          state_nxt = INPUT_IDLE;
        end
      end
    endcase

    // A message that ends before its expected count no longer holds the ready high.
    if (state_nxt == INPUT_IDLE) begin
      expected_nxt = '0;
    end

    events_nxt.verdict_pass   = verdict_transfer && i_verdict_pass;
    events_nxt.verdict_cancel = verdict_transfer && !i_verdict_pass;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= INPUT_IDLE;
      expected_r  <= '0;
      end_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      expected_r  <= expected_nxt;
      end_valid_r <= end_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      last_byte_r <= BEAT_BYTES_W'(tuser_length - 1'b1);
      conn_r      <= tuser_conn;
    end
  end

  // PAYLOAD SUM
  // Bytes past the length in the last beat count as zero, which also pads an odd length.
  logic [BEAT_BYTES_W-1:0] last_byte;
  logic [BEAT_W-1:0] payload;
  logic [2*SUM_W-1:0] sum_nxt;

  always_comb begin
    last_byte = first_beat ? BEAT_BYTES_W'(tuser_length - 1'b1) : last_byte_r;
    payload   = i_msg_tdata;
    if ((first_beat && tuser_beats == BEATS_W'(1)) || (body_beat && expected_last)) begin
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        if (BEAT_BYTES_W'(byte_index) > last_byte) begin
          payload[8*byte_index+:8] = '0;
        end
      end
    end
    sum_nxt = beat_sum(first_beat ? '0 : sum_r, payload);
  end

  always_ff @(posedge i_clk) begin
    if (first_beat || body_beat) begin
      sum_r <= sum_nxt;
    end
  end

  // END EVENT
  always_ff @(posedge i_clk) begin
    if (end_nxt) begin
      end_conn_r <= first_beat ? tuser_conn : conn_r;
      end_ok_r   <= end_ok_nxt;
      end_sum_r  <= sum_nxt;
    end
  end

  assign o_end_valid = end_valid_r;

  always_comb begin
    o_end.conn = end_conn_r;
    o_end.ok   = end_ok_r;
    o_end.sum  = ones_add(end_sum_r[2*SUM_W-1:SUM_W], end_sum_r[SUM_W-1:0]);
  end

  // VERDICT QUEUE
  // Entries are taken from the free ones, and the order of the verdicts is kept by a queue of
  // the entries still waiting for theirs.
  logic waiting_empty;
  logic [VERDICT_INDEX_W-1:0] waiting_head;
  logic allocate_valid;
  logic unused_waiting_full;
  logic [$clog2(VERDICTS+1)-1:0] unused_waiting_count;

  logic [GENERATION_W-1:0] allocate_generation;

  assign allocate_valid = first_beat && tuser_spec;
  assign allocate_generation = i_conn_view[CONN_BITS'(tuser_conn)].generation;
  assign o_verdict_ready = i_rst_n && !waiting_empty;
  assign verdict_transfer = i_verdict_valid && o_verdict_ready;

  prg_fifo #(
      .DEPTH(VERDICTS),
      .WIDTH(VERDICT_INDEX_W)
  ) u_waiting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (allocate_valid),
      .i_data (verdict_index(allocate)),
      .i_pop  (verdict_transfer),
      .o_data (waiting_head),
      .o_empty(waiting_empty),
      .o_full (unused_waiting_full),
      .o_count(unused_waiting_count)
  );

`ifndef SYNTHESIS
  function automatic logic conn_current(input logic [CONN_W-1:0] conn,
                                        input logic [GENERATION_W-1:0] generation);
    conn_state_e state;
    state = i_conn_view[CONN_BITS'(conn)].state;
    return 32'(conn) < CONNECTIONS && i_conn_view[CONN_BITS'(conn)].generation == generation
        && (state == CONN_ESTABLISHED || state == CONN_DRAINING);
  endfunction
`endif

  // Frame ends and discards name their message by entry, connection and generation, so one of
  // a closed connection cannot end a later message that took the entry again
  for (genvar entry = 0; entry < VERDICTS; entry++) begin : g_verdict
    logic discarded;
    logic sent;
    logic closed;
    logic done_nxt;
    verdict_state_e verdict_nxt;

    assign free_entries[entry] = verdict_r[entry] == VERDICT_FREE;
    assign discarded = i_discard_valid && i_discard.spec
        && i_discard.vidx == VERDICT_INDEX_W'(entry) && i_discard.conn == entry_conn_r[entry]
        && i_discard.generation == entry_generation_r[entry];
    assign sent = i_frame_done_valid && i_frame_done.kind == FRAME_MESSAGE && !i_frame_done.stale
        && i_frame_done.spec && (i_frame_done.good || i_frame_done.dropped)
        && i_frame_done.vidx == VERDICT_INDEX_W'(entry) && i_frame_done.conn == entry_conn_r[entry]
        && i_frame_done.generation == entry_generation_r[entry];
    assign closed = i_close[CONN_BITS'(entry_conn_r[entry])];

    always_comb begin
      verdict_nxt = verdict_r[entry];
      done_nxt    = done_r[entry] || discarded || sent || closed;
      if (allocate_valid && allocate[entry]) begin
        verdict_nxt = VERDICT_WAITING;
        done_nxt    = !start_ok;
      end else if (verdict_transfer && waiting_head == VERDICT_INDEX_W'(entry)) begin
        verdict_nxt = i_verdict_pass ? VERDICT_PASS : VERDICT_CANCEL;
      end
      if (verdict_nxt != VERDICT_WAITING && done_nxt) begin
        verdict_nxt = VERDICT_FREE;
        done_nxt    = 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        verdict_r[entry] <= VERDICT_FREE;
        done_r[entry]    <= 1'b0;
      end else begin
        verdict_r[entry] <= verdict_nxt;
        done_r[entry]    <= done_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (allocate_valid && allocate[entry]) begin
        entry_conn_r[entry]       <= tuser_conn;
        entry_generation_r[entry] <= allocate_generation;
      end
    end

    assign o_verdict_state[entry] = verdict_r[entry];

    // ASSERTIONS
`ifndef SYNTHESIS
    // Ends of a closed connection's messages can follow the close, which has made them done
    logic discard_current;
    logic sent_current;

    assign discard_current = conn_current(i_discard.conn, i_discard.generation);
    assign sent_current = conn_current(i_frame_done.conn, i_frame_done.generation);

    done_only_when_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discarded && discard_current || sent && sent_current
        |-> verdict_r[entry] != VERDICT_FREE && !done_r[entry]);

    held_entry_of_closed_connection_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed && verdict_r[entry] != VERDICT_FREE
        |=> done_r[entry] || verdict_r[entry] == VERDICT_FREE);
`endif
  end

  assign full = free_entries == '0;

  // EVENT COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events = events_r;

  // Fields that only the other units use
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{
      i_frame_done.length,
      i_frame_done.late,
      i_frame_done.desc,
      i_frame_done.ack,
      i_discard.dropped,
      i_discard.late
    };
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      unused_inputs ^= ^{
        i_conn_view[conn].state,
        i_conn_view[conn].snd_una,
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
        i_conn_view[conn].timer_ticks,
        i_conn_view[conn].recover
      };
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  close_drops_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == INPUT_RECEIVE && closing |=> o_end_valid && !o_end.ok);

  beats_consecutive_or_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == INPUT_RECEIVE |-> o_msg_tready);

  allocation_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocate_valid |-> !full);

  ready_held_within_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_beat && tuser_beats > BEATS_W'(1) && !i_msg_tlast |=> o_msg_tready);

  due_after_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_valid |-> o_start.due_time != i_time);
`endif

endmodule
