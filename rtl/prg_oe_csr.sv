// AXI4-Lite registers of the order-entry engine, with its time base, connection setup and counters.
module prg_oe_csr
  import prg_oe_pkg::*;
#(
    parameter  int unsigned CONNECTIONS = 8,
    parameter  int unsigned SEND_BUFFER = 4096,
    localparam int unsigned STROBE_W    = CSR_DATA_W / 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // AXI4-LITE
    input  logic                              i_csr_awvalid,
    output logic                              o_csr_awready,
    input  logic            [ CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                              i_csr_wvalid,
    output logic                              o_csr_wready,
    input  logic            [ CSR_DATA_W-1:0] i_csr_wdata,
    input  logic            [   STROBE_W-1:0] i_csr_wstrb,
    output logic                              o_csr_bvalid,
    input  logic                              i_csr_bready,
    output logic            [            1:0] o_csr_bresp,
    input  logic                              i_csr_arvalid,
    output logic                              o_csr_arready,
    input  logic            [ CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                              o_csr_rvalid,
    input  logic                              i_csr_rready,
    output logic            [ CSR_DATA_W-1:0] o_csr_rdata,
    output logic            [            1:0] o_csr_rresp,
    // TIME BASE AND GLOBAL CONFIGURATION
    output logic            [     TIME_W-1:0] o_time,
    output logic            [           47:0] o_local_mac,
    output logic            [           31:0] o_local_ip,
    output logic            [            7:0] o_ip_ttl,
    output logic            [            7:0] o_ip_tos,
    output logic            [            7:0] o_verdict_latency,
    // CONNECTIONS
    output conn_setup_t                       o_conn_setup     [CONNECTIONS],
    output logic                              o_command_valid,
    output conn_command_t                     o_command,
    output logic            [CONNECTIONS-1:0] o_abort_select,
    output timer_config_t                     o_timer_config,
    input  conn_view_t                        i_conn_view      [CONNECTIONS],
    // COUNTED EVENTS
    input  txin_events_t                      i_txin_events,
    input  txbuf_events_t                     i_txbuf_events,
    input  sched_events_t                     i_sched_events,
    input  txframe_events_t                   i_txframe_events,
    input  rxparse_events_t                   i_rxparse_events,
    input  conn_events_t                      i_conn_events,
    // INTERRUPT
    output logic                              o_irq
);

  localparam int unsigned WORD_BYTES_W = $clog2(STROBE_W);
  localparam int unsigned WORD_INDEX_W = CSR_ADDR_W - WORD_BYTES_W;
  localparam int unsigned CONN_INDEX_W = $clog2(CONNECTIONS);
  localparam int unsigned CONN_FIELD_W = CONN_STRIDE_W - WORD_BYTES_W;
  localparam int unsigned CONN_WORDS = 2 ** CONN_FIELD_W;
  localparam int unsigned CONN_MAPPED_WORDS = int'(CONN_REG_RECOVER) + 1;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned CONFIG_FIELD_W = 8;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned COMMAND_CONN_LSB = 8;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [7:0] TTL_RESET = 8'd64;
  localparam logic [7:0] VERDICT_LATENCY_RESET = 8'd12;

  // REGISTER LAYOUTS
  typedef logic [CSR_DATA_W-1:0] word_t;
  typedef logic [STROBE_W-1:0] strobe_t;
  typedef word_t [CONN_WORDS-1:0] conn_words_t;

  typedef struct packed {
    logic [CONFIG_FIELD_W-1:0] verdicts;
    logic [CONFIG_FIELD_W-1:0] descriptors;
    logic [CONFIG_FIELD_W-1:0] send_buffer_log2;
    logic [CONFIG_FIELD_W-1:0] connections;
  } config_word_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  tos;
    logic [7:0]  ttl;
  } ip_config_t;

  typedef struct packed {
    logic [15:0] local_port;
    logic [15:0] remote_port;
  } ports_word_t;

  typedef struct packed {
    logic [CSR_DATA_W-SCALE_W-WINDOW_W-1:0] reserved;
    logic [SCALE_W-1:0]                     scale;
    logic [WINDOW_W-1:0]                    window;
  } snd_window_word_t;

  // Fields of a connection used only by OPEN
  typedef struct packed {
    logic [SEQ_W-1:0]    snd_start;
    logic [SEQ_W-1:0]    rcv_start;
    logic [WINDOW_W-1:0] snd_window;
    logic [SCALE_W-1:0]  snd_scale;
  } conn_start_t;

  // Registers and commands selected by a write address
  typedef struct packed {
    logic local_mac_high;
    logic local_mac_low;
    logic local_ip;
    logic ip_config;
    logic verdict_latency;
    logic retransmit_timeout;
    logic retransmit_limits;
    logic irq_status;
    logic irq_enable;
    logic command;
    logic counter_clear;
    logic conn_setup;
  } write_select_t;

  // ADDRESS BLOCKS
  function automatic logic [CSR_ADDR_W-1:0] word_address(input logic [WORD_INDEX_W-1:0] word);
    return {word, WORD_BYTES_W'(0)};
  endfunction

  function automatic logic in_block(input logic [CSR_ADDR_W-1:0] address,
                                    input logic [CSR_ADDR_W-1:0] base, input int unsigned words);
    logic [CSR_ADDR_W-1:0] offset;
    offset = address - base;
    return address >= base && 32'(offset >> WORD_BYTES_W) < words;
  endfunction

  function automatic logic setup_field(input logic [CONN_FIELD_W-1:0] field);
    return field >= CONN_REG_REMOTE_MAC_HI && field <= CONN_REG_RCV_WINDOW;
  endfunction

  // BYTE MERGE
  function automatic word_t merge_bytes(input word_t current, input word_t written,
                                        input strobe_t strobe);
    word_t merged;
    for (int lane = 0; lane < STROBE_W; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? written[lane*8+:8] : current[lane*8+:8];
    end
    return merged;
  endfunction

  // CONNECTION WORDS
  function automatic conn_words_t setup_to_words(input conn_setup_t setup,
                                                 input conn_start_t start);
    conn_words_t words;
    words = '0;
    words[CONN_REG_REMOTE_MAC_HI] = CSR_DATA_W'(setup.remote_mac[47:32]);
    words[CONN_REG_REMOTE_MAC_LO] = setup.remote_mac[31:0];
    words[CONN_REG_REMOTE_IP] = setup.remote_ip;
    words[CONN_REG_PORTS] = ports_word_t'{
        local_port: setup.local_port,
        remote_port: setup.remote_port
    };
    words[CONN_REG_SND_START] = start.snd_start;
    words[CONN_REG_RCV_START] = start.rcv_start;
    words[CONN_REG_SND_WINDOW] = snd_window_word_t'{
        reserved: '0,
        scale: start.snd_scale,
        window: start.snd_window
    };
    words[CONN_REG_RCV_WINDOW] = CSR_DATA_W'(setup.rcv_window);
    return words;
  endfunction

  function automatic conn_setup_t words_to_setup(input conn_words_t words);
    conn_setup_t setup;
    ports_word_t ports;
    ports             = words[CONN_REG_PORTS];
    setup.remote_mac  = {words[CONN_REG_REMOTE_MAC_HI][15:0], words[CONN_REG_REMOTE_MAC_LO]};
    setup.remote_ip   = words[CONN_REG_REMOTE_IP];
    setup.local_port  = ports.local_port;
    setup.remote_port = ports.remote_port;
    setup.rcv_window  = words[CONN_REG_RCV_WINDOW][WINDOW_W-1:0];
    return setup;
  endfunction

  function automatic conn_start_t words_to_start(input conn_words_t words);
    conn_start_t start;
    start.snd_start  = words[CONN_REG_SND_START];
    start.rcv_start  = words[CONN_REG_RCV_START];
    start.snd_window = words[CONN_REG_SND_WINDOW][WINDOW_W-1:0];
    start.snd_scale  = words[CONN_REG_SND_WINDOW][WINDOW_W+:SCALE_W];
    return start;
  endfunction

  // Live fields of a connection from the connection table. The probe request is the
  // scheduler's, and software sees the condition behind it instead.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic conn_words_t view_to_words(input conn_words_t setup_words,
                                                input conn_view_t view);
    /* verilator lint_on UNUSEDSIGNAL */
    conn_words_t words;
    words = setup_words;
    words[CONN_REG_STATE] = '0;
    words[CONN_REG_STATE][$bits(conn_state_e)-1:0] = view.state;
    words[CONN_REG_STATE][STATE_GENERATION_LSB+:GENERATION_W] = view.generation;
    words[CONN_REG_STATE][STATE_PENDING_BIT] = view.pending_ack;
    words[CONN_REG_STATE][STATE_FIN_BIT] = view.fin_received;
    words[CONN_REG_STATE][STATE_GO_BACK_BIT] = view.go_back;
    words[CONN_REG_STATE][STATE_PROBE_BIT] = view.probe_wanted;
    words[CONN_REG_STATE][STATE_DUP_COUNT_LSB+:DUP_COUNT_W] = view.dup_count;
    words[CONN_REG_STATE][STATE_ACK_OWED_BIT] = view.ack_owed;
    words[CONN_REG_STATE][STATE_RETRIES_LSB+:RETRY_W] = view.retries;
    words[CONN_REG_STATE][STATE_BACKOFF_LSB+:BACKOFF_W] = view.backoff;
    words[CONN_REG_SND_UNA] = view.snd_una;
    words[CONN_REG_SND_NXT] = view.snd_nxt;
    words[CONN_REG_SND_GNT] = view.snd_gnt;
    words[CONN_REG_RCV_NXT] = view.rcv_nxt;
    words[CONN_REG_SND_WND] = view.snd_wnd;
    words[CONN_REG_TIMER] = '0;
    words[CONN_REG_TIMER][TIMER_W-1:0] = view.timer_ticks;
    words[CONN_REG_TIMER][TIMER_RUNNING_BIT] = view.timer_running;
    words[CONN_REG_RECOVER] = view.recover;
    return words;
  endfunction

  // WRITE CHANNEL
  logic aw_valid_r;
  logic [CSR_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  word_t w_data_r;
  strobe_t w_strobe_r;
  logic w_strobe_full_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic aw_accept;
  logic w_accept;
  logic perform;

  assign o_csr_awready = i_rst_n && !aw_valid_r;
  assign o_csr_wready = i_rst_n && !w_valid_r;
  assign aw_accept = i_csr_awvalid && o_csr_awready;
  assign w_accept = i_csr_wvalid && o_csr_wready;
  assign perform = aw_valid_r && w_valid_r && !bvalid_r;

  // CONNECTION STATE SEEN BY WRITES
  // A connection with a command whose effect the view does not show yet takes no other
  // command and no setup write, whatever the latency of the connection table. The pending
  // flag clears one cycle after the view shows the effect, so it is masked by command_done
  // to let a write taken in the command's BVALID cycle be judged on that view.
  logic [CONNECTIONS-1:0] command_pending_r;
  logic [CONNECTIONS-1:0] command_waiting;  // pending, effect not yet in the view
  logic [CONNECTIONS-1:0] conn_established;
  logic [CONNECTIONS-1:0] conn_live;
  logic [CONNECTIONS-1:0] conn_idle;  // not live, no command waiting

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_state
    assign conn_established[conn] = i_conn_view[conn].state == CONN_ESTABLISHED;
    assign conn_live[conn] = conn_established[conn] || i_conn_view[conn].state == CONN_DRAINING;
    assign conn_idle[conn] = !conn_live[conn] && !command_waiting[conn];
  end

  // WRITE DECODE
  write_select_t write_select;
  logic write_mapped;
  logic write_refused;
  logic write_enable;
  logic [CONN_W-1:0] write_conn;
  logic [CONN_FIELD_W-1:0] write_field;
  logic write_conn_valid;
  logic write_conn_idle;
  logic [OPCODE_W-1:0] command_opcode;
  logic [CONN_W-1:0] command_conn;
  logic [CONN_INDEX_W-1:0] command_index;
  logic command_conn_valid;
  logic command_allowed;
  conn_command_e command_kind;

  assign write_conn = aw_addr_r[CONN_STRIDE_W+:CONN_W];
  assign write_field = aw_addr_r[WORD_BYTES_W+:CONN_FIELD_W];
  assign write_conn_valid = aw_addr_r >= REG_CONN_BASE && 32'(write_conn) < CONNECTIONS;
  assign write_conn_idle = conn_idle[write_conn[CONN_INDEX_W-1:0]];
  assign command_opcode = w_data_r[OPCODE_W-1:0];
  assign command_conn = w_data_r[COMMAND_CONN_LSB+:CONN_W];
  assign command_index = command_conn[CONN_INDEX_W-1:0];
  assign command_conn_valid = 32'(command_conn) < CONNECTIONS;

  // Connection commands and the state each needs
  always_comb begin
    command_kind = CONN_COMMAND_OPEN;
    command_allowed = 1'b0;
    unique case (command_opcode)
      COMMAND_OPEN: begin
        command_allowed = conn_idle[command_index];
      end
      COMMAND_DRAIN: begin
        command_kind = CONN_COMMAND_DRAIN;
        command_allowed = conn_established[command_index] && !command_waiting[command_index];
      end
      COMMAND_ABORT: begin
        command_kind = CONN_COMMAND_ABORT;
        command_allowed = conn_live[command_index] && !command_waiting[command_index];
      end
      default: begin
      end
    endcase
    command_allowed &= command_conn_valid;
  end

  always_comb begin
    write_select  = '0;
    write_mapped  = 1'b1;
    write_refused = 1'b0;
    case (aw_addr_r)
      REG_LOCAL_MAC_HI: write_select.local_mac_high = 1'b1;
      REG_LOCAL_MAC_LO: write_select.local_mac_low = 1'b1;
      REG_LOCAL_IP: write_select.local_ip = 1'b1;
      REG_IP_CONFIG: write_select.ip_config = 1'b1;
      REG_VERDICT_LATENCY: write_select.verdict_latency = 1'b1;
      REG_RETRANSMIT_TIMEOUT: write_select.retransmit_timeout = 1'b1;
      REG_RETRANSMIT_LIMITS: write_select.retransmit_limits = 1'b1;
      REG_IRQ_STATUS: write_select.irq_status = 1'b1;
      REG_IRQ_ENABLE: write_select.irq_enable = 1'b1;
      REG_COMMAND: begin
        write_select.command = command_allowed;
        write_select.counter_clear = command_opcode == COMMAND_COUNTER_CLEAR;
        write_refused = !w_strobe_full_r || !(write_select.counter_clear || command_allowed);
      end
      // Writes to read-only registers are answered and have no effect.
      REG_ID, REG_CONFIG, REG_TIME: begin
      end
      default: begin
        if (write_conn_valid) begin
          write_select.conn_setup = setup_field(write_field);
          write_mapped = 32'(write_field) < CONN_MAPPED_WORDS;
          write_refused = write_select.conn_setup && !write_conn_idle;
        end else begin
          write_mapped = in_block(aw_addr_r, REG_COUNTER_BASE, COUNTERS);
        end
      end
    endcase
  end

  assign write_enable = perform && write_mapped && !write_refused;

  // WRITE RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      bvalid_r   <= 1'b0;
      bresp_r    <= RESP_OKAY;
    end else begin
      if (aw_accept) begin
        aw_valid_r <= 1'b1;
      end else if (perform) begin
        aw_valid_r <= 1'b0;
      end

      if (w_accept) begin
        w_valid_r <= 1'b1;
      end else if (perform) begin
        w_valid_r <= 1'b0;
      end

      if (perform) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_enable ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_accept) begin
      aw_addr_r <= word_address(i_csr_awaddr[CSR_ADDR_W-1:WORD_BYTES_W]);
    end
    if (w_accept) begin
      w_data_r        <= i_csr_wdata;
      w_strobe_r      <= i_csr_wstrb;
      w_strobe_full_r <= &i_csr_wstrb;
    end
  end

  assign o_csr_bvalid = i_rst_n && bvalid_r;
  assign o_csr_bresp  = bresp_r;

  // GLOBAL REGISTERS
  logic [TIME_W-1:0] time_r;
  logic [47:0] local_mac_r;
  logic [31:0] local_ip_r;
  ip_config_t ip_config_r;
  logic [7:0] verdict_latency_r;
  logic [TIMER_W-1:0] retransmit_timeout_r;
  logic [BACKOFF_W-1:0] backoff_limit_r;
  logic [RETRY_W-1:0] retry_limit_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  word_t local_mac_low_written;
  word_t local_ip_written;
  // Waived because only the field bits of these merged words are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t local_mac_high_written;
  ip_config_t ip_config_written;
  word_t verdict_latency_written;
  word_t timeout_written;
  word_t limits_written;
  word_t irq_enable_written;
  word_t irq_clear_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IRQ_BITS-1:0] irq_clear;
  word_t limits_word;

  always_comb begin
    limits_word = '0;
    limits_word[LIMITS_BACKOFF_LSB+:BACKOFF_W] = backoff_limit_r;
    limits_word[LIMITS_RETRY_LSB+:RETRY_W] = retry_limit_r;
  end

  always_comb begin
    local_mac_high_written  = merge_bytes(CSR_DATA_W'(local_mac_r[47:32]), w_data_r, w_strobe_r);
    local_mac_low_written   = merge_bytes(local_mac_r[31:0], w_data_r, w_strobe_r);
    local_ip_written        = merge_bytes(local_ip_r, w_data_r, w_strobe_r);
    ip_config_written       = merge_bytes(ip_config_r, w_data_r, w_strobe_r);
    verdict_latency_written = merge_bytes(CSR_DATA_W'(verdict_latency_r), w_data_r, w_strobe_r);
    timeout_written         = merge_bytes(CSR_DATA_W'(retransmit_timeout_r), w_data_r, w_strobe_r);
    limits_written          = merge_bytes(limits_word, w_data_r, w_strobe_r);
    irq_enable_written      = merge_bytes(CSR_DATA_W'(irq_enable_r), w_data_r, w_strobe_r);
    irq_clear_written       = merge_bytes('0, w_data_r, w_strobe_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_mac_r          <= '0;
      local_ip_r           <= '0;
      ip_config_r          <= '{reserved: '0, tos: '0, ttl: TTL_RESET};
      verdict_latency_r    <= VERDICT_LATENCY_RESET;
      retransmit_timeout_r <= RETRANSMIT_TIMEOUT_RESET;
      backoff_limit_r      <= BACKOFF_LIMIT_RESET;
      retry_limit_r        <= RETRY_LIMIT_RESET;
      irq_enable_r         <= '0;
    end else if (write_enable) begin
      if (write_select.local_mac_high) begin
        local_mac_r[47:32] <= local_mac_high_written[15:0];
      end
      if (write_select.local_mac_low) begin
        local_mac_r[31:0] <= local_mac_low_written;
      end
      if (write_select.local_ip) begin
        local_ip_r <= local_ip_written;
      end
      if (write_select.ip_config) begin
        ip_config_r.tos <= ip_config_written.tos;
        ip_config_r.ttl <= ip_config_written.ttl;
      end
      if (write_select.verdict_latency) begin
        verdict_latency_r <= verdict_latency_written[7:0];
      end
      if (write_select.retransmit_timeout) begin
        retransmit_timeout_r <= timeout_written[TIMER_W-1:0];
      end
      if (write_select.retransmit_limits) begin
        backoff_limit_r <= limits_written[LIMITS_BACKOFF_LSB+:BACKOFF_W];
        retry_limit_r   <= limits_written[LIMITS_RETRY_LSB+:RETRY_W];
      end
      if (write_select.irq_enable) begin
        irq_enable_r <= irq_enable_written[IRQ_BITS-1:0];
      end
    end
  end

  assign o_local_mac = local_mac_r;
  assign o_local_ip = local_ip_r;
  assign o_ip_ttl = ip_config_r.ttl;
  assign o_ip_tos = ip_config_r.tos;
  assign o_verdict_latency = verdict_latency_r;

  // Timer settings go out as written, a zero timeout included
  assign o_timer_config = '{
          timeout: retransmit_timeout_r,
          backoff_limit: backoff_limit_r,
          retry_limit: retry_limit_r
      };

  // TIME BASE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign o_time = time_r;

  // CONNECTION SETUP
  conn_setup_t setup_r[CONNECTIONS];
  conn_start_t start_r[CONNECTIONS];
  conn_setup_t setup_written[CONNECTIONS];
  conn_start_t start_written[CONNECTIONS];
  logic [CONNECTIONS-1:0] setup_write;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_words_t words;
      words = setup_to_words(setup_r[conn], start_r[conn]);
      for (int word = 0; word < CONN_WORDS; word++) begin
        if (write_field == CONN_FIELD_W'(word)) begin
          words[word] = merge_bytes(words[word], w_data_r, w_strobe_r);
        end
      end
      setup_written[conn] = words_to_setup(words);
      start_written[conn] = words_to_start(words);
      setup_write[conn]   = write_enable && write_select.conn_setup && write_conn == CONN_W'(conn);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (!i_rst_n) begin
        setup_r[conn] <= '0;
        start_r[conn] <= '0;
      end else if (setup_write[conn]) begin
        setup_r[conn] <= setup_written[conn];
        start_r[conn] <= start_written[conn];
      end
    end
  end

  assign o_conn_setup = setup_r;

  // CONNECTION COMMANDS
  // The command goes out in the BVALID cycle. The state that allowed it is checked again
  // there, because a connection can close by itself in between, and a DRAIN or ABORT of a
  // connection that is no longer live must not reach the connection table.
  logic command_valid_r;
  conn_command_t command_r;
  logic [CONNECTIONS-1:0] command_select_r;
  logic command_enable;
  logic [CONNECTIONS-1:0] command_still_allowed;
  conn_command_e pending_kind_r[CONNECTIONS];
  logic [CONNECTIONS-1:0] command_done;  // the view shows the pending command's effect
  conn_start_t command_start;

  assign command_enable = write_enable && write_select.command;
  assign command_start  = start_r[command_index];

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_command
    always_comb begin
      unique case (command_r.kind)
        CONN_COMMAND_OPEN: command_still_allowed[conn] = !conn_live[conn];
        CONN_COMMAND_DRAIN: command_still_allowed[conn] = conn_established[conn];
        default: command_still_allowed[conn] = conn_live[conn];
      endcase
      unique case (pending_kind_r[conn])
        CONN_COMMAND_OPEN: command_done[conn] = conn_live[conn];
        CONN_COMMAND_DRAIN: command_done[conn] = !conn_established[conn];
        default: command_done[conn] = !conn_live[conn];
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_kind_r[conn] <= CONN_COMMAND_OPEN;
      end else if (command_enable && command_conn == CONN_W'(conn)) begin
        pending_kind_r[conn] <= command_kind;
      end
    end
  end

  assign command_waiting = command_pending_r & ~command_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_valid_r   <= 1'b0;
      command_r         <= '0;
      command_select_r  <= '0;
      command_pending_r <= '0;
    end else begin
      command_valid_r <= command_enable;
      if (command_enable) begin
        command_r.kind <= command_kind;
        command_r.conn <= command_conn;
        command_r.snd_nxt <= command_start.snd_start;
        command_r.rcv_nxt <= command_start.rcv_start;
        command_r.snd_window <= command_start.snd_window;
        command_r.snd_scale <= command_start.snd_scale;
        for (int conn = 0; conn < CONNECTIONS; conn++) begin
          command_select_r[conn] <= command_conn == CONN_W'(conn);
        end
      end

      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        if (command_enable && command_conn == CONN_W'(conn)) begin
          command_pending_r[conn] <= 1'b1;
        end else if (command_done[conn]) begin
          command_pending_r[conn] <= 1'b0;
        end
      end
    end
  end

  assign o_command_valid = i_rst_n && command_valid_r
      && |(command_select_r & command_still_allowed);
  assign o_command = command_r;

  // The ABORT of this cycle straight from the command flops, for the grant and the abort mark.
  // It skips the second state check, because a connection that fails it closed at the last
  // edge and has its close pulse in this cycle anyway.
  assign o_abort_select = command_valid_r && command_r.kind == CONN_COMMAND_ABORT ?
      command_select_r : '0;

  // COUNTERS AND INTERRUPTS
  word_t counter_r[COUNTERS];
  logic counter_clear;

  assign counter_clear = write_enable && write_select.counter_clear;
  assign irq_clear = write_enable && write_select.irq_status ? irq_clear_written[IRQ_BITS-1:0] : '0;

  prg_oe_csr_counters u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_txin_events   (i_txin_events),
      .i_txbuf_events  (i_txbuf_events),
      .i_sched_events  (i_sched_events),
      .i_txframe_events(i_txframe_events),
      .i_rxparse_events(i_rxparse_events),
      .i_conn_events   (i_conn_events),
      .i_counter_clear (counter_clear),
      .o_counters      (counter_r),
      .i_irq_clear     (irq_clear),
      .i_irq_enable    (irq_enable_r),
      .o_irq_status    (irq_status_r),
      .o_irq           (o_irq)
  );

  // READ ADDRESS
  // The address is registered on the AR handshake and the data formed from it in the next
  // cycle. The connection is decoded to a one-hot select here, so the read multiplexer
  // over the connections is a flat AND-OR.
  logic read_pending_r;
  logic [CSR_ADDR_W-1:0] read_addr_r;
  logic [CONNECTIONS-1:0] read_conn_select_r;
  logic rvalid_r;
  logic read_accept;
  logic [CSR_ADDR_W-1:0] read_request;
  logic [CONN_W-1:0] read_request_conn;

  assign o_csr_arready = i_rst_n && !read_pending_r && !rvalid_r;
  assign read_accept = i_csr_arvalid && o_csr_arready;
  assign read_request = word_address(i_csr_araddr[CSR_ADDR_W-1:WORD_BYTES_W]);
  assign read_request_conn = read_request[CONN_STRIDE_W+:CONN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_accept) begin
      read_addr_r <= read_request;
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        read_conn_select_r[conn] <= read_request >= REG_CONN_BASE &&
            read_request_conn == CONN_W'(conn);
      end
    end
  end

  // CONNECTION READ
  conn_words_t conn_words[CONNECTIONS];
  conn_words_t selected_words;
  logic [CONN_FIELD_W-1:0] read_field;
  word_t conn_read_data;
  logic conn_read_hit;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_words[conn] =
          view_to_words(setup_to_words(setup_r[conn], start_r[conn]), i_conn_view[conn]);
    end

    selected_words = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      selected_words |= read_conn_select_r[conn] ? conn_words[conn] : '0;
    end
  end

  assign read_field     = read_addr_r[WORD_BYTES_W+:CONN_FIELD_W];
  assign conn_read_data = selected_words[read_field];
  assign conn_read_hit  = |read_conn_select_r;

  // READ DECODE
  config_word_t config_word;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  word_t read_data;
  logic read_mapped;

  assign config_word = '{
          verdicts: CONFIG_FIELD_W'(VERDICTS),
          descriptors: CONFIG_FIELD_W'(DESCRIPTORS),
          send_buffer_log2: CONFIG_FIELD_W'($clog2(SEND_BUFFER)),
          connections: CONFIG_FIELD_W'(CONNECTIONS)
      };
  assign counter_index = COUNTER_INDEX_W'((read_addr_r - REG_COUNTER_BASE) >> WORD_BYTES_W);

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    case (read_addr_r)
      REG_ID: read_data = ID_VALUE;
      REG_CONFIG: read_data = config_word;
      REG_LOCAL_MAC_HI: read_data = CSR_DATA_W'(local_mac_r[47:32]);
      REG_LOCAL_MAC_LO: read_data = local_mac_r[31:0];
      REG_LOCAL_IP: read_data = local_ip_r;
      REG_IP_CONFIG: read_data = ip_config_r;
      REG_VERDICT_LATENCY: read_data = CSR_DATA_W'(verdict_latency_r);
      REG_RETRANSMIT_TIMEOUT: read_data = CSR_DATA_W'(retransmit_timeout_r);
      REG_RETRANSMIT_LIMITS: read_data = limits_word;
      REG_TIME: read_data = CSR_DATA_W'(time_r);
      REG_IRQ_STATUS: read_data = CSR_DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: read_data = CSR_DATA_W'(irq_enable_r);
      // The command register is write-only and reads as zero.
      REG_COMMAND: begin
      end
      default: begin
        if (conn_read_hit) begin
          read_data   = conn_read_data;
          read_mapped = 32'(read_field) < CONN_MAPPED_WORDS;
        end else if (in_block(read_addr_r, REG_COUNTER_BASE, COUNTERS)) begin
          read_data = counter_r[counter_index];
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // READ CHANNEL
  word_t rdata_r;
  logic [1:0] rresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
    end else begin
      if (read_pending_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_mapped ? read_data : '0;
        rresp_r  <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_csr_rvalid = i_rst_n && rvalid_r;
  assign o_csr_rdata  = rdata_r;
  assign o_csr_rresp  = rresp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic write_command;

  assign write_command = aw_addr_r == REG_COMMAND;

  quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_bvalid
      && !o_csr_arready && !o_csr_rvalid && !o_command_valid);

  // Manager rules
  awvalid_held_until_awready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_awvalid && !o_csr_awready |=> i_csr_awvalid && $stable(
      i_csr_awaddr
  ));

  wvalid_held_until_wready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_wvalid && !o_csr_wready |=> i_csr_wvalid && $stable(
      i_csr_wdata
  ) && $stable(
      i_csr_wstrb
  ));

  arvalid_held_until_arready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_arvalid && !o_csr_arready |=> i_csr_arvalid && $stable(
      i_csr_araddr
  ));

  // Responses
  bvalid_held_until_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ));

  rvalid_held_until_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  ));

  // One transfer at a time
  arready_low_while_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r || o_csr_rvalid |-> !o_csr_arready);

  pending_read_answered_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r |=> o_csr_rvalid && !read_pending_r);

  rvalid_only_after_pending_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_csr_rvalid
  ) |-> $past(
      read_pending_r
  ));

  awready_low_while_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_valid_r |-> !o_csr_awready);

  wready_low_while_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r |-> !o_csr_wready);

  no_write_while_response_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) perform |-> !o_csr_bvalid);

  write_answered_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) perform |=> o_csr_bvalid && !$past(
      bvalid_r
  ));

  // Commands
  partial_strobe_command_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      perform && write_command && !w_strobe_full_r |=> o_csr_bresp == RESP_SLVERR);

  command_pulse_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_command_valid |=> !o_command_valid);

  command_with_first_okay_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_command_valid |-> o_csr_bvalid && o_csr_bresp == RESP_OKAY && !$past(
      bvalid_r
  ));

  command_only_in_allowed_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      command_enable |-> 32'(command_conn) < CONNECTIONS && !command_waiting[command_index]
      && (command_kind == CONN_COMMAND_OPEN ? !conn_live[command_index]
      : command_kind == CONN_COMMAND_DRAIN ? conn_established[command_index]
      : conn_live[command_index]));

  command_state_held_at_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_command_valid |-> (o_command.kind == CONN_COMMAND_OPEN
      ? !conn_live[o_command.conn[CONN_INDEX_W-1:0]]
      : o_command.kind == CONN_COMMAND_DRAIN ? conn_established[o_command.conn[CONN_INDEX_W-1:0]]
      : conn_live[o_command.conn[CONN_INDEX_W-1:0]]));

  unknown_opcode_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      perform && write_command && !(command_opcode inside {COMMAND_OPEN, COMMAND_COUNTER_CLEAR,
      COMMAND_DRAIN, COMMAND_ABORT}) |=> o_csr_bresp == RESP_SLVERR);

  drain_discards_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_txbuf_events.discarded != '0 |-> i_txbuf_events.discard_reason != CLOSE_DRAINED);

  no_clear_on_partial_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counter_clear |-> w_strobe_full_r);

  // Time base
  time_counts_every_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_time == $past(
      o_time
  ) + 1'b1);

  // Setup fields of an open connection
  // The checks read packed copies, because Verilator rejects $past of an unpacked array
  // element and samples it wrongly through a net assigned from one.
  conn_setup_t [CONNECTIONS-1:0] setup_view;
  conn_start_t [CONNECTIONS-1:0] start_view;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      setup_view[conn] = setup_r[conn];
      start_view[conn] = start_r[conn];
    end
  end

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_conn_checks
    setup_kept_while_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) conn_live[conn] |=> $stable(
        setup_view[conn]
    ) && $stable(
        start_view[conn]
    ));

    no_setup_write_unless_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        setup_write[conn] |-> !conn_live[conn] && !command_waiting[conn]);
  end
`endif

endmodule
