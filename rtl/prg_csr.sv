// AXI4-Lite register port with table commands, event counters and debug reads.
module prg_csr
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS    = 16,
    parameter  int unsigned INSTRUMENTS = 1024,
    parameter  int unsigned OPEN_ORDERS = 4096,
    localparam int unsigned SETS        = OPEN_ORDERS / OOT_WAYS,
    localparam int unsigned SET_W       = $clog2(SETS),
    localparam int unsigned STROBE_W    = CSR_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,
    // AXI4-LITE
    input logic i_csr_awvalid,
    output logic o_csr_awready,
    input logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input logic i_csr_wvalid,
    output logic o_csr_wready,
    input logic [CSR_DATA_W-1:0] i_csr_wdata,
    input logic [STROBE_W-1:0] i_csr_wstrb,
    output logic o_csr_bvalid,
    input logic i_csr_bready,
    output logic [1:0] o_csr_bresp,
    input logic i_csr_arvalid,
    output logic o_csr_arready,
    input logic [CSR_ADDR_W-1:0] i_csr_araddr,
    output logic o_csr_rvalid,
    input logic i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [1:0] o_csr_rresp,
    // STATUS AND CONTROL
    input logic i_init_done,
    input logic i_commit_busy,
    input logic i_active_bank,
    input logic i_kill,
    output logic o_kill,
    output logic [ACCOUNTS-1:0] o_account_kill,
    output logic [CSR_DATA_W-1:0] o_window_length,
    output logic [BUCKET_W-1:0] o_global_depth,
    output logic [BUCKET_W-1:0] o_global_refill,
    // TABLE WRITES
    output logic o_inst_write,
    output logic [INSTRUMENT_FIELD_W-1:0] o_inst_index,
    output inst_limit_t o_inst_data,
    output logic o_acct_write,
    output logic [ACCOUNT_FIELD_W-1:0] o_acct_index,
    output acct_limit_t o_acct_data,
    output logic o_ref_write,
    output logic [INSTRUMENT_FIELD_W-1:0] o_ref_index,
    output reference_t o_ref_data,
    output logic o_commit,
    // TIME BASE
    input logic [TIME_W-1:0] i_time,
    input logic [WINDOW_W-1:0] i_window,
    // COUNTED EVENTS
    input logic i_out_valid,
    input logic i_out_pass,
    input reason_e i_out_reason,
    input logic i_report_malformed,
    input logic i_report_committed,
    input report_type_e i_report_type,
    input logic i_report_unknown,
    input logic i_report_overfill,
    input logic i_report_mismatch,
    input logic i_saturation_event,
    // LEDGER DEBUG AND RESTORE
    output logic o_ledger_debug_read,
    output logic [ACCOUNT_FIELD_W-1:0] o_ledger_debug_account,
    output logic [INSTRUMENT_FIELD_W-1:0] o_ledger_debug_instrument,
    input logic i_ledger_debug_done,
    input ledger_entry_t i_ledger_debug_entry,
    output logic o_ledger_restore,
    output ledger_entry_t o_ledger_restore_entry,
    input logic i_ledger_restore_ready,
    // OPEN-ORDER DEBUG
    output logic o_oot_debug_read,
    output logic [SET_W-1:0] o_oot_debug_set,
    input logic i_oot_debug_done,
    input oot_way_view_t [OOT_WAYS-1:0] i_oot_debug_row
);

  localparam int unsigned WORD_BYTES_W = $clog2(CSR_DATA_W / 8);
  localparam int unsigned WORD_INDEX_W = CSR_ADDR_W - WORD_BYTES_W;
  localparam int unsigned HIGH_W = LEDGER_W - CSR_DATA_W;  // upper part of a 48-bit value
  localparam int unsigned OOT_WORDS = OOT_WAYS * OOT_WAY_WORDS;

  // COUNTER NUMBERING
  localparam int unsigned REPORT_COUNTERS = REPORT_TYPE_COUNT - 1;
  localparam int unsigned COUNTER_REPORT0 = REASON_COUNT;
  localparam int unsigned COUNTER_UNKNOWN_TOKEN = COUNTER_REPORT0 + REPORT_COUNTERS;
  localparam int unsigned COUNTER_OVERFILL = COUNTER_UNKNOWN_TOKEN + 1;
  localparam int unsigned COUNTER_FILL_MISMATCH = COUNTER_UNKNOWN_TOKEN + 2;
  localparam int unsigned COUNTER_MALFORMED_REPORT = COUNTER_UNKNOWN_TOKEN + 3;
  localparam int unsigned MISC_COUNTERS = 4;
  localparam int unsigned COUNTERS = COUNTER_UNKNOWN_TOKEN + MISC_COUNTERS;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam logic [CSR_ADDR_W-1:0] CSR_REPORTS1 = CSR_REPORTS0 + CSR_ADDR_W'(CSR_DATA_W / 8);

  // REGISTER LAYOUTS
  localparam int unsigned CONTROL_KILL = 0;
  localparam int unsigned REF_FLAG_VALID = 0;
  localparam int unsigned REF_FLAG_HALT = 1;
  localparam int unsigned DEBUG_LEDGER_DONE = 0;
  localparam int unsigned DEBUG_OOT_DONE = 1;
  localparam int unsigned LEDGER_SATURATED = CSR_DATA_W - 1;
  localparam int unsigned CONFIG_FIELD_W = 8;
  localparam int unsigned OOT_RESERVED_W = CSR_DATA_W - 3 - ACCOUNT_FIELD_W - TOKEN_W;

  typedef logic [CSR_DATA_W-1:0] word_t;
  typedef logic [STROBE_W-1:0] strobe_t;
  typedef word_t [INST_DATA_WORDS-1:0] inst_words_t;
  typedef word_t [ACCT_DATA_WORDS-1:0] acct_words_t;
  typedef word_t [LEDGER_DATA_WORDS-1:0] ledger_words_t;
  typedef word_t [OOT_WORDS-1:0] oot_words_t;

  typedef struct packed {
    logic [CONFIG_FIELD_W-1:0] reserved;
    logic [CONFIG_FIELD_W-1:0] open_orders_log2;
    logic [CONFIG_FIELD_W-1:0] instruments_log2;
    logic [CONFIG_FIELD_W-1:0] accounts_log2;
  } config_word_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] refill;
    logic [BUCKET_W-1:0] depth;
  } bucket_rate_t;

  typedef struct packed {
    logic [CSR_DATA_W-ACCOUNT_FIELD_W-INSTRUMENT_FIELD_W-1:0] reserved;
    logic [ACCOUNT_FIELD_W-1:0]                               account;
    logic [INSTRUMENT_FIELD_W-1:0]                            instrument;
  } ledger_key_t;

  typedef struct packed {
    logic                         saturated;
    logic [CSR_DATA_W-HIGH_W-2:0] reserved;
    logic [HIGH_W-1:0]            position_high;
  } ledger_word1_t;

  typedef struct packed {
    logic                       valid;
    logic                       acked;
    logic                       sell;
    logic [OOT_RESERVED_W-1:0]  reserved;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [TOKEN_W-1:0]         token;
  } oot_word0_t;

  // Registers and commands selected by a write address
  typedef struct packed {
    logic control;
    logic account_kill_low;
    logic account_kill_high;
    logic window_length;
    logic global_rate;
    logic inst_data;
    logic acct_data;
    logic ref_price;
    logic ref_flags;
    logic ledger_key;
    logic ledger_data;
    logic oot_set;
    logic commit;
    logic counter_clear;
    logic inst_write;
    logic acct_write;
    logic ref_write;
    logic ledger_read;
    logic ledger_write;
    logic oot_read;
  } write_select_t;

  // ADDRESS BLOCKS
  function automatic logic [CSR_ADDR_W-1:0] word_address(input logic [WORD_INDEX_W-1:0] word);
    return {word, WORD_BYTES_W'(0)};
  endfunction

  function automatic logic [WORD_INDEX_W-1:0] block_word(input logic [CSR_ADDR_W-1:0] address,
                                                         input logic [CSR_ADDR_W-1:0] base);
    return WORD_INDEX_W'((address - base) >> WORD_BYTES_W);
  endfunction

  function automatic logic in_block(input logic [CSR_ADDR_W-1:0] address,
                                    input logic [CSR_ADDR_W-1:0] base, input int unsigned words);
    return 32'(block_word(address, base)) < words;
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

  // RECORD WORDS
  function automatic inst_words_t inst_to_words(input inst_limit_t limit);
    inst_words_t words;
    words[0] = limit.max_quantity;
    words[1] = limit.collar_band;
    words[2] = limit.long_limit[CSR_DATA_W-1:0];
    words[3] = CSR_DATA_W'(limit.long_limit[LEDGER_W-1:CSR_DATA_W]);
    words[4] = limit.short_limit[CSR_DATA_W-1:0];
    words[5] = CSR_DATA_W'(limit.short_limit[LEDGER_W-1:CSR_DATA_W]);
    return words;
  endfunction

  function automatic inst_limit_t words_to_inst(input inst_words_t words);
    inst_limit_t limit;
    limit.max_quantity = words[0];
    limit.collar_band  = words[1];
    limit.long_limit   = {words[3][HIGH_W-1:0], words[2]};
    limit.short_limit  = {words[5][HIGH_W-1:0], words[4]};
    return limit;
  endfunction

  function automatic acct_words_t acct_to_words(input acct_limit_t limit);
    acct_words_t words;
    words[0] = limit.max_notional[CSR_DATA_W-1:0];
    words[1] = limit.max_notional[NOTIONAL_W-1:CSR_DATA_W];
    words[2] = bucket_rate_t'{refill: limit.bucket_refill, depth: limit.bucket_depth};
    return words;
  endfunction

  function automatic acct_limit_t words_to_acct(input acct_words_t words);
    acct_limit_t  limit;
    bucket_rate_t rate;
    rate                = words[2];
    limit.max_notional  = {words[1], words[0]};
    limit.bucket_refill = rate.refill;
    limit.bucket_depth  = rate.depth;
    return limit;
  endfunction

  function automatic ledger_words_t ledger_to_words(input ledger_entry_t entry);
    ledger_words_t words;
    words[0] = entry.position[CSR_DATA_W-1:0];
    words[1] = ledger_word1_t'{
        saturated: entry.saturated,
        reserved: '0,
        position_high: entry.position[LEDGER_W-1:CSR_DATA_W]
    };
    words[2] = entry.open_buy[CSR_DATA_W-1:0];
    words[3] = CSR_DATA_W'(entry.open_buy[LEDGER_W-1:CSR_DATA_W]);
    words[4] = entry.open_sell[CSR_DATA_W-1:0];
    words[5] = CSR_DATA_W'(entry.open_sell[LEDGER_W-1:CSR_DATA_W]);
    return words;
  endfunction

  function automatic ledger_entry_t words_to_ledger(input ledger_words_t words);
    ledger_entry_t entry;
    entry.saturated = words[1][LEDGER_SATURATED];
    entry.position  = {words[1][HIGH_W-1:0], words[0]};
    entry.open_buy  = {words[3][HIGH_W-1:0], words[2]};
    entry.open_sell = {words[5][HIGH_W-1:0], words[4]};
    return entry;
  endfunction

  function automatic oot_words_t oot_to_words(input oot_way_view_t [OOT_WAYS-1:0] row);
    oot_words_t words;
    for (int way = 0; way < OOT_WAYS; way++) begin
      words[way*OOT_WAY_WORDS] = oot_word0_t'{
          valid: row[way].valid,
          acked: row[way].acked,
          sell: row[way].sell,
          reserved: '0,
          account: row[way].account,
          token: row[way].token
      };
      words[way*OOT_WAY_WORDS+1] = CSR_DATA_W'(row[way].instrument);
      words[way*OOT_WAY_WORDS+2] = row[way].leaves;
      words[way*OOT_WAY_WORDS+3] = row[way].filled;
    end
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

  // CONTROL AND STAGING REGISTERS
  logic kill_r;
  logic [ACCOUNTS-1:0] account_kill_r;
  word_t window_length_r;
  bucket_rate_t global_rate_r;
  inst_limit_t inst_data_r;
  acct_limit_t acct_data_r;
  reference_t ref_data_r;
  ledger_key_t ledger_key_r;
  ledger_entry_t ledger_data_r;
  word_t oot_set_r;
  oot_way_view_t [OOT_WAYS-1:0] oot_row_r;
  logic ledger_read_busy_r;
  logic ledger_read_done_r;
  logic oot_read_busy_r;
  logic oot_read_done_r;
  logic saturation_seen_r;
  logic [MAX_ACCOUNTS-1:0] account_kill_view;
  logic ledger_key_in_range;

  assign account_kill_view = MAX_ACCOUNTS'(account_kill_r);
  assign ledger_key_in_range = (32'(ledger_key_r.account) < ACCOUNTS)
      && (32'(ledger_key_r.instrument) < INSTRUMENTS);

  // WRITE DECODE
  write_select_t write_select;
  logic write_mapped;
  logic write_refused;
  logic write_enable;
  logic index_below_instruments;
  logic index_below_accounts;

  assign index_below_instruments = 32'(w_data_r[INSTRUMENT_FIELD_W-1:0]) < INSTRUMENTS;
  assign index_below_accounts = 32'(w_data_r[ACCOUNT_FIELD_W-1:0]) < ACCOUNTS;

  always_comb begin
    write_select  = '0;
    write_mapped  = 1'b1;
    write_refused = 1'b0;
    case (aw_addr_r)
      CSR_CONTROL: write_select.control = 1'b1;
      CSR_ACCOUNT_KILL_LO: write_select.account_kill_low = 1'b1;
      CSR_ACCOUNT_KILL_HI: write_select.account_kill_high = 1'b1;
      CSR_WINDOW_LENGTH: write_select.window_length = 1'b1;
      CSR_GLOBAL_RATE: write_select.global_rate = 1'b1;
      CSR_REF_PRICE: write_select.ref_price = 1'b1;
      CSR_REF_FLAGS: write_select.ref_flags = 1'b1;
      CSR_LEDGER_KEY: write_select.ledger_key = 1'b1;
      CSR_OOT_SET: write_select.oot_set = 1'b1;
      CSR_COUNTER_CLEAR: begin
        write_select.counter_clear = 1'b1;
        write_refused = !w_strobe_full_r;
      end
      CSR_COMMIT: begin
        write_select.commit = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || i_commit_busy;
      end
      CSR_INST_WRITE: begin
        write_select.inst_write = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || i_commit_busy
            || !index_below_instruments;
      end
      CSR_ACCT_WRITE: begin
        write_select.acct_write = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || i_commit_busy || !index_below_accounts;
      end
      CSR_REF_WRITE: begin
        write_select.ref_write = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || !index_below_instruments;
      end
      CSR_LEDGER_READ: begin
        write_select.ledger_read = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || !ledger_key_in_range
            || ledger_read_busy_r;
      end
      CSR_LEDGER_WRITE: begin
        write_select.ledger_write = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || !kill_r || !ledger_key_in_range
            || !i_ledger_restore_ready || ledger_read_busy_r;
      end
      CSR_OOT_READ: begin
        write_select.oot_read = 1'b1;
        write_refused = !w_strobe_full_r || !i_init_done || (oot_set_r >= CSR_DATA_W'(SETS))
            || oot_read_busy_r;
      end
      // Writes to read-only registers are answered and have no effect.
      CSR_ID, CSR_CONFIG, CSR_STATUS, CSR_TIME_LO, CSR_TIME_HI, CSR_WINDOW_LO, CSR_WINDOW_HI,
          CSR_DEBUG_STATUS: begin
      end
      default: begin
        write_select.inst_data = in_block(aw_addr_r, CSR_INST_DATA0, INST_DATA_WORDS);
        write_select.acct_data = in_block(aw_addr_r, CSR_ACCT_DATA0, ACCT_DATA_WORDS);
        write_select.ledger_data = in_block(aw_addr_r, CSR_LEDGER_DATA0, LEDGER_DATA_WORDS);
        write_mapped = write_select.inst_data || write_select.acct_data
            || write_select.ledger_data
            || in_block(aw_addr_r, CSR_OOT_DATA0, OOT_WORDS) ||
            in_block(aw_addr_r, CSR_REJECTED0, REASON_COUNT) ||
            in_block(aw_addr_r, CSR_REPORTS1, REPORT_COUNTERS) ||
            in_block(aw_addr_r, CSR_UNKNOWN_TOKEN, MISC_COUNTERS);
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

  // REGISTER UPDATE
  inst_words_t inst_words_written;
  acct_words_t acct_words_written;
  ledger_words_t ledger_words_written;
  ledger_entry_t ledger_data_loaded;
  word_t window_length_written;
  bucket_rate_t global_rate_written;
  word_t ref_price_written;
  ledger_key_t ledger_key_written;
  word_t oot_set_written;
  // Waived because only the bits of existing accounts are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_ACCOUNTS-1:0] account_kill_written;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    window_length_written = merge_bytes(window_length_r, w_data_r, w_strobe_r);
    global_rate_written = merge_bytes(global_rate_r, w_data_r, w_strobe_r);
    ref_price_written = merge_bytes(ref_data_r.price, w_data_r, w_strobe_r);
    ledger_key_written = merge_bytes(ledger_key_r, w_data_r, w_strobe_r);
    ledger_key_written.reserved = '0;
    oot_set_written = merge_bytes(oot_set_r, w_data_r, w_strobe_r);

    account_kill_written = account_kill_view;
    if (write_select.account_kill_low) begin
      account_kill_written[0+:CSR_DATA_W] =
          merge_bytes(account_kill_view[0+:CSR_DATA_W], w_data_r, w_strobe_r);
    end else begin
      account_kill_written[CSR_DATA_W+:CSR_DATA_W] =
          merge_bytes(account_kill_view[CSR_DATA_W+:CSR_DATA_W], w_data_r, w_strobe_r);
    end

    // Staged records, one word merged at a time
    inst_words_written = inst_to_words(inst_data_r);
    for (int word = 0; word < INST_DATA_WORDS; word++) begin
      if (block_word(aw_addr_r, CSR_INST_DATA0) == WORD_INDEX_W'(word)) begin
        inst_words_written[word] = merge_bytes(inst_words_written[word], w_data_r, w_strobe_r);
      end
    end

    acct_words_written = acct_to_words(acct_data_r);
    for (int word = 0; word < ACCT_DATA_WORDS; word++) begin
      if (block_word(aw_addr_r, CSR_ACCT_DATA0) == WORD_INDEX_W'(word)) begin
        acct_words_written[word] = merge_bytes(acct_words_written[word], w_data_r, w_strobe_r);
      end
    end

    // A debug read that completes in the cycle of a data write loads first,
    // so the written bytes win.
    ledger_data_loaded   = i_ledger_debug_done ? i_ledger_debug_entry : ledger_data_r;
    ledger_words_written = ledger_to_words(ledger_data_loaded);
    for (int word = 0; word < LEDGER_DATA_WORDS; word++) begin
      if (block_word(aw_addr_r, CSR_LEDGER_DATA0) == WORD_INDEX_W'(word)) begin
        ledger_words_written[word] = merge_bytes(ledger_words_written[word], w_data_r, w_strobe_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_r          <= 1'b0;
      account_kill_r  <= '0;
      window_length_r <= WINDOW_LENGTH_RESET;
      global_rate_r   <= '0;
      inst_data_r     <= '0;
      acct_data_r     <= '0;
      ref_data_r      <= '0;
      ledger_key_r    <= '0;
      ledger_data_r   <= '0;
      oot_set_r       <= '0;
    end else begin
      if (write_enable && write_select.ledger_data) begin
        ledger_data_r <= words_to_ledger(ledger_words_written);
      end else begin
        ledger_data_r <= ledger_data_loaded;
      end

      if (write_enable) begin
        if (write_select.control && w_strobe_r[CONTROL_KILL/8]) begin
          kill_r <= w_data_r[CONTROL_KILL];
        end
        if (write_select.account_kill_low || write_select.account_kill_high) begin
          account_kill_r <= account_kill_written[ACCOUNTS-1:0];
        end
        if (write_select.window_length) begin
          window_length_r <= window_length_written;
        end
        if (write_select.global_rate) begin
          global_rate_r <= global_rate_written;
        end
        if (write_select.inst_data) begin
          inst_data_r <= words_to_inst(inst_words_written);
        end
        if (write_select.acct_data) begin
          acct_data_r <= words_to_acct(acct_words_written);
        end
        if (write_select.ref_price) begin
          ref_data_r.price <= ref_price_written;
        end
        if (write_select.ref_flags && w_strobe_r[REF_FLAG_VALID/8]) begin
          ref_data_r.valid <= w_data_r[REF_FLAG_VALID];
        end
        if (write_select.ref_flags && w_strobe_r[REF_FLAG_HALT/8]) begin
          ref_data_r.halt <= w_data_r[REF_FLAG_HALT];
        end
        if (write_select.ledger_key) begin
          ledger_key_r <= ledger_key_written;
        end
        if (write_select.oot_set) begin
          oot_set_r <= oot_set_written;
        end
      end
    end
  end

  assign o_kill          = kill_r;
  assign o_account_kill  = account_kill_r;
  assign o_window_length = window_length_r;
  assign o_global_depth  = global_rate_r.depth;
  assign o_global_refill = global_rate_r.refill;
  assign o_inst_data     = inst_data_r;
  assign o_acct_data     = acct_data_r;
  assign o_ref_data      = ref_data_r;

  // COMMAND PULSES
  logic inst_write_r;
  logic acct_write_r;
  logic ref_write_r;
  logic commit_r;
  logic ledger_read_r;
  logic ledger_restore_r;
  logic oot_read_r;
  logic [INSTRUMENT_FIELD_W-1:0] command_index_r;
  logic [ACCOUNT_FIELD_W-1:0] ledger_command_account_r;
  logic [INSTRUMENT_FIELD_W-1:0] ledger_command_instrument_r;
  logic [SET_W-1:0] oot_command_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_write_r                <= 1'b0;
      acct_write_r                <= 1'b0;
      ref_write_r                 <= 1'b0;
      commit_r                    <= 1'b0;
      ledger_read_r               <= 1'b0;
      ledger_restore_r            <= 1'b0;
      oot_read_r                  <= 1'b0;
      command_index_r             <= '0;
      ledger_command_account_r    <= '0;
      ledger_command_instrument_r <= '0;
      oot_command_set_r           <= '0;
    end else begin
      inst_write_r     <= write_enable && write_select.inst_write;
      acct_write_r     <= write_enable && write_select.acct_write;
      ref_write_r      <= write_enable && write_select.ref_write;
      commit_r         <= write_enable && write_select.commit;
      ledger_read_r    <= write_enable && write_select.ledger_read;
      ledger_restore_r <= write_enable && write_select.ledger_write;
      oot_read_r       <= write_enable && write_select.oot_read;
      if (perform) begin
        command_index_r <= w_data_r[INSTRUMENT_FIELD_W-1:0];
      end

      // The key and the set are held from the command, so software can
      // rewrite LEDGER_KEY or OOT_SET while a debug read is still running.
      if (write_enable && (write_select.ledger_read || write_select.ledger_write)) begin
        ledger_command_account_r    <= ledger_key_r.account;
        ledger_command_instrument_r <= ledger_key_r.instrument;
      end
      if (write_enable && write_select.oot_read) begin
        oot_command_set_r <= oot_set_r[SET_W-1:0];
      end
    end
  end

  assign o_inst_write              = inst_write_r;
  assign o_inst_index              = command_index_r;
  assign o_acct_write              = acct_write_r;
  assign o_acct_index              = command_index_r[ACCOUNT_FIELD_W-1:0];
  assign o_ref_write               = ref_write_r;
  assign o_ref_index               = command_index_r;
  assign o_commit                  = commit_r;
  assign o_ledger_debug_read       = ledger_read_r;
  assign o_ledger_debug_account    = ledger_command_account_r;
  assign o_ledger_debug_instrument = ledger_command_instrument_r;
  assign o_ledger_restore          = ledger_restore_r;
  assign o_ledger_restore_entry    = ledger_data_r;
  assign o_oot_debug_read          = oot_read_r;
  assign o_oot_debug_set           = oot_command_set_r;

  // DEBUG READ STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ledger_read_busy_r <= 1'b0;
      ledger_read_done_r <= 1'b0;
      oot_read_busy_r    <= 1'b0;
      oot_read_done_r    <= 1'b0;
      oot_row_r          <= '0;
      saturation_seen_r  <= 1'b0;
    end else begin
      if (write_enable && write_select.ledger_read) begin
        ledger_read_busy_r <= 1'b1;
        ledger_read_done_r <= 1'b0;
      end else if (i_ledger_debug_done) begin
        ledger_read_busy_r <= 1'b0;
        ledger_read_done_r <= 1'b1;
      end

      if (write_enable && write_select.oot_read) begin
        oot_read_busy_r <= 1'b1;
        oot_read_done_r <= 1'b0;
      end else if (i_oot_debug_done) begin
        oot_read_busy_r <= 1'b0;
        oot_read_done_r <= 1'b1;
        oot_row_r       <= i_oot_debug_row;
      end

      if (i_saturation_event) begin
        saturation_seen_r <= 1'b1;
      end
    end
  end

  // EVENT COUNTERS
  word_t counter_r[COUNTERS];
  logic [COUNTERS-1:0] counter_event;
  logic counter_clear;

  always_comb begin
    counter_event = '0;
    counter_event[REASON_NONE] = i_out_valid && i_out_pass;
    for (int code = int'(REASON_FRAMING); code < REASON_COUNT; code++) begin
      counter_event[code] = i_out_valid && !i_out_pass && (i_out_reason == REASON_W'(code));
    end
    for (int kind = int'(REPORT_ACK); kind < REPORT_TYPE_COUNT; kind++) begin
      counter_event[COUNTER_REPORT0+kind-int'(REPORT_ACK)] = i_report_committed
          && (i_report_type == REPORT_TYPE_W'(kind));
    end
    counter_event[COUNTER_UNKNOWN_TOKEN]    = i_report_unknown;
    counter_event[COUNTER_OVERFILL]         = i_report_overfill;
    counter_event[COUNTER_FILL_MISMATCH]    = i_report_mismatch;
    counter_event[COUNTER_MALFORMED_REPORT] = i_report_malformed;
  end

  assign counter_clear = write_enable && write_select.counter_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counter_r[counter] <= '0;
      end
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (counter_event[counter] && counter_r[counter] != '1) begin
          counter_r[counter] <= counter_r[counter] + 1'b1;
        end
      end
    end
  end

  // READ ADDRESS
  // The address is registered on the AR handshake and decoded in the next cycle, because
  // araddr arrives too late in the cycle for the decode and the read multiplexer.
  logic read_pending_r;
  logic [WORD_INDEX_W-1:0] ar_word_r;
  logic rvalid_r;
  logic read_accept;

  assign o_csr_arready = i_rst_n && !read_pending_r && !rvalid_r;
  assign read_accept   = i_csr_arvalid && o_csr_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_accept) begin
      ar_word_r <= i_csr_araddr[CSR_ADDR_W-1:WORD_BYTES_W];
    end
  end

  // READ DECODE
  config_word_t config_word;
  word_t status_word;
  word_t debug_status_word;
  inst_words_t inst_words;
  acct_words_t acct_words;
  ledger_words_t ledger_words;
  oot_words_t oot_words;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic counter_hit;
  word_t time_high_r;
  logic [WINDOW_W-CSR_DATA_W-1:0] window_high_r;
  logic [CSR_ADDR_W-1:0] read_address;
  word_t read_data;
  logic read_mapped;

  assign config_word = '{
          reserved: '0,
          open_orders_log2: CONFIG_FIELD_W'($clog2(OPEN_ORDERS)),
          instruments_log2: CONFIG_FIELD_W'($clog2(INSTRUMENTS)),
          accounts_log2: CONFIG_FIELD_W'($clog2(ACCOUNTS))
      };

  always_comb begin
    status_word                          = '0;
    status_word[STATUS_INIT_DONE]        = i_init_done;
    status_word[STATUS_COMMIT_BUSY]      = i_commit_busy;
    status_word[STATUS_ACTIVE_BANK]      = i_active_bank;
    status_word[STATUS_KILL_ACTIVE]      = i_kill || kill_r;
    status_word[STATUS_SATURATION_SEEN]  = saturation_seen_r;

    debug_status_word                    = '0;
    debug_status_word[DEBUG_LEDGER_DONE] = ledger_read_done_r;
    debug_status_word[DEBUG_OOT_DONE]    = oot_read_done_r;
  end

  assign read_address = word_address(ar_word_r);
  assign inst_words   = inst_to_words(inst_data_r);
  assign acct_words   = acct_to_words(acct_data_r);
  assign ledger_words = ledger_to_words(ledger_data_r);
  assign oot_words    = oot_to_words(oot_row_r);

  always_comb begin
    counter_hit   = 1'b1;
    counter_index = '0;
    if (in_block(read_address, CSR_REJECTED0, REASON_COUNT)) begin
      counter_index = COUNTER_INDEX_W'(block_word(read_address, CSR_REJECTED0));
    end else if (in_block(read_address, CSR_REPORTS1, REPORT_COUNTERS)) begin
      counter_index = COUNTER_INDEX_W'(COUNTER_REPORT0) +
          COUNTER_INDEX_W'(block_word(read_address, CSR_REPORTS1));
    end else if (in_block(read_address, CSR_UNKNOWN_TOKEN, MISC_COUNTERS)) begin
      counter_index = COUNTER_INDEX_W'(COUNTER_UNKNOWN_TOKEN) +
          COUNTER_INDEX_W'(block_word(read_address, CSR_UNKNOWN_TOKEN));
    end else begin
      counter_hit = 1'b0;
    end
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    case (read_address)
      CSR_ID: read_data = BLOCK_ID;
      CSR_CONFIG: read_data = config_word;
      CSR_STATUS: read_data = status_word;
      CSR_CONTROL: read_data = CSR_DATA_W'(kill_r);
      CSR_ACCOUNT_KILL_LO: read_data = account_kill_view[0+:CSR_DATA_W];
      CSR_ACCOUNT_KILL_HI: read_data = account_kill_view[CSR_DATA_W+:CSR_DATA_W];
      CSR_WINDOW_LENGTH: read_data = window_length_r;
      CSR_GLOBAL_RATE: read_data = global_rate_r;
      CSR_TIME_LO: read_data = i_time[CSR_DATA_W-1:0];
      CSR_TIME_HI: read_data = time_high_r;
      CSR_WINDOW_LO: read_data = i_window[CSR_DATA_W-1:0];
      CSR_WINDOW_HI: read_data = CSR_DATA_W'(window_high_r);
      CSR_REF_PRICE: read_data = ref_data_r.price;
      CSR_REF_FLAGS: begin
        read_data[REF_FLAG_VALID] = ref_data_r.valid;
        read_data[REF_FLAG_HALT]  = ref_data_r.halt;
      end
      CSR_LEDGER_KEY: read_data = ledger_key_r;
      CSR_DEBUG_STATUS: read_data = debug_status_word;
      CSR_OOT_SET: read_data = oot_set_r;
      // Write-only registers read as zero.
      CSR_COMMIT, CSR_COUNTER_CLEAR, CSR_INST_WRITE, CSR_ACCT_WRITE, CSR_REF_WRITE,
          CSR_LEDGER_READ, CSR_LEDGER_WRITE, CSR_OOT_READ: begin
      end
      default: begin
        if (in_block(read_address, CSR_INST_DATA0, INST_DATA_WORDS)) begin
          read_data = inst_words[block_word(read_address, CSR_INST_DATA0)];
        end else if (in_block(read_address, CSR_ACCT_DATA0, ACCT_DATA_WORDS)) begin
          read_data = acct_words[block_word(read_address, CSR_ACCT_DATA0)];
        end else if (in_block(read_address, CSR_LEDGER_DATA0, LEDGER_DATA_WORDS)) begin
          read_data = ledger_words[block_word(read_address, CSR_LEDGER_DATA0)];
        end else if (in_block(read_address, CSR_OOT_DATA0, OOT_WORDS)) begin
          read_data = oot_words[block_word(read_address, CSR_OOT_DATA0)];
        end else if (counter_hit) begin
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
      rvalid_r      <= 1'b0;
      rdata_r       <= '0;
      rresp_r       <= RESP_OKAY;
      time_high_r   <= '0;
      window_high_r <= '0;
    end else begin
      if (read_pending_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_data;
        rresp_r  <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end

      // Reading the low half holds the high half for a later read.
      if (read_pending_r && read_address == CSR_TIME_LO) begin
        time_high_r <= i_time[TIME_W-1:CSR_DATA_W];
      end
      if (read_pending_r && read_address == CSR_WINDOW_LO) begin
        window_high_r <= i_window[WINDOW_W-1:CSR_DATA_W];
      end
    end
  end

  assign o_csr_rvalid = i_rst_n && rvalid_r;
  assign o_csr_rdata  = rdata_r;
  assign o_csr_rresp  = rresp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [6:0] command_pulses;
  logic write_command;

  assign command_pulses = {
    inst_write_r, acct_write_r, ref_write_r, commit_r, ledger_read_r, ledger_restore_r, oot_read_r
  };
  assign write_command = write_select.inst_write || write_select.acct_write
      || write_select.ref_write || write_select.commit || write_select.counter_clear
      || write_select.ledger_read || write_select.ledger_write || write_select.oot_read;

  quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_bvalid
      && !o_csr_arready && !o_csr_rvalid);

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

  awvalid_held_until_awready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_awvalid && !o_csr_awready |=> i_csr_awvalid && $stable(
      i_csr_awaddr
  ));

  wvalid_held_until_wready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_wvalid && !o_csr_wready |=> i_csr_wvalid && $stable(
      i_csr_wdata
  ));

  arvalid_held_until_arready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_csr_arvalid && !o_csr_arready |=> i_csr_arvalid && $stable(
      i_csr_araddr
  ));

  command_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      command_pulses != '0 |=> command_pulses == '0);

  one_command_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(command_pulses));

  command_with_first_okay_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      command_pulses != '0 |-> o_csr_bvalid && o_csr_bresp == RESP_OKAY && !$past(
      bvalid_r
  ));

  partial_strobe_command_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      perform && write_command && w_strobe_r != '1 |=> o_csr_bvalid
      && o_csr_bresp == RESP_SLVERR);

  no_command_after_partial_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command_pulses != '0 |-> $past(
      w_strobe_r
  ) == '1);

  no_clear_on_partial_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counter_clear |-> w_strobe_r == '1);

  for (genvar lane = 0; lane < STROBE_W; lane++) begin : gen_lane_checks
    unstrobed_lane_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        perform && write_select.window_length && !w_strobe_r[lane] |=> $stable(
        window_length_r[lane*8+:8]
    ));
  end

  // Bits [1:0] of an address never change the answer, so an access is answered like the
  // previous access to the same word. Commands are left out because their refusals
  // depend on state.
  logic [WORD_INDEX_W-1:0] write_word_r;
  logic [WORD_INDEX_W-1:0] last_write_word_r;
  logic last_write_plain_r;
  logic [WORD_INDEX_W-1:0] read_word_r;
  logic [WORD_INDEX_W-1:0] last_read_word_r;
  logic last_read_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_word_r       <= '0;
      last_write_word_r  <= '0;
      last_write_plain_r <= 1'b0;
      read_word_r        <= '0;
      last_read_word_r   <= '0;
      last_read_seen_r   <= 1'b0;
    end else begin
      if (aw_accept) begin
        write_word_r <= i_csr_awaddr[CSR_ADDR_W-1:WORD_BYTES_W];
      end
      if (perform) begin
        last_write_word_r  <= write_word_r;
        last_write_plain_r <= !write_command;
      end
      if (read_accept) begin
        read_word_r <= i_csr_araddr[CSR_ADDR_W-1:WORD_BYTES_W];
      end
      if (read_pending_r) begin
        last_read_word_r <= read_word_r;
        last_read_seen_r <= 1'b1;
      end
    end
  end

  write_answered_by_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      perform && !write_command && last_write_plain_r && write_word_r == last_write_word_r
      |=> o_csr_bresp == $past(
      bresp_r
  ));

  read_answered_by_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r && last_read_seen_r && read_word_r == last_read_word_r
      |=> o_csr_rresp == $past(
      rresp_r
  ));

  no_command_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command_pulses != '0 |-> i_init_done);

  oot_set_stable_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      oot_read_busy_r && !oot_read_r |-> $stable(
      oot_command_set_r
  ));

  restore_only_under_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ledger_restore |-> kill_r);

  ledger_done_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ledger_debug_done |-> ledger_read_busy_r);

  oot_done_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oot_debug_done |-> oot_read_busy_r);

  rejected_order_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !i_out_pass |-> i_out_reason != REASON_NONE
      && 32'(i_out_reason) < REASON_COUNT);
`endif

endmodule
