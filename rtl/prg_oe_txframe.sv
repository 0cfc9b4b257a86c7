// Frame builder: header beats, checksums, payload realignment, abort mark and host frames.
module prg_oe_txframe
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // GRANT
    input  logic                                i_grant_valid,
    input  grant_t                              i_grant,
    output logic                                o_grant_ready,
    // MESSAGE END AND VERDICTS
    input  logic                                i_end_valid,
    input  msg_end_t                            i_end,
    input  verdict_state_e                      i_verdict_state   [   VERDICTS],
    input  logic            [  CONNECTIONS-1:0] i_close,
    input  logic            [  CONNECTIONS-1:0] i_close_now,
    // SEND BUFFER READ
    output logic                                o_read_valid,
    output logic            [       CONN_W-1:0] o_read_conn,
    output logic            [WORD_OFFSET_W-1:0] o_read_word,
    input  logic            [       BEAT_W-1:0] i_read_data,
    // HEADER FIELDS
    input  logic            [             47:0] i_local_mac,
    input  logic            [             31:0] i_local_ip,
    input  logic            [              7:0] i_ip_ttl,
    input  logic            [              7:0] i_ip_tos,
    input  conn_setup_t                         i_conn_setup      [CONNECTIONS],
    // HOST TRANSMIT IN
    input  logic                                i_host_tx_tvalid,
    output logic                                o_host_tx_tready,
    input  logic            [       BEAT_W-1:0] i_host_tx_tdata,
    input  logic            [   BEAT_BYTES-1:0] i_host_tx_tkeep,
    input  logic                                i_host_tx_tlast,
    output logic                                o_host_pending,
    // MAC TRANSMIT OUT
    output logic                                o_mac_tx_tvalid,
    input  logic                                i_mac_tx_tready,
    output logic            [       BEAT_W-1:0] o_mac_tx_tdata,
    output logic            [   BEAT_BYTES-1:0] o_mac_tx_tkeep,
    output logic                                o_mac_tx_tlast,
    output logic                                o_mac_tx_tuser,
    // FRAME END
    output logic                                o_frame_done_valid,
    output frame_done_t                         o_frame_done,
    output txframe_events_t                     o_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned REGION_WORDS = SEND_BUFFER / BEAT_BYTES;
  localparam int unsigned REGION_W = $clog2(REGION_WORDS);
  localparam int unsigned HOST_ADDR_W = $clog2(HOST_TX_WORDS);
  localparam int unsigned BEAT_INDEX_W = HOST_ADDR_W;  // a host frame is the longest
  localparam int unsigned MSG_WORDS_W = $clog2(MAX_MESSAGE_BEATS + 1);
  localparam int unsigned PAYLOAD_DEPTH = 4;  // read latency plus one word in use
  localparam int unsigned PAYLOAD_COUNT_W = $clog2(PAYLOAD_DEPTH + 1);
  localparam int unsigned FIRST_PAYLOAD_BEAT = HEADER_BYTES / BEAT_BYTES;
  localparam int unsigned SLOTS = 2;

  typedef logic [BEAT_BYTES-1:0][7:0] beat_bytes_t;

  // Everything one frame needs from its grant to its last beat. Two slots let the next frame
  // be prepared while the current one is still on the MAC stream.
  typedef struct packed {
    frame_kind_e                kind;
    logic                       message;          // message or retransmission
    logic                       host;
    logic [CONN_W-1:0]          conn;
    logic [LENGTH_W-1:0]        length;
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [DESC_INDEX_W-1:0]    desc;
    logic                       dropped;
    logic [GENERATION_W-1:0]    generation;
    logic [SEQ_W-1:0]           seq;
    logic [SEQ_W-1:0]           ack;
    logic                       sum_valid;
    logic [SUM_W-1:0]           payload_sum;
    logic [47:0]                remote_mac;
    logic [31:0]                remote_ip;
    logic [15:0]                local_port;
    logic [15:0]                remote_port;
    logic [WINDOW_W-1:0]        window;
    logic [15:0]                ip_total_length;
    logic [15:0]                ip_checksum;
    logic                       tcp_ready;
    logic [15:0]                tcp_checksum;
    logic [BEAT_INDEX_W-1:0]    last_beat;
    logic [BEAT_BYTES-1:0]      last_keep;
    logic                       last_pop;         // the last beat takes a payload word
    logic [MSG_WORDS_W-1:0]     words_left;       // payload reads still to issue
    logic [REGION_W-1:0]        read_word;
    logic                       fetched;
    logic                       killed;           // its connection closed after the grant
    logic [CONNECTIONS-1:0]     kill_select;      // its connection, none for a host frame
  } slot_t;

  // Ones in the bytes below count, all ones for zero
  function automatic logic [BEAT_BYTES-1:0] keep_below(input logic [BEAT_BYTES_W-1:0] count);
    return (count == '0) ? '1 : BEAT_BYTES'((1 << count) - 1);
  endfunction

  function automatic logic [BEAT_W-1:0] byte_mask(input logic [BEAT_BYTES-1:0] keep);
    logic [BEAT_W-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[8*index+:8] = {8{keep[index]}};
    end
    return mask;
  endfunction

  // FRAME STATE
  slot_t                             slot_r                                              [SLOTS];
  logic        [          SLOTS-1:0] slot_valid_r;
  logic                              read_slot_r;  // slot of the frame on the MAC stream
  logic                              write_slot_r;  // slot the next grant fills
  logic        [   BEAT_INDEX_W-1:0] beat_r;  // next beat of that frame
  logic                              ready_r;

  // Payload words
  logic                              fetch_slot_r;
  logic        [                1:0] read_pipe_r;
  logic        [PAYLOAD_COUNT_W-1:0] payload_count;
  logic                              payload_empty;
  logic                              payload_full;
  logic        [         BEAT_W-1:0] payload_word;
  logic        [8*PAYLOAD_SHIFT-1:0] carry_r;  // upper bytes of the last word

  // Host frames
  logic                              host_beat_valid;
  logic        [         BEAT_W-1:0] host_beat_data;
  logic        [     BEAT_BYTES-1:0] host_beat_keep;
  logic        [    HOST_ADDR_W-1:0] host_last_beat;

  // Header preparation
  logic                              start_r;
  logic                              start_slot_r;
  logic        [    CONNECTIONS-1:0] start_select_r;
  conn_setup_t                       start_setup;
  logic        [               15:0] start_ip_total_length;
  logic        [               15:0] start_ip_checksum;
  logic                              tcp_valid;
  logic                              tcp_slot;
  logic        [               15:0] tcp_checksum;

  // GRANT CAPTURE
  // The payload sum comes with the grant, or from the first end event of the connection seen
  // from the cycle the grant is first presented. An end event while the grant waits for
  // acceptance is kept in early_*_r. A retransmission always comes with its sum.
  logic                              accept;
  logic                              grant_new;
  logic                              grant_message;
  logic                              grant_host;
  logic        [    CONNECTIONS-1:0] grant_select;
  logic                              end_for_grant;
  logic                              early_valid_r;
  logic        [          SUM_W-1:0] early_sum_r;
  logic                              early_dropped_r;
  logic        [       LENGTH_W-1:0] grant_length;
  slot_t                             new_slot;

  assign o_grant_ready = ready_r && i_rst_n;
  assign accept = i_grant_valid && o_grant_ready;

  always_comb begin
    grant_new = i_grant.kind == FRAME_MESSAGE;
    grant_message = grant_new || i_grant.kind == FRAME_RETRANSMIT;
    grant_host = i_grant.kind == FRAME_HOST;
    grant_select = grant_host ? '0 : CONNECTIONS'(1) << i_grant.conn[CONN_BITS-1:0];
    end_for_grant = i_end_valid && i_end.conn == i_grant.conn;
    grant_length = grant_message ? i_grant.length : '0;

    new_slot = '0;
    new_slot.kind = i_grant.kind;
    new_slot.message = grant_message;
    new_slot.host = grant_host;
    new_slot.conn = i_grant.conn;
    new_slot.length = grant_length;
    new_slot.spec = grant_new && i_grant.spec;
    new_slot.vidx = i_grant.vidx;
    new_slot.desc = i_grant.desc;
    new_slot.generation = i_grant.generation;
    new_slot.seq = i_grant.seq;
    new_slot.ack = i_grant.ack;

    // A close from the acceptance cycle on kills the frame
    new_slot.kill_select = grant_select;
    new_slot.killed = i_grant.killed && !grant_host || (i_close & grant_select) != '0;

    // Payload sum and drop
    new_slot.sum_valid = !grant_new || i_grant.complete || early_valid_r || end_for_grant;
    new_slot.dropped = grant_new && i_grant.dropped;
    if (!grant_message) begin
      new_slot.payload_sum = '0;
    end else if (!grant_new || i_grant.complete) begin
      new_slot.payload_sum = i_grant.sum;
    end else if (early_valid_r) begin
      new_slot.payload_sum = early_sum_r;
      new_slot.dropped = i_grant.dropped || early_dropped_r;
    end else begin
      new_slot.payload_sum = i_end.sum;
      new_slot.dropped = i_grant.dropped || (end_for_grant && !i_end.ok);
    end

    // Frame shape: 54 + L bytes, n = ceil(L / 16) payload words
    new_slot.tcp_ready = 1'b0;
    new_slot.fetched   = 1'b0;
    new_slot.read_word = i_grant.word_offset[REGION_W-1:0];
    if (grant_host) begin
      new_slot.last_beat  = host_last_beat;
      new_slot.last_keep  = '1;
      new_slot.last_pop   = 1'b0;
      new_slot.words_left = '0;
    end else begin
      new_slot.last_beat = BEAT_INDEX_W'(grant_length[LENGTH_W-1:BEAT_BYTES_W])
          + ((grant_length[BEAT_BYTES_W-1:0] > 4'(BEAT_BYTES - PAYLOAD_SHIFT))
             ? BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT + 1) : BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT));
      new_slot.last_keep = keep_below(grant_length[BEAT_BYTES_W-1:0] + 4'(PAYLOAD_SHIFT));
      new_slot.last_pop = grant_length[BEAT_BYTES_W-1:0] != '0
          && grant_length[BEAT_BYTES_W-1:0] <= 4'(BEAT_BYTES - PAYLOAD_SHIFT);
      new_slot.words_left = MSG_WORDS_W'(grant_length[LENGTH_W-1:BEAT_BYTES_W])
          + MSG_WORDS_W'(grant_length[BEAT_BYTES_W-1:0] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      early_valid_r <= 1'b0;
    end else if (i_grant_valid && grant_new && !i_grant.complete && !early_valid_r
                 && end_for_grant) begin
      early_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!early_valid_r) begin
      early_sum_r     <= i_end.sum;
      early_dropped_r <= !i_end.ok;
    end
  end

  // BEAT ASSEMBLY
  // A view of the whole slot, of which the assembly reads only the fields of the beats
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              active_valid;
  logic                              at_last;
  logic                              payload_pop;
  logic                              beat_ready;
  logic                              advance;
  logic                              frame_end;
  logic        [         BEAT_W-1:0] beat_data;
  logic        [     BEAT_BYTES-1:0] beat_keep;
  beat_bytes_t                       header0;
  beat_bytes_t                       header1;
  beat_bytes_t                       header2;
  logic        [8*PAYLOAD_SHIFT-1:0] header3;
  logic        [               47:0] remote_mac;

  always_comb begin
    active = slot_r[read_slot_r];
    active_valid = slot_valid_r[read_slot_r];
    at_last = beat_r == active.last_beat;

    // The frame's first beat can be built in the cycle its connection is looked up
    if (start_r && start_slot_r == read_slot_r) begin
      remote_mac = start_setup.remote_mac;
    end else begin
      remote_mac = active.remote_mac;
    end

    // Ethernet, IP version and TOS
    for (int index = 0; index < 6; index++) begin
      header0[index]   = remote_mac[47-8*index-:8];
      header0[6+index] = i_local_mac[47-8*index-:8];
    end
    header0[12] = ETHERTYPE_IPV4[15:8];
    header0[13] = ETHERTYPE_IPV4[7:0];
    header0[14] = IP_VERSION_IHL;
    header0[15] = i_ip_tos;

    // IP header from the total length to the upper half of the destination address
    header1[0]  = active.ip_total_length[15:8];
    header1[1]  = active.ip_total_length[7:0];
    header1[2]  = 8'h00;
    header1[3]  = 8'h00;
    header1[4]  = IP_FLAGS_DF[15:8];
    header1[5]  = IP_FLAGS_DF[7:0];
    header1[6]  = i_ip_ttl;
    header1[7]  = IP_PROTOCOL_TCP;
    header1[8]  = active.ip_checksum[15:8];
    header1[9]  = active.ip_checksum[7:0];
    for (int index = 0; index < 4; index++) begin
      header1[10+index] = i_local_ip[31-8*index-:8];
    end
    header1[14] = active.remote_ip[31:24];
    header1[15] = active.remote_ip[23:16];

    // Rest of the destination address and the TCP header up to the flags
    header2[0]  = active.remote_ip[15:8];
    header2[1]  = active.remote_ip[7:0];
    header2[2]  = active.local_port[15:8];
    header2[3]  = active.local_port[7:0];
    header2[4]  = active.remote_port[15:8];
    header2[5]  = active.remote_port[7:0];
    for (int index = 0; index < 4; index++) begin
      header2[6+index]  = active.seq[31-8*index-:8];
      header2[10+index] = active.ack[31-8*index-:8];
    end
    header2[14] = TCP_DATA_OFFSET;
    header2[15] = 8'(1 << TCP_ACK) | ((active.length != '0) ? 8'(1 << TCP_PSH) : 8'h00);

    // Window, checksum and urgent pointer, ahead of the first payload bytes
    header3 = {
      8'h00,
      8'h00,
      active.tcp_checksum[7:0],
      active.tcp_checksum[15:8],
      active.window[7:0],
      active.window[15:8]
    };

    // Beat 3 holds payload bytes 0 to 9. Each later beat takes the upper six bytes of one word
    // and the lower ten of the next, and the last beat may need no new word.
    payload_pop = !active.host && beat_r >= BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT)
        && active.length != '0 && (!at_last || active.last_pop);

    if (active.host) begin
      beat_ready = host_beat_valid;
    end else if (beat_r < BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT)) begin
      beat_ready = 1'b1;
    end else begin
      beat_ready = (beat_r != BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT) || active.tcp_ready)
          && (!payload_pop || !payload_empty);
    end

    if (active.host) begin
      beat_data = host_beat_data;
    end else begin
      case (beat_r)
        BEAT_INDEX_W'(0): beat_data = header0;
        BEAT_INDEX_W'(1): beat_data = header1;
        BEAT_INDEX_W'(2): beat_data = header2;
        BEAT_INDEX_W'(FIRST_PAYLOAD_BEAT): begin
          beat_data = {payload_word[8*(BEAT_BYTES-PAYLOAD_SHIFT)-1:0], header3};
        end
        default: beat_data = {payload_word[8*(BEAT_BYTES-PAYLOAD_SHIFT)-1:0], carry_r};
      endcase
    end

    // Bytes past the end of a frame are sent as zero
    if (active.host) begin
      beat_keep = host_beat_keep;
    end else if (at_last) begin
      beat_keep = active.last_keep;
      beat_data = beat_data & byte_mask(active.last_keep);
    end else begin
      beat_keep = '1;
    end
  end

  assign frame_end = advance && at_last;

  // KILL
  // A close seen up to the cycle the last beat is loaded reaches the mark as a registered
  // flag. A close in the cycle of the first offer is taken by the output stage.
  logic [SLOTS-1:0] close_hit;
  logic             active_killed;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      close_hit[slot] = (slot_r[slot].kill_select & i_close) != '0;
    end
    active_killed = active.killed || close_hit[read_slot_r];
  end

  // FRAME SEQUENCE
  // The next grant is taken while the current frame's last beat is being loaded, so its first
  // beat follows with no idle cycle. o_grant_ready is a register, computed from the outcome of
  // this cycle's MAC handshake.
  logic ready_if_end;
  logic ready_if_advance;
  logic ready_if_hold;
  logic new_first_is_last;

  always_comb begin
    new_first_is_last = grant_host && host_last_beat == '0;
    case (slot_valid_r)
      2'b00: begin
        ready_if_end = 1'b0;
        ready_if_advance = 1'b0;
        ready_if_hold = !accept || new_first_is_last;
      end
      2'b11: begin
        ready_if_end = slot_r[!read_slot_r].last_beat == '0;
        ready_if_advance = 1'b0;
        ready_if_hold = 1'b0;
      end
      default: begin
        ready_if_end = !accept || new_first_is_last;
        ready_if_advance = !accept && beat_r + 1'b1 == active.last_beat;
        ready_if_hold = !accept && at_last;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      read_slot_r  <= 1'b0;
      write_slot_r <= 1'b0;
      beat_r       <= '0;
      ready_r      <= 1'b1;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (accept && write_slot_r == 1'(slot)) begin
          slot_valid_r[slot] <= 1'b1;
        end else if (frame_end && read_slot_r == 1'(slot)) begin
          slot_valid_r[slot] <= 1'b0;
        end
      end
      write_slot_r <= write_slot_r ^ accept;
      read_slot_r  <= read_slot_r ^ frame_end;
      if (frame_end) begin
        beat_r <= '0;
      end else if (advance) begin
        beat_r <= beat_r + 1'b1;
      end
      if (advance) begin
        ready_r <= at_last ? ready_if_end : ready_if_advance;
      end else begin
        ready_r <= ready_if_hold;
      end
    end
  end

  // SLOT UPDATES
  logic issue;
  logic fetch_done;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (accept && write_slot_r == 1'(slot)) begin
        slot_r[slot] <= new_slot;
      end else begin
        // Close of the frame's connection before its last beat is loaded
        if (slot_valid_r[slot] && close_hit[slot]) begin
          slot_r[slot].killed <= 1'b1;
        end

        // End event of an incomplete message
        if (slot_valid_r[slot] && !slot_r[slot].sum_valid && i_end_valid
            && i_end.conn == slot_r[slot].conn) begin
          slot_r[slot].sum_valid <= 1'b1;
          slot_r[slot].payload_sum <= i_end.sum;
          slot_r[slot].dropped <= slot_r[slot].dropped || !i_end.ok;
        end

        // Connection fields and IP checksum, the cycle after the grant
        if (start_r && start_slot_r == 1'(slot)) begin
          slot_r[slot].remote_mac      <= start_setup.remote_mac;
          slot_r[slot].remote_ip       <= start_setup.remote_ip;
          slot_r[slot].local_port      <= start_setup.local_port;
          slot_r[slot].remote_port     <= start_setup.remote_port;
          slot_r[slot].window          <= start_setup.rcv_window;
          slot_r[slot].ip_total_length <= start_ip_total_length;
          slot_r[slot].ip_checksum     <= start_ip_checksum;
        end

        if (tcp_valid && tcp_slot == 1'(slot)) begin
          slot_r[slot].tcp_ready    <= 1'b1;
          slot_r[slot].tcp_checksum <= tcp_checksum;
        end

        // Payload reads
        if (fetch_slot_r == 1'(slot)) begin
          if (issue) begin
            slot_r[slot].words_left <= slot_r[slot].words_left - 1'b1;
            slot_r[slot].read_word  <= slot_r[slot].read_word + 1'b1;
          end
          if (fetch_done) begin
            slot_r[slot].fetched <= 1'b1;
          end
        end
      end
    end
  end

  // HEADER PREPARATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= accept && !grant_host;
    end
  end

  // The connection is decoded from the grant so that the lookup starts from a register
  always_ff @(posedge i_clk) begin
    start_slot_r   <= write_slot_r;
    start_select_r <= CONNECTIONS'(1) << i_grant.conn;
  end

  prg_oe_txframe_csum #(
      .CONNECTIONS(CONNECTIONS)
  ) u_csum (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_local_ip       (i_local_ip),
      .i_ip_ttl         (i_ip_ttl),
      .i_ip_tos         (i_ip_tos),
      .i_conn_setup     (i_conn_setup),
      .i_start          (start_r),
      .i_start_slot     (start_slot_r),
      .i_conn_select    (start_select_r),
      .i_length         (slot_r[start_slot_r].length),
      .i_seq            (slot_r[start_slot_r].seq),
      .i_ack            (slot_r[start_slot_r].ack),
      .o_setup          (start_setup),
      .o_ip_total_length(start_ip_total_length),
      .o_ip_checksum    (start_ip_checksum),
      .o_tcp_valid      (tcp_valid),
      .o_tcp_slot       (tcp_slot),
      .i_payload_sum    (slot_r[tcp_slot].payload_sum),
      .o_tcp_checksum   (tcp_checksum)
  );

  // PAYLOAD READS
  // Reads run in frame order, one slot after the other, and only while the queue has room for
  // every word in flight, so the MAC handshake never reaches the read port. Of the slot view,
  // the reads use only the connection and word fields.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t fetch_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  fetch_pending;

  always_comb begin
    fetch_entry = slot_r[fetch_slot_r];
    fetch_pending = slot_valid_r[fetch_slot_r] && !fetch_entry.fetched;
    issue = fetch_pending && fetch_entry.words_left != '0
        && (3'(payload_count) + 3'(read_pipe_r[0]) + 3'(read_pipe_r[1])) < 3'(PAYLOAD_DEPTH);
    fetch_done = fetch_pending
        && (fetch_entry.words_left == '0 || (issue && fetch_entry.words_left == MSG_WORDS_W'(1)));
  end

  assign o_read_valid = issue;
  assign o_read_conn  = fetch_entry.conn;
  assign o_read_word  = WORD_OFFSET_W'(fetch_entry.read_word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_slot_r <= 1'b0;
      read_pipe_r  <= '0;
    end else begin
      fetch_slot_r <= fetch_slot_r ^ fetch_done;
      read_pipe_r  <= {read_pipe_r[0], issue};
    end
  end

  prg_fifo #(
      .DEPTH(PAYLOAD_DEPTH),
      .WIDTH(BEAT_W)
  ) u_payload (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_pipe_r[1]),
      .i_data (i_read_data),
      .i_pop  (advance && payload_pop),
      .o_data (payload_word),
      .o_empty(payload_empty),
      .o_full (payload_full),
      .o_count(payload_count)
  );

  always_ff @(posedge i_clk) begin
    if (advance && payload_pop) begin
      carry_r <= payload_word[BEAT_W-1:BEAT_W-8*PAYLOAD_SHIFT];
    end
  end

  // HOST FRAMES
  logic host_discard;

  prg_oe_txframe_host u_host (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_host_tx_tvalid(i_host_tx_tvalid),
      .o_host_tx_tready(o_host_tx_tready),
      .i_host_tx_tdata (i_host_tx_tdata),
      .i_host_tx_tkeep (i_host_tx_tkeep),
      .i_host_tx_tlast (i_host_tx_tlast),
      .o_discard       (host_discard),
      .o_pending       (o_host_pending),
      .o_last_beat     (host_last_beat),
      .i_take          (accept && grant_host),
      .o_beat_valid    (host_beat_valid),
      .o_beat_data     (host_beat_data),
      .o_beat_keep     (host_beat_keep),
      .i_beat_pop      (advance && active.host)
  );

  // MAC OUTPUT
  frame_done_t     frame_report;
  txframe_events_t frame_events;

  always_comb begin
    frame_report            = '0;
    frame_report.kind       = active.kind;
    frame_report.conn       = active.conn;
    frame_report.length     = active.length;
    frame_report.spec       = active.spec;
    frame_report.dropped    = active.dropped;
    frame_report.vidx       = active.vidx;
    frame_report.desc       = active.desc;
    frame_report.ack        = active.ack;
    frame_report.generation = active.generation;
    frame_report.stale      = active_killed;
  end

  prg_oe_txframe_out #(
      .CONNECTIONS(CONNECTIONS)
  ) u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (active_valid && beat_ready),
      .i_beat_data       (beat_data),
      .i_beat_keep       (beat_keep),
      .i_beat_last       (at_last),
      .i_mark_forced     (active.message && active.dropped || active_killed),
      .i_mark_verdict    (active.message && active.spec),
      .i_kill_select     (active.kill_select),
      .i_close           (i_close),
      .i_close_now       (i_close_now),
      .i_frame           (frame_report),
      .o_advance         (advance),
      .i_verdict_state   (i_verdict_state),
      .o_mac_tx_tvalid   (o_mac_tx_tvalid),
      .i_mac_tx_tready   (i_mac_tx_tready),
      .o_mac_tx_tdata    (o_mac_tx_tdata),
      .o_mac_tx_tkeep    (o_mac_tx_tkeep),
      .o_mac_tx_tlast    (o_mac_tx_tlast),
      .o_mac_tx_tuser    (o_mac_tx_tuser),
      .o_frame_done_valid(o_frame_done_valid),
      .o_frame_done      (o_frame_done),
      .o_events          (frame_events)
  );

  // The output stage leaves the discard bit clear, and the host buffer reports it from a register
  always_comb begin
    o_events              = frame_events;
    o_events.host_discard = host_discard;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Only the kill mark of a held grant may change, and only from 0 to 1
  function automatic grant_t without_kill(input grant_t grant);
    grant_t value;
    value = grant;
    value.killed = 1'b0;
    return value;
  endfunction

  grant_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid && !o_grant_ready |=> i_grant_valid
      && without_kill(
      i_grant
  ) == without_kill(
      $past(i_grant)
  ) && (i_grant.killed || !$past(
      i_grant.killed
  )));

  host_frame_never_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[read_slot_r] && active.host |-> !active.killed && active.kill_select == '0);

  retransmission_complete_not_speculative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_grant.kind == FRAME_RETRANSMIT |-> new_slot.sum_valid && !new_slot.spec
      && !new_slot.dropped);

  killed_slot_stays_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[read_slot_r] && active.killed && !frame_end |=> active.killed);

  payload_sum_before_checksum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tcp_valid |-> slot_r[tcp_slot].sum_valid);

  payload_queue_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pipe_r[1] |-> !payload_full);

  host_grant_only_when_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && grant_host |-> o_host_pending);

  grant_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> i_grant.kind inside {FRAME_MESSAGE, FRAME_ACK, FRAME_HOST,
                                             FRAME_RETRANSMIT, FRAME_PROBE});

  message_length_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid && (i_grant.kind == FRAME_MESSAGE || i_grant.kind == FRAME_RETRANSMIT)
      |-> i_grant.length != '0 && i_grant.length <= LENGTH_W'(MAX_MESSAGE_BYTES));

  frame_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r != 2'b00 |-> slot_valid_r[read_slot_r]);
`endif

endmodule
