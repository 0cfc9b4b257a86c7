// Types, field positions and register map of the order-entry TCP engine.
package prg_oe_pkg;

  // STREAMS
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES);

  // Message tuser, valid on the first beat
  localparam int unsigned MSG_USER_W = 16;
  localparam int unsigned MSG_USER_LENGTH_LSB = 0;
  localparam int unsigned MSG_USER_CONN_LSB = 9;
  localparam int unsigned MSG_USER_SPEC_BIT = 14;

  // App receive tuser, valid on every beat
  localparam int unsigned APP_USER_W = 8;
  localparam int unsigned APP_USER_CONN_LSB = 0;

  // SIZES
  localparam int unsigned MAX_CONNECTIONS = 32;
  localparam int unsigned CONN_W = $clog2(MAX_CONNECTIONS);
  localparam int unsigned MAX_MESSAGE_BYTES = 256;
  localparam int unsigned LENGTH_W = $clog2(MAX_MESSAGE_BYTES + 1);
  localparam int unsigned MAX_MESSAGE_BEATS = MAX_MESSAGE_BYTES / BEAT_BYTES;
  localparam int unsigned MAX_SEND_BUFFER = 16384;
  localparam int unsigned WORD_OFFSET_W = $clog2(MAX_SEND_BUFFER / BEAT_BYTES);
  localparam int unsigned DESCRIPTORS = 64;  // per connection
  localparam int unsigned DESC_INDEX_W = $clog2(DESCRIPTORS);
  localparam int unsigned VERDICTS = 32;
  localparam int unsigned VERDICT_INDEX_W = $clog2(VERDICTS);
  localparam int unsigned GENERATION_W = 2;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned TICK_W = 8;  // a timer tick every 2^TICK_W cycles
  localparam int unsigned TIMER_W = 16;  // ticks
  localparam int unsigned BACKOFF_W = 4;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned DUP_COUNT_W = 2;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned SCALE_W = 4;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned ACKED_W = 16;  // bytes released by one ACK, at most SEND_BUFFER
  localparam int unsigned APP_FIFO_WORDS = 256;
  localparam int unsigned APP_FIFO_FRAMES = 32;
  localparam int unsigned HOST_FIFO_WORDS = 128;
  localparam int unsigned HOST_TX_WORDS = 128;
  localparam int unsigned HOST_RX_USER_W = 2;  // on the last beat
  localparam int unsigned HOST_RX_USER_BAD_FCS = 0;
  localparam int unsigned HOST_RX_USER_CUT = 1;

  // FRAMES
  localparam int unsigned HEADER_BYTES = 54;
  localparam int unsigned ETH_HEADER_BYTES = 14;
  localparam int unsigned IP_HEADER_BYTES = 20;
  localparam int unsigned TCP_HEADER_BYTES = 20;
  localparam int unsigned MAX_FRAME_BYTES = 1514;  // without FCS
  localparam int unsigned MAX_FRAME_BEATS = (MAX_FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned MAX_PAYLOAD_BYTES = MAX_FRAME_BYTES - HEADER_BYTES;
  localparam int unsigned PAYLOAD_LENGTH_W = $clog2(MAX_PAYLOAD_BYTES + 1);
  localparam int unsigned PAYLOAD_SHIFT = HEADER_BYTES % BEAT_BYTES;  // bytes of payload in beat 3 start here

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_VERSION_IHL = 8'h45;
  localparam logic [7:0] IP_PROTOCOL_TCP = 8'd6;
  localparam logic [15:0] IP_FLAGS_DF = 16'h4000;
  localparam logic [7:0] TCP_DATA_OFFSET = 8'h50;

  // The header layout and the flag bits are named whole, although each unit uses only some
  // of them
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BYTE_DST_MAC = 0;
  localparam int unsigned BYTE_SRC_MAC = 6;
  localparam int unsigned BYTE_ETHERTYPE = 12;
  localparam int unsigned BYTE_IP_VERSION = 14;
  localparam int unsigned BYTE_IP_TOS = 15;
  localparam int unsigned BYTE_IP_TOTAL_LENGTH = 16;
  localparam int unsigned BYTE_IP_ID = 18;
  localparam int unsigned BYTE_IP_FLAGS = 20;
  localparam int unsigned BYTE_IP_TTL = 22;
  localparam int unsigned BYTE_IP_PROTOCOL = 23;
  localparam int unsigned BYTE_IP_CHECKSUM = 24;
  localparam int unsigned BYTE_IP_SRC = 26;
  localparam int unsigned BYTE_IP_DST = 30;
  localparam int unsigned BYTE_TCP_SRC_PORT = 34;
  localparam int unsigned BYTE_TCP_DST_PORT = 36;
  localparam int unsigned BYTE_TCP_SEQ = 38;
  localparam int unsigned BYTE_TCP_ACK = 42;
  localparam int unsigned BYTE_TCP_OFFSET = 46;
  localparam int unsigned BYTE_TCP_FLAGS = 47;
  localparam int unsigned BYTE_TCP_WINDOW = 48;
  localparam int unsigned BYTE_TCP_CHECKSUM = 50;
  localparam int unsigned BYTE_TCP_URGENT = 52;
  localparam int unsigned BYTE_PAYLOAD = 54;

  // TCP flag bits
  localparam int unsigned TCP_FIN = 0;
  localparam int unsigned TCP_SYN = 1;
  localparam int unsigned TCP_RST = 2;
  localparam int unsigned TCP_PSH = 3;
  localparam int unsigned TCP_ACK = 4;
  localparam int unsigned TCP_URG = 5;
  /* verilator lint_on UNUSEDPARAM */

  // FRAME KINDS
  typedef enum logic [2:0] {
    FRAME_MESSAGE    = 3'd0,
    FRAME_ACK        = 3'd1,
    FRAME_HOST       = 3'd2,
    FRAME_RETRANSMIT = 3'd3,
    FRAME_PROBE      = 3'd4
  } frame_kind_e;

  // CONNECTION STATES
  typedef enum logic [2:0] {
    CONN_CLOSED      = 3'd0,
    CONN_ESTABLISHED = 3'd1,
    CONN_DRAINING    = 3'd2,
    CONN_RESET       = 3'd3,
    CONN_FAILED      = 3'd4
  } conn_state_e;

  // Reason a live connection closed
  typedef enum logic [1:0] {
    CLOSE_ABORT   = 2'd0,
    CLOSE_RESET   = 2'd1,
    CLOSE_FAILED  = 2'd2,
    CLOSE_DRAINED = 2'd3
  } close_reason_e;

  // Connection commands from the registers
  typedef enum logic [1:0] {
    CONN_COMMAND_OPEN  = 2'd0,
    CONN_COMMAND_DRAIN = 2'd1,
    CONN_COMMAND_ABORT = 2'd2
  } conn_command_e;

  // VERDICT TABLE ENTRY STATES
  typedef enum logic [1:0] {
    VERDICT_FREE    = 2'd0,
    VERDICT_WAITING = 2'd1,
    VERDICT_PASS    = 2'd2,
    VERDICT_CANCEL  = 2'd3
  } verdict_state_e;

  // INTERFACES BETWEEN UNITS

  // txin to txbuf at a message's first beat
  typedef struct packed {
    logic [CONN_W-1:0]          conn;
    logic [LENGTH_W-1:0]        length;
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [TIME_W-1:0]          due_time;  // earliest arbitration cycle
  } msg_start_t;

  // txin's message end event, one cycle after the last beat or the drop
  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic              ok;
    logic [SUM_W-1:0]  sum;   // payload ones' complement sum, unfolded carries folded in
  } msg_end_t;

  // Head unsent message of one connection, presented by txbuf
  typedef struct packed {
    logic                       valid;
    logic                       due;          // earliest arbitration cycle reached, sticky
    logic                       complete;     // message end seen
    logic                       dropped;
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [LENGTH_W-1:0]        length;
    logic [DESC_INDEX_W-1:0]    desc;
    logic [WORD_OFFSET_W-1:0]   word_offset;
    logic [SUM_W-1:0]           sum;
    logic [GENERATION_W-1:0]    generation;
  } msg_head_t;

  // Next message of a connection to resend, presented by txbuf
  typedef struct packed {
    logic                     valid;
    logic [DESC_INDEX_W-1:0]  desc;
    logic [WORD_OFFSET_W-1:0] word_offset;
    logic [LENGTH_W-1:0]      length;
    logic [SUM_W-1:0]         sum;
    logic [SEQ_W-1:0]         seq;          // sequence number of its first send
    logic [GENERATION_W-1:0]  generation;
  } retx_head_t;

  // Scheduler grant, captured in the arbitration cycle
  typedef struct packed {
    frame_kind_e                kind;
    logic [CONN_W-1:0]          conn;
    logic [LENGTH_W-1:0]        length;       // payload bytes, 0 for ACK and host frames
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [DESC_INDEX_W-1:0]    desc;
    logic [WORD_OFFSET_W-1:0]   word_offset;
    logic                       complete;
    logic                       dropped;
    logic [SUM_W-1:0]           sum;
    logic [SEQ_W-1:0]           seq;
    logic [SEQ_W-1:0]           ack;
    logic [GENERATION_W-1:0]    generation;
    logic                       killed;       // its connection closed after the grant
  } grant_t;

  // Grant event to the send buffer and the connection table, with the grant register load
  typedef struct packed {
    frame_kind_e         kind;
    logic [CONN_W-1:0]   conn;
    logic [LENGTH_W-1:0] length;
  } grant_event_t;

  // Granted pointer rollback for a message dropped after its grant
  typedef struct packed {
    logic [CONN_W-1:0]   conn;
    logic [LENGTH_W-1:0] length;
  } rollback_t;

  // Frame end report from txframe, the cycle after the last beat is transferred
  typedef struct packed {
    frame_kind_e kind;
    logic [CONN_W-1:0] conn;
    logic [LENGTH_W-1:0] length;
    logic good;  // ended without the abort mark
    logic late;  // speculative, verdict unknown when the mark was decided
    logic spec;
    logic dropped;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic [DESC_INDEX_W-1:0] desc;
    logic [SEQ_W-1:0] ack;  // acknowledgement number the frame carried
    logic [GENERATION_W-1:0] generation;
    logic stale;  // its connection closed after the grant, so the end changes nothing
  } frame_done_t;

  // Head discard by the scheduler: cancelled or dropped message never sent
  typedef struct packed {
    logic [CONN_W-1:0]          conn;
    logic                       spec;
    logic [VERDICT_INDEX_W-1:0] vidx;
    logic                       dropped;
    logic                       late;        // a frame of it was aborted for a late verdict
    logic [GENERATION_W-1:0]    generation;
  } discard_t;

  // Send-buffer release after an ACK
  typedef struct packed {
    logic [CONN_W-1:0]  conn;
    logic [ACKED_W-1:0] bytes;
  } ack_release_t;

  // Segment summary from rxparse, one per frame of a matched connection
  typedef struct packed {
    logic [CONN_W-1:0]           conn;
    logic [SEQ_W-1:0]            seq;
    logic [SEQ_W-1:0]            ack;
    logic [WINDOW_W-1:0]         window;
    logic [7:0]                  flags;
    logic [PAYLOAD_LENGTH_W-1:0] payload_length;
    logic                        checksum_ok;     // IP header and TCP checksums
    logic                        fcs_ok;
    logic                        stored;          // payload written to the app FIFO
    logic                        stale;           // connection closed since classification
  } seg_summary_t;

  // Delivery decision for one stored segment, in frame order
  typedef struct packed {
    logic                        deliver;
    logic [CONN_W-1:0]           conn;
    logic [PAYLOAD_LENGTH_W-1:0] skip;     // old bytes trimmed from the front
    logic [PAYLOAD_LENGTH_W-1:0] bytes;    // bytes delivered after the trim
  } rx_decision_t;

  // Connection command, with the setup fields that OPEN loads
  typedef struct packed {
    conn_command_e       kind;
    logic [CONN_W-1:0]   conn;
    logic [SEQ_W-1:0]    snd_nxt;
    logic [SEQ_W-1:0]    rcv_nxt;
    logic [WINDOW_W-1:0] snd_window;
    logic [SCALE_W-1:0]  snd_scale;
  } conn_command_t;

  // Retransmission timer settings
  typedef struct packed {
    logic [TIMER_W-1:0]   timeout;        // ticks, 0 taken as 1
    logic [BACKOFF_W-1:0] backoff_limit;
    logic [RETRY_W-1:0]   retry_limit;
  } timer_config_t;

  // Per-connection fields read by the scheduler and the registers
  typedef struct packed {
    conn_state_e             state;
    logic [GENERATION_W-1:0] generation;
    logic [SEQ_W-1:0]        snd_una;
    logic [SEQ_W-1:0]        snd_gnt;
    logic [SEQ_W-1:0]        snd_nxt;
    logic [SEQ_W-1:0]        rcv_nxt;
    logic [SEQ_W-1:0]        snd_wnd;        // scaled
    logic                    pending_ack;
    logic                    ack_owed;       // an aborted frame left the pending ACK unsent
    logic                    fin_received;
    logic                    go_back;        // snd_una below the recover point
    logic                    probe;          // window probe requested
    logic                    probe_wanted;   // head held by the window, nothing outstanding
    logic [DUP_COUNT_W-1:0]  dup_count;
    logic [RETRY_W-1:0]      retries;
    logic [BACKOFF_W-1:0]    backoff;
    logic                    timer_running;
    logic [TIMER_W-1:0]      timer_ticks;
    logic [SEQ_W-1:0]        recover;
  } conn_view_t;

  // Static fields of one connection, held in the registers
  typedef struct packed {
    logic [47:0]         remote_mac;
    logic [31:0]         remote_ip;
    logic [15:0]         local_port;
    logic [15:0]         remote_port;
    logic [WINDOW_W-1:0] rcv_window;   // window field of every frame sent
  } conn_setup_t;

  // EVENT COUNTS
  typedef struct packed {
    logic accepted;
    logic drop_length;
    logic drop_connection;
    logic drop_room;
    logic drop_gap;
    logic drop_short;
    logic drop_long;
    logic verdict_pass;
    logic verdict_cancel;
  } txin_events_t;

  typedef struct packed {
    logic [CONN_W:0]       acked;           // messages released after their ACK this cycle
    logic [DESC_INDEX_W:0] discarded;       // messages discarded at one close
    close_reason_e         discard_reason;
  } txbuf_events_t;

  typedef struct packed {
    logic cancelled;     // speculative message discarded by a cancel verdict
    logic dropped_head;  // dropped message discarded before any frame
    logic late_verdict;  // speculative frame ended by a missing verdict
    logic late_pass;     // late-aborted message granted after its pass
    logic late_cancel;   // late-aborted message discarded after its cancel
  } sched_events_t;

  typedef struct packed {
    logic message_frame;
    logic ack_frame;
    logic host_frame;
    logic aborted_frame;
    logic retransmit_frame;
    logic probe_frame;
    logic host_discard;  // host frame over the buffer, at its last beat
  } txframe_events_t;

  typedef struct packed {
    logic frame;
    logic app_segment;
    logic host_frame;
    logic drop_app_room;
    logic drop_host_room;
    logic bad_checksum;
    logic bad_fcs;
    logic truncated;
    logic oversize;
  } rxparse_events_t;

  typedef logic [HOST_RX_USER_W-1:0] host_rx_user_t;  // marks of a host frame's last beat

  typedef struct packed {
    logic delivered;        // in-order segment with new bytes
    logic trimmed;          // segment that started before rcv_nxt
    logic out_of_order;
    logic old_segment;
    logic acked;            // ACK that advanced snd_una
    logic dup_ack;
    logic fast_retransmit;  // started by a third duplicate ACK
    logic timeout;          // expiry with data outstanding
    logic peer_reset;       // RST at rcv_nxt
    logic challenge;        // challenge ACK for a RST or SYN
    logic fin;              // in-order FIN
    logic drained;          // a drain ended
    logic failed;           // retry limit passed
  } conn_events_t;

  // REGISTER MAP
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  localparam logic [31:0] ID_VALUE = 32'h5052_4F01;

  localparam logic [CSR_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_LOCAL_MAC_HI = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_LOCAL_MAC_LO = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_LOCAL_IP = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_IP_CONFIG = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] REG_VERDICT_LATENCY = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] REG_RETRANSMIT_TIMEOUT = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] REG_RETRANSMIT_LIMITS = 12'h02C;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] REG_COMMAND = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_BASE = 12'h100;
  localparam logic [CSR_ADDR_W-1:0] REG_CONN_BASE = 12'h800;
  localparam int unsigned CONN_STRIDE_W = 6;  // 64 bytes of registers per connection

  // Word offsets inside a connection's block
  localparam logic [3:0] CONN_REG_STATE = 4'h0;
  localparam logic [3:0] CONN_REG_REMOTE_MAC_HI = 4'h1;
  localparam logic [3:0] CONN_REG_REMOTE_MAC_LO = 4'h2;
  localparam logic [3:0] CONN_REG_REMOTE_IP = 4'h3;
  localparam logic [3:0] CONN_REG_PORTS = 4'h4;
  localparam logic [3:0] CONN_REG_SND_START = 4'h5;
  localparam logic [3:0] CONN_REG_RCV_START = 4'h6;
  localparam logic [3:0] CONN_REG_SND_WINDOW = 4'h7;
  localparam logic [3:0] CONN_REG_RCV_WINDOW = 4'h8;
  localparam logic [3:0] CONN_REG_SND_UNA = 4'h9;
  localparam logic [3:0] CONN_REG_SND_NXT = 4'hA;
  localparam logic [3:0] CONN_REG_SND_GNT = 4'hB;
  localparam logic [3:0] CONN_REG_RCV_NXT = 4'hC;
  localparam logic [3:0] CONN_REG_SND_WND = 4'hD;
  localparam logic [3:0] CONN_REG_TIMER = 4'hE;
  localparam logic [3:0] CONN_REG_RECOVER = 4'hF;

  // Field positions of RETRANSMIT_LIMITS and of a connection's STATE register
  localparam int unsigned LIMITS_BACKOFF_LSB = 0;
  localparam int unsigned LIMITS_RETRY_LSB = 8;
  localparam int unsigned STATE_GENERATION_LSB = 4;
  localparam int unsigned STATE_PENDING_BIT = 8;
  localparam int unsigned STATE_FIN_BIT = 9;
  localparam int unsigned STATE_GO_BACK_BIT = 10;
  localparam int unsigned STATE_PROBE_BIT = 11;
  localparam int unsigned STATE_DUP_COUNT_LSB = 12;
  localparam int unsigned STATE_ACK_OWED_BIT = 14;
  localparam int unsigned STATE_RETRIES_LSB = 16;
  localparam int unsigned STATE_BACKOFF_LSB = 20;
  localparam int unsigned TIMER_RUNNING_BIT = 16;

  // Reset values of the timer settings
  localparam logic [TIMER_W-1:0] RETRANSMIT_TIMEOUT_RESET = 16'd1406;  // about 1 ms
  localparam logic [BACKOFF_W-1:0] BACKOFF_LIMIT_RESET = 4'd6;
  localparam logic [RETRY_W-1:0] RETRY_LIMIT_RESET = 4'd8;

  // Commands
  localparam logic [3:0] COMMAND_OPEN = 4'd1;
  localparam logic [3:0] COMMAND_COUNTER_CLEAR = 4'd2;
  localparam logic [3:0] COMMAND_DRAIN = 4'd3;
  localparam logic [3:0] COMMAND_ABORT = 4'd4;

  // Counters, word index from REG_COUNTER_BASE
  typedef enum logic [5:0] {
    COUNT_MSG_ACCEPTED      = 6'd0,
    COUNT_MSG_DROP_LENGTH   = 6'd1,
    COUNT_MSG_DROP_CONN     = 6'd2,
    COUNT_MSG_DROP_ROOM     = 6'd3,
    COUNT_MSG_DROP_GAP      = 6'd4,
    COUNT_MSG_DROP_SHORT    = 6'd5,
    COUNT_MSG_DROP_LONG     = 6'd6,
    COUNT_VERDICT_PASS      = 6'd7,
    COUNT_VERDICT_CANCEL    = 6'd8,
    COUNT_MSG_CANCELLED     = 6'd9,
    COUNT_MSG_DROPPED_HEAD  = 6'd10,
    COUNT_LATE_VERDICT      = 6'd11,
    COUNT_TX_MESSAGE_FRAMES = 6'd12,
    COUNT_TX_ACK_FRAMES     = 6'd13,
    COUNT_TX_HOST_FRAMES    = 6'd14,
    COUNT_TX_ABORTED_FRAMES = 6'd15,
    COUNT_RX_FRAMES         = 6'd16,
    COUNT_RX_APP_SEGMENTS   = 6'd17,
    COUNT_RX_HOST_FRAMES    = 6'd18,
    COUNT_RX_DROP_APP_ROOM  = 6'd19,
    COUNT_RX_DROP_HOST_ROOM = 6'd20,
    COUNT_RX_BAD_CHECKSUM   = 6'd21,
    COUNT_RX_BAD_FCS        = 6'd22,
    COUNT_RX_DELIVERED      = 6'd23,
    COUNT_RX_TRIMMED        = 6'd24,
    COUNT_RX_OUT_OF_ORDER   = 6'd25,
    COUNT_RX_OLD            = 6'd26,
    COUNT_ACKS              = 6'd27,
    COUNT_MSG_ACKED         = 6'd28,
    COUNT_DISCARDED_ABORT   = 6'd29,
    COUNT_DISCARDED_RESET   = 6'd30,
    COUNT_DISCARDED_FAILED  = 6'd31,
    COUNT_LATE_PASS         = 6'd32,
    COUNT_LATE_CANCEL       = 6'd33,
    COUNT_TX_RETRANSMIT     = 6'd34,
    COUNT_TX_PROBE          = 6'd35,
    COUNT_DUP_ACKS          = 6'd36,
    COUNT_FAST_RETRANSMITS  = 6'd37,
    COUNT_TIMEOUTS          = 6'd38,
    COUNT_RX_RESETS         = 6'd39,
    COUNT_RX_CHALLENGES     = 6'd40,
    COUNT_RX_FINS           = 6'd41,
    COUNT_RX_TRUNCATED      = 6'd42,
    COUNT_RX_OVERSIZE       = 6'd43,
    COUNT_TX_HOST_DISCARDS  = 6'd44
  } counter_e;
  localparam int unsigned COUNTERS = 45;

  // Interrupt status bits
  localparam int unsigned IRQ_MSG_DROP = 0;
  localparam int unsigned IRQ_LATE_VERDICT = 1;
  localparam int unsigned IRQ_RX_DROP = 2;
  localparam int unsigned IRQ_RX_ERROR = 3;
  localparam int unsigned IRQ_DRAINED = 4;
  localparam int unsigned IRQ_PEER_RESET = 5;
  localparam int unsigned IRQ_FAILED = 6;
  localparam int unsigned IRQ_PEER_FIN = 7;
  localparam int unsigned IRQ_BITS = 8;

  // Send-buffer words of a message of the given length
  localparam int unsigned MESSAGE_WORDS_W = $clog2(MAX_MESSAGE_BEATS + 1);

  function automatic logic [MESSAGE_WORDS_W-1:0] message_words(input logic [LENGTH_W-1:0] length);
    logic [LENGTH_W:0] rounded;
    rounded = {1'b0, length} + (LENGTH_W + 1)'(BEAT_BYTES - 1);
    return MESSAGE_WORDS_W'(rounded >> BEAT_BYTES_W);
  endfunction

  // Ones' complement add of two 16-bit words with the end-around carry
  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + 16'(sum[16]);
  endfunction

endpackage
