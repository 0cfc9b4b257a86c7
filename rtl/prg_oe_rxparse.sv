// Receive parse: header checks, checksums, connection match, app and host FIFO writes.
module prg_oe_rxparse
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // MAC RECEIVE IN
    input  logic                                 i_mac_rx_tvalid,
    input  logic            [        BEAT_W-1:0] i_mac_rx_tdata,
    input  logic            [    BEAT_BYTES-1:0] i_mac_rx_tkeep,
    input  logic                                 i_mac_rx_tlast,
    input  logic                                 i_mac_rx_tuser,
    // LOCAL ADDRESSES AND CONNECTIONS
    input  logic            [              47:0] i_local_mac,
    input  logic            [              31:0] i_local_ip,
    input  conn_setup_t                          i_conn_setup      [CONNECTIONS],
    input  logic            [   CONNECTIONS-1:0] i_conn_open,
    input  logic            [   CONNECTIONS-1:0] i_close,
    // SEGMENT SUMMARY
    output logic                                 o_summary_valid,
    output seg_summary_t                         o_summary,
    // APP FIFO
    output logic                                 o_app_fifo_valid,
    output logic            [        BEAT_W-1:0] o_app_fifo_data,
    output logic            [    BEAT_BYTES_W:0] o_app_fifo_bytes,
    output logic                                 o_app_fifo_last,
    input  logic                                 i_app_fifo_pop,
    input  logic            [               1:0] i_segments_retired,
    // HOST FIFO
    output logic                                 o_host_fifo_valid,
    output logic            [        BEAT_W-1:0] o_host_fifo_data,
    output logic            [    BEAT_BYTES-1:0] o_host_fifo_keep,
    output logic                                 o_host_fifo_last,
    output logic            [HOST_RX_USER_W-1:0] o_host_fifo_user,
    input  logic                                 i_host_fifo_pop,
    output rxparse_events_t                      o_events
);

  localparam int unsigned CONN_INDEX_W = (CONNECTIONS > 1) ? $clog2(CONNECTIONS) : 1;
  localparam int unsigned BEAT_INDEX_W = 3;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_FIRST = 3'd0;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_IP = 3'd1;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_TCP = 3'd2;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_PAYLOAD = 3'd3;  // header ends and payload starts here
  localparam logic [BEAT_INDEX_W-1:0] BEAT_LATER = 3'd4;  // every beat after the payload beat
  localparam int unsigned CARRY_BYTES = BEAT_BYTES - PAYLOAD_SHIFT;
  localparam int unsigned CARRY_W = 8 * CARRY_BYTES;
  localparam int unsigned FRAME_WORDS = MAX_FRAME_BEATS;
  localparam int unsigned APP_COUNT_W = $clog2(APP_FIFO_WORDS) + 1;
  localparam int unsigned HOST_COUNT_W = $clog2(HOST_FIFO_WORDS) + 1;
  localparam int unsigned SLOT_W = $clog2(APP_FIFO_FRAMES + 1);
  localparam int unsigned HOST_WORD_COUNT_W = $clog2(FRAME_WORDS + 1);
  localparam int unsigned FRAME_BEATS_W = $clog2(FRAME_WORDS + 1);
  localparam int unsigned MIN_TOTAL_LENGTH = IP_HEADER_BYTES + TCP_HEADER_BYTES;
  localparam int unsigned MAX_TOTAL_LENGTH = MAX_FRAME_BYTES - ETH_HEADER_BYTES;
  // Datagram bytes from the start of the payload beat, given the total length
  localparam int unsigned LEFT_AT_PAYLOAD_BEAT = BEAT_BYTES * 3 - ETH_HEADER_BYTES;
  // Pseudo-header protocol and the TCP length's offset from the total length, modulo 2^16 - 1
  localparam logic [15:0] PSEUDO_CONSTANT =
      16'((32'(IP_PROTOCOL_TCP) + 32'hFFFF - IP_HEADER_BYTES) % 32'hFFFF);
  localparam int unsigned SUM_TERMS = 11;

  // Byte offsets of the fields inside their beats
  localparam int unsigned AT_DST_MAC = BYTE_DST_MAC % BEAT_BYTES;
  localparam int unsigned AT_ETHERTYPE = BYTE_ETHERTYPE % BEAT_BYTES;
  localparam int unsigned AT_IP_VERSION = BYTE_IP_VERSION % BEAT_BYTES;
  localparam int unsigned AT_TOTAL_LENGTH = BYTE_IP_TOTAL_LENGTH % BEAT_BYTES;
  localparam int unsigned AT_IP_FLAGS = BYTE_IP_FLAGS % BEAT_BYTES;
  localparam int unsigned AT_PROTOCOL = BYTE_IP_PROTOCOL % BEAT_BYTES;
  localparam int unsigned AT_IP_SRC = BYTE_IP_SRC % BEAT_BYTES;
  localparam int unsigned AT_IP_DST_HIGH = BYTE_IP_DST % BEAT_BYTES;
  localparam int unsigned AT_IP_DST_LOW = (BYTE_IP_DST + 2) % BEAT_BYTES;
  localparam int unsigned AT_SRC_PORT = BYTE_TCP_SRC_PORT % BEAT_BYTES;
  localparam int unsigned AT_DST_PORT = BYTE_TCP_DST_PORT % BEAT_BYTES;
  localparam int unsigned AT_SEQ = BYTE_TCP_SEQ % BEAT_BYTES;
  localparam int unsigned AT_ACK = BYTE_TCP_ACK % BEAT_BYTES;
  localparam int unsigned AT_OFFSET = BYTE_TCP_OFFSET % BEAT_BYTES;
  localparam int unsigned AT_FLAGS = BYTE_TCP_FLAGS % BEAT_BYTES;
  localparam int unsigned AT_WINDOW = BYTE_TCP_WINDOW % BEAT_BYTES;

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES_W:0] bytes;
    logic                  last;
  } app_word_t;

  typedef struct packed {
    logic [BEAT_W-1:0]         data;
    logic [BEAT_BYTES-1:0]     keep;
    logic                      last;
    logic [HOST_RX_USER_W-1:0] user;  // marks of the last word
  } host_word_t;

  // FIELD ACCESS
  function automatic logic [7:0] byte_at(input logic [BEAT_W-1:0] beat, input int unsigned index);
    return beat[8*index+:8];
  endfunction

  function automatic logic [15:0] field16(input logic [BEAT_W-1:0] beat, input int unsigned index);
    return {byte_at(beat, index), byte_at(beat, index + 1)};
  endfunction

  function automatic logic [31:0] field32(input logic [BEAT_W-1:0] beat, input int unsigned index);
    return {field16(beat, index), field16(beat, index + 2)};
  endfunction

  function automatic logic [BEAT_BYTES-1:0] bytes_from_to(input int unsigned first,
                                                          input int unsigned count);
    logic [BEAT_BYTES-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[index] = (index >= first) && (index < first + count);
    end
    return mask;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] first_bytes(input logic [PAYLOAD_LENGTH_W-1:0] count);
    logic [BEAT_BYTES-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[index] = 32'(count) > index;
    end
    return mask;
  endfunction

  // RESIDUE ARITHMETIC
  // Checksums are kept as two 16-bit words whose sum is the running sum modulo 2^16 - 1.
  // Carry-save steps rotate the carry word, because 2^16 is 1 modulo 2^16 - 1, so no carry
  // ever propagates and the final test needs no adder.
  function automatic logic [31:0] carry_save(input logic [15:0] a, input logic [15:0] b,
                                             input logic [15:0] c);
    logic [15:0] carry;
    carry = (a & b) | (a & c) | (b & c);
    return {a ^ b ^ c, carry[14:0], carry[15]};
  endfunction

  function automatic logic [31:0] residue_sum(input logic [SUM_TERMS-1:0][15:0] terms);
    logic [7:0][15:0] level1;
    logic [5:0][15:0] level2;
    logic [3:0][15:0] level3;
    logic [2:0][15:0] level4;
    {level1[0], level1[1]} = carry_save(terms[0], terms[1], terms[2]);
    {level1[2], level1[3]} = carry_save(terms[3], terms[4], terms[5]);
    {level1[4], level1[5]} = carry_save(terms[6], terms[7], terms[8]);
    level1[6] = terms[9];
    level1[7] = terms[10];
    {level2[0], level2[1]} = carry_save(level1[0], level1[1], level1[2]);
    {level2[2], level2[3]} = carry_save(level1[3], level1[4], level1[5]);
    level2[4] = level1[6];
    level2[5] = level1[7];
    {level3[0], level3[1]} = carry_save(level2[0], level2[1], level2[2]);
    {level3[2], level3[3]} = carry_save(level2[3], level2[4], level2[5]);
    {level4[0], level4[1]} = carry_save(level3[0], level3[1], level3[2]);
    level4[2] = level3[3];
    return carry_save(level4[0], level4[1], level4[2]);
  endfunction

  // A pair sums to a multiple of 2^16 - 1 exactly when it is 0 + 0, x + ~x or 0xFFFF + 0xFFFF
  function automatic logic residue_zero(input logic [31:0] pair);
    logic [15:0] high;
    logic [15:0] low;
    {high, low} = pair;
    return (high == ~low) || (high == '0 && low == '0) || (high == '1 && low == '1);
  endfunction

  // Big-endian 16-bit words of the selected bytes of a beat
  function automatic logic [7:0][15:0] beat_words(input logic [BEAT_W-1:0] beat,
                                                  input logic [BEAT_BYTES-1:0] select);
    logic [BEAT_W-1:0] masked;
    logic [7:0][15:0] words;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      masked[8*index+:8] = beat[8*index+:8] & {8{select[index]}};
    end
    for (int index = 0; index < 8; index++) begin
      words[index] = field16(masked, 2 * index);
    end
    return words;
  endfunction

  // INPUT REGISTER
  logic                        s1_valid_r;
  logic [          BEAT_W-1:0] s1_data_r;
  logic [      BEAT_BYTES-1:0] s1_keep_r;
  logic                        s1_last_r;
  logic                        s1_user_r;
  logic [    BEAT_INDEX_W-1:0] s1_beat_r;
  logic [      BEAT_BYTES-1:0] s1_inside_r;  // bytes of the beat inside the IP datagram
  logic                        s1_beyond_r;  // the datagram goes on past this beat
  logic                        s1_oversize_r;  // a beat past the largest frame
  logic [    BEAT_INDEX_W-1:0] next_beat_r;
  logic [   FRAME_BEATS_W-1:0] frame_beats_r;  // beats of the frame so far, saturating
  logic [PAYLOAD_LENGTH_W-1:0] ip_left_r;  // datagram bytes from the next payload beat on
  logic                        ip_left_load;
  logic [PAYLOAD_LENGTH_W-1:0] ip_left_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      next_beat_r   <= BEAT_FIRST;
      frame_beats_r <= '0;
    end else begin
      s1_valid_r <= i_mac_rx_tvalid;
      if (i_mac_rx_tvalid) begin
        if (i_mac_rx_tlast) begin
          next_beat_r <= BEAT_FIRST;
        end else if (next_beat_r != BEAT_LATER) begin
          next_beat_r <= next_beat_r + 1'b1;
        end
        if (i_mac_rx_tlast) begin
          frame_beats_r <= '0;
        end else if (32'(frame_beats_r) < FRAME_WORDS) begin
          frame_beats_r <= frame_beats_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mac_rx_tvalid) begin
      s1_data_r <= i_mac_rx_tdata;
      s1_keep_r <= i_mac_rx_tkeep;
      s1_last_r <= i_mac_rx_tlast;
      s1_user_r <= i_mac_rx_tuser;
      s1_beat_r <= next_beat_r;
      s1_inside_r <= (next_beat_r >= BEAT_PAYLOAD) ? first_bytes(ip_left_r) : '1;
      s1_beyond_r <= (next_beat_r < BEAT_PAYLOAD) || (32'(ip_left_r) > BEAT_BYTES);
      s1_oversize_r <= 32'(frame_beats_r) == FRAME_WORDS;
    end
  end

  // The IP beat sets the count while the TCP beat arrives, so the two never meet
  always_ff @(posedge i_clk) begin
    if (ip_left_load) begin
      ip_left_r <= ip_left_start;
    end else if (i_mac_rx_tvalid && next_beat_r >= BEAT_PAYLOAD) begin
      ip_left_r <= (32'(ip_left_r) > BEAT_BYTES) ? ip_left_r - PAYLOAD_LENGTH_W'(BEAT_BYTES) : '0;
    end
  end

  // BEAT DECODE
  logic beat_first;
  logic beat_ip;
  logic beat_tcp;
  logic beat_payload;
  logic beat_later;
  logic frame_end;

  assign beat_first   = s1_valid_r && s1_beat_r == BEAT_FIRST;
  assign beat_ip      = s1_valid_r && s1_beat_r == BEAT_IP;
  assign beat_tcp     = s1_valid_r && s1_beat_r == BEAT_TCP;
  assign beat_payload = s1_valid_r && s1_beat_r >= BEAT_PAYLOAD;
  assign beat_later   = s1_valid_r && s1_beat_r == BEAT_LATER;
  assign frame_end    = s1_valid_r && s1_last_r;

  // HEADER CHECKS
  logic [                15:0] total_length;
  logic                        first_beat_ok;
  logic                        ip_beat_ok;
  logic                        header_ok_r;
  logic [     CONNECTIONS-1:0] ip_hit_r;
  logic [PAYLOAD_LENGTH_W-1:0] payload_length_r;
  logic [           SEQ_W-1:0] seq_r;
  logic [           SEQ_W-1:0] ack_r;
  logic [                 7:0] flags_r;
  logic [        WINDOW_W-1:0] window_r;

  assign total_length = field16(s1_data_r, AT_TOTAL_LENGTH);

  logic [47:0] destination_mac;
  logic [13:0] fragment;  // MF and the fragment offset

  assign destination_mac = {field32(s1_data_r, AT_DST_MAC), field16(s1_data_r, AT_DST_MAC + 4)};
  assign fragment = {s1_data_r[8*AT_IP_FLAGS+:6], byte_at(s1_data_r, AT_IP_FLAGS + 1)};

  always_comb begin
    first_beat_ok = destination_mac == i_local_mac;
    first_beat_ok &= field16(s1_data_r, AT_ETHERTYPE) == ETHERTYPE_IPV4;
    first_beat_ok &= byte_at(s1_data_r, AT_IP_VERSION) == IP_VERSION_IHL;
  end

  // DF and the reserved flag do not matter
  always_comb begin
    ip_beat_ok = total_length >= 16'(MIN_TOTAL_LENGTH);
    ip_beat_ok &= total_length <= 16'(MAX_TOTAL_LENGTH);
    ip_beat_ok &= fragment == '0;
    ip_beat_ok &= byte_at(s1_data_r, AT_PROTOCOL) == IP_PROTOCOL_TCP;
    ip_beat_ok &= field16(s1_data_r, AT_IP_DST_HIGH) == i_local_ip[31:16];
  end

  assign ip_left_load  = beat_ip;
  assign ip_left_start = PAYLOAD_LENGTH_W'(total_length - 16'(LEFT_AT_PAYLOAD_BEAT));

  always_ff @(posedge i_clk) begin
    if (beat_first) begin
      header_ok_r <= first_beat_ok;
    end else if (beat_ip) begin
      header_ok_r <= header_ok_r && ip_beat_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_ip) begin
      payload_length_r <= PAYLOAD_LENGTH_W'(total_length - 16'(MIN_TOTAL_LENGTH));
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        ip_hit_r[conn] <= field32(s1_data_r, AT_IP_SRC) == i_conn_setup[conn].remote_ip;
      end
    end
    if (beat_tcp) begin
      seq_r   <= field32(s1_data_r, AT_SEQ);
      ack_r   <= field32(s1_data_r, AT_ACK);
      flags_r <= byte_at(s1_data_r, AT_FLAGS);
    end
    if (s1_valid_r && s1_beat_r == BEAT_PAYLOAD) begin
      window_r <= field16(s1_data_r, AT_WINDOW);
    end
  end

  // CONNECTION MATCH AND CLASS
  logic [ CONNECTIONS-1:0] hit;
  logic [CONN_INDEX_W-1:0] hit_index;
  logic                    class_app;
  logic                    class_app_r;
  logic                    class_store_r;
  logic [      CONN_W-1:0] class_conn_r;
  logic                    app_room_r;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      hit[conn] = ip_hit_r[conn] && i_conn_open[conn] &&
          field16(s1_data_r, AT_SRC_PORT) == i_conn_setup[conn].remote_port &&
          field16(s1_data_r, AT_DST_PORT) == i_conn_setup[conn].local_port;
    end
  end

  // Software keeps four-tuples distinct; should two match, the lower index wins
  always_comb begin
    hit_index = '0;
    for (int conn = CONNECTIONS - 1; conn >= 0; conn--) begin
      if (hit[conn]) begin
        hit_index = CONN_INDEX_W'(conn);
      end
    end
  end

  logic [3:0] data_offset;

  assign data_offset = s1_data_r[8*AT_OFFSET+4+:4];

  // A frame of three beats is classified like any other, its missing bytes taken as zero, so
  // it is a segment only when it reaches the data offset. It then ends here, truncated.
  logic short_segment;

  always_comb begin
    class_app = header_ok_r && (|hit);
    class_app &= field16(s1_data_r, AT_IP_DST_LOW) == i_local_ip[15:0];
    class_app &= data_offset == TCP_DATA_OFFSET[7:4];
    class_app &= !s1_last_r || s1_keep_r[AT_OFFSET];
  end

  assign short_segment = beat_tcp && s1_last_r && class_app;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_app_r   <= 1'b0;
      class_store_r <= 1'b0;
    end else if (beat_tcp) begin
      class_app_r   <= class_app;
      class_store_r <= class_app && app_room_r && !s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_tcp) begin
      class_conn_r <= CONN_W'(hit_index);
    end
  end

  // A close of the matched connection after the class was made, and up to the summary, marks the
  // segment stale, so that it cannot act on a connection opened again before its summary.
  logic class_stale_r;
  logic close_of_class;

  assign close_of_class = i_close[CONN_INDEX_W'(class_conn_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_stale_r <= 1'b0;
    end else if (beat_tcp) begin
      class_stale_r <= 1'b0;
    end else if (close_of_class) begin
      class_stale_r <= 1'b1;
    end
  end

  // CHECKSUMS
  logic [BEAT_BYTES-1:0] tcp_select;
  logic [BEAT_BYTES-1:0] ip_select;
  logic [          15:0] tcp_constant;
  logic [          31:0] tcp_base;
  logic [          31:0] ip_base;
  logic [          31:0] tcp_pair;
  logic [          31:0] ip_pair;
  logic [          31:0] tcp_pair_r;
  logic [          31:0] ip_pair_r;
  logic                  ip_ok_r;
  logic                  tcp_ok;
  logic                  truncated;
  logic                  oversize;

  always_comb begin
    tcp_select   = '0;
    ip_select    = '0;
    tcp_constant = '0;
    unique case (s1_beat_r)
      BEAT_FIRST: begin
        ip_select = bytes_from_to(AT_IP_VERSION, 2);
      end
      BEAT_IP: begin
        ip_select    = '1;
        tcp_select   = bytes_from_to(AT_TOTAL_LENGTH, 2) | bytes_from_to(AT_IP_SRC, 6);
        tcp_constant = PSEUDO_CONSTANT;
      end
      BEAT_TCP: begin
        ip_select  = bytes_from_to(AT_IP_DST_LOW, 2);
        tcp_select = '1;
      end
      default: begin
        tcp_select = s1_inside_r;
      end
    endcase
  end

  assign tcp_base = (s1_beat_r == BEAT_FIRST) ? '0 : tcp_pair_r;
  assign ip_base  = (s1_beat_r == BEAT_FIRST) ? '0 : ip_pair_r;
  assign tcp_pair = residue_sum({tcp_base, beat_words(s1_data_r, tcp_select), tcp_constant});
  assign ip_pair  = residue_sum({ip_base, beat_words(s1_data_r, ip_select), 16'h0000});

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      tcp_pair_r <= tcp_pair;
      ip_pair_r  <= ip_pair;
    end
    if (beat_tcp) begin
      ip_ok_r <= residue_zero(ip_pair);
    end
  end

  assign tcp_ok    = residue_zero(tcp_pair);
  assign truncated = s1_beyond_r || |(s1_inside_r & ~s1_keep_r);
  assign oversize  = frame_end && s1_oversize_r;

  // SEGMENT SUMMARY
  logic         segment_end;
  seg_summary_t summary_nxt;
  logic         summary_valid_r;
  seg_summary_t summary_r;

  assign segment_end = frame_end && beat_payload && class_app_r || short_segment;

  // A three-beat segment has no window field and stores nothing
  always_comb begin
    summary_nxt.conn = class_conn_r;
    summary_nxt.seq = seq_r;
    summary_nxt.ack = ack_r;
    summary_nxt.window = (s1_beat_r == BEAT_PAYLOAD) ? field16(s1_data_r, AT_WINDOW) : window_r;
    summary_nxt.flags = flags_r;
    summary_nxt.payload_length = payload_length_r;
    summary_nxt.checksum_ok = ip_ok_r && tcp_ok && !truncated && !s1_oversize_r;
    summary_nxt.fcs_ok = !s1_user_r;
    summary_nxt.stored = beat_payload && class_store_r && payload_length_r != '0;
    summary_nxt.stale = class_stale_r || close_of_class;
    if (beat_tcp) begin
      summary_nxt.stale = 1'b0;
      summary_nxt.conn  = CONN_W'(hit_index);
      summary_nxt.seq   = field32(s1_data_r, AT_SEQ);
      summary_nxt.ack   = field32(s1_data_r, AT_ACK);
      summary_nxt.flags = byte_at(s1_data_r, AT_FLAGS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_valid_r <= 1'b0;
    end else begin
      summary_valid_r <= segment_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (segment_end) begin
      summary_r <= summary_nxt;
    end
  end

  assign o_summary_valid = summary_valid_r;
  assign o_summary       = summary_r;

  // APP FIFO WRITE
  // Payload word j is bytes 6 to 15 of beat 3 + j followed by bytes 0 to 5 of beat 4 + j.
  // When a beat completes two words, the second is written in the next cycle, which is free
  // because the following frame writes nothing before its own payload beat.
  logic      [PAYLOAD_LENGTH_W-1:0] write_left_r;  // payload bytes not yet written
  logic      [PAYLOAD_LENGTH_W-1:0] left_after_word;
  logic      [         CARRY_W-1:0] carry_r;
  logic                             word_joined;
  logic                             word_tail;
  logic                             flush_r;
  logic      [      BEAT_BYTES_W:0] flush_bytes_r;
  logic                             app_write;
  app_word_t                        app_write_word;
  app_word_t                        app_head;
  logic      [     APP_COUNT_W-1:0] app_used;
  logic      [          SLOT_W-1:0] app_frames_r;

  function automatic logic [BEAT_BYTES_W:0] word_bytes(input logic [PAYLOAD_LENGTH_W-1:0] left);
    return (32'(left) >= BEAT_BYTES) ? (BEAT_BYTES_W + 1)'(BEAT_BYTES) : left[BEAT_BYTES_W:0];
  endfunction

  assign word_joined = beat_later && class_store_r && write_left_r != '0;
  assign left_after_word = !word_joined ? write_left_r
                         : (32'(write_left_r) > BEAT_BYTES)
                           ? write_left_r - PAYLOAD_LENGTH_W'(BEAT_BYTES) : '0;
  assign word_tail = beat_payload && class_store_r && left_after_word != '0
                  && (32'(left_after_word) <= CARRY_BYTES || s1_last_r);

  assign app_write = flush_r || word_joined || word_tail;

  always_comb begin
    app_write_word.data  = {s1_data_r[8*PAYLOAD_SHIFT-1:0], carry_r};
    app_write_word.bytes = word_bytes(write_left_r);
    app_write_word.last  = 32'(write_left_r) <= BEAT_BYTES;
    if (flush_r) begin
      app_write_word.data  = {{(BEAT_W - CARRY_W) {1'b0}}, carry_r};
      app_write_word.bytes = flush_bytes_r;
      app_write_word.last  = 1'b1;
    end else if (!word_joined && word_tail) begin
      app_write_word.data  = {{(BEAT_W - CARRY_W) {1'b0}}, s1_data_r[BEAT_W-1:8*PAYLOAD_SHIFT]};
      app_write_word.bytes = word_bytes(left_after_word);
      app_write_word.last  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_left_r <= '0;
      flush_r      <= 1'b0;
    end else begin
      flush_r <= word_joined && word_tail;
      if (beat_tcp) begin
        write_left_r <= (class_app && app_room_r && !s1_last_r) ? payload_length_r : '0;
      end else if (beat_payload) begin
        write_left_r <= word_tail ? '0 : left_after_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_payload) begin
      carry_r <= s1_data_r[BEAT_W-1:8*PAYLOAD_SHIFT];
    end
    if (word_joined && word_tail) begin
      flush_bytes_r <= word_bytes(left_after_word);
    end
  end

  // Segments held, from admission until rxout retires them, so the count covers its
  // output stage as well and the decision queue never overflows
  logic app_admit;

  assign app_admit = beat_tcp && class_app && app_room_r && !s1_last_r && payload_length_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_frames_r <= '0;
    end else begin
      app_frames_r <= app_frames_r + SLOT_W'(app_admit) - SLOT_W'(i_segments_retired);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_room_r <= 1'b0;
    end else begin
      app_room_r <= 32'(app_used) <= APP_FIFO_WORDS - FRAME_WORDS
                 && 32'(app_frames_r) < APP_FIFO_FRAMES;
    end
  end

  prg_oe_rxfifo #(
      .WORDS(APP_FIFO_WORDS),
      .WIDTH($bits(app_word_t))
  ) u_app_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (app_write),
      .i_write_data(app_write_word),
      .i_commit    (app_write),
      .i_rewind    (1'b0),
      .o_used      (app_used),
      .o_valid     (o_app_fifo_valid),
      .o_data      (app_head),
      .i_pop       (i_app_fifo_pop)
  );

  assign o_app_fifo_data  = app_head.data;
  assign o_app_fifo_bytes = app_head.bytes;
  assign o_app_fifo_last  = app_head.last;

  // HOST FIFO WRITE
  // Every frame is written from its first beat while there is room. The TCP beat decides:
  // a host frame is committed there and from then on beat by beat, so the host stream can
  // start before the frame ends, and a segment's three beats are rewound in the next cycle.
  // A three-beat segment rewinds at its last beat instead, because the next frame may follow.
  // A frame longer than the largest frame is cut, its last kept beat marked last and cut.
  logic                               host_open_r;  // room at the first beat and not a segment
  logic                               host_open;
  logic       [HOST_WORD_COUNT_W-1:0] host_words_r;
  logic       [HOST_WORD_COUNT_W-1:0] host_words;
  logic                               host_room;
  logic                               host_frame;
  logic                               host_write;
  logic                               host_commit;
  logic                               host_rewind_r;
  logic                               host_rewind;
  logic                               host_end;
  logic                               host_cut;
  host_word_t                         host_write_word;
  host_word_t                         host_head;
  logic       [     HOST_COUNT_W-1:0] host_used;

  assign host_room  = 32'(host_used) <= HOST_FIFO_WORDS - FRAME_WORDS;
  assign host_open  = beat_first ? host_room : host_open_r;
  assign host_words = beat_first ? '0 : host_words_r;
  assign host_frame = !(beat_payload && class_app_r);
  assign host_write = s1_valid_r && host_open && 32'(host_words) < FRAME_WORDS && !short_segment;

  always_comb begin
    host_commit = 1'b0;
    if (host_write) begin
      if (beat_tcp) begin
        host_commit = !class_app;
      end else begin
        host_commit = beat_payload || s1_last_r;
      end
    end
  end

  assign host_cut = !s1_last_r && 32'(host_words) == FRAME_WORDS - 1;

  always_comb begin
    host_write_word.data = s1_data_r;
    host_write_word.keep = s1_keep_r;
    host_write_word.last = s1_last_r || host_cut;
    host_write_word.user = '0;
    host_write_word.user[HOST_RX_USER_BAD_FCS] = s1_last_r && s1_user_r;
    host_write_word.user[HOST_RX_USER_CUT] = host_cut;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_open_r   <= 1'b0;
      host_words_r  <= '0;
      host_rewind_r <= 1'b0;
    end else begin
      host_rewind_r <= beat_tcp && class_app && host_open && !s1_last_r;
      if (s1_valid_r) begin
        host_open_r  <= host_open && !(beat_tcp && class_app) && !s1_last_r;
        host_words_r <= host_words + HOST_WORD_COUNT_W'(host_write);
      end
    end
  end

  assign host_rewind = host_rewind_r || short_segment && host_open;
  assign host_end    = frame_end && host_frame && !short_segment;

  prg_oe_rxfifo #(
      .WORDS(HOST_FIFO_WORDS),
      .WIDTH($bits(host_word_t))
  ) u_host_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (host_write),
      .i_write_data(host_write_word),
      .i_commit    (host_commit),
      .i_rewind    (host_rewind),
      .o_used      (host_used),
      .o_valid     (o_host_fifo_valid),
      .o_data      (host_head),
      .i_pop       (i_host_fifo_pop)
  );

  assign o_host_fifo_data = host_head.data;
  assign o_host_fifo_keep = host_head.keep;
  assign o_host_fifo_last = host_head.last;
  assign o_host_fifo_user = host_head.user;

  // EVENT COUNTS
  rxparse_events_t events_nxt;
  rxparse_events_t events_r;
  logic segment_room;  // room for the payload, which a three-beat segment has not got

  assign segment_room = beat_tcp ? app_room_r : class_store_r;

  always_comb begin
    events_nxt                = '0;
    events_nxt.frame          = frame_end;
    events_nxt.app_segment    = segment_end;
    events_nxt.drop_app_room  = segment_end && !segment_room && payload_length_r != '0;
    events_nxt.bad_checksum   = segment_end && !summary_nxt.checksum_ok && !s1_user_r;
    events_nxt.bad_fcs        = frame_end && s1_user_r;
    events_nxt.truncated      = segment_end && truncated;
    events_nxt.oversize       = oversize;
    events_nxt.host_frame     = host_end && host_open;
    events_nxt.drop_host_room = host_end && !host_open;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events = events_r;

  // The remote MAC and the receive window of a connection are for the transmit side
  logic unused_setup;
  always_comb begin
    unused_setup = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      unused_setup ^= ^{i_conn_setup[conn].remote_mac, i_conn_setup[conn].rcv_window};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  summary_one_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_summary_valid |=> !o_summary_valid);

  flush_meets_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !word_joined && !word_tail);

  app_writes_fit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_write |-> 32'(app_used) < APP_FIFO_WORDS);

  app_frames_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(app_frames_r) <= APP_FIFO_FRAMES);

  payload_written_by_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      segment_end && class_store_r |-> word_tail || left_after_word == '0);

  host_rewind_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_rewind_r |-> !host_write);

  short_segment_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short_segment |-> !summary_nxt.checksum_ok && !summary_nxt.stored && !app_admit);

  oversize_segment_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      segment_end && s1_oversize_r |-> !summary_nxt.checksum_ok);

  host_frame_cut_at_largest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_write |-> 32'(host_words) < FRAME_WORDS);

  segment_not_written_to_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_write |-> host_frame);
`endif

endmodule
