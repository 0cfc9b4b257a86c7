// Formal harness of the open-order table with one watched token and its set.
module prg_oot_formal
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS    = 4,
    parameter  int unsigned INSTRUMENTS = 4,
    parameter  int unsigned OPEN_ORDERS = 8,
    // Tokens and quantities are narrowed so that they collide often and the bound stays short.
    parameter  int unsigned TOKEN_BITS  = 4,
    parameter  int unsigned AMOUNT_BITS = 3,
    localparam int unsigned SETS        = OPEN_ORDERS / OOT_WAYS,
    localparam int unsigned SET_W       = $clog2(SETS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_advance,
    input  event_t               i_event,          // slot entering stage 4
    input  logic                 i_s7_pass,
    input  logic   [TOKEN_W-1:0] i_token,          // watched token, changes only in reset
    input  logic                 i_debug_read,
    input  logic   [  SET_W-1:0] i_debug_set,
    output logic                 o_init_done,
    output logic                 o_order_allowed,  // no order in the three slots ahead
    output logic                 o_s7_order,
    output logic                 o_s7_duplicate,
    output logic                 o_s7_full,
    output logic                 o_debug_busy
);

  localparam int unsigned SLOT_COUNT_W = 3;
  localparam logic [SLOT_COUNT_W-1:0] INSTALL_WINDOW = 3'd4;  // reports this close are unknown
  // A report in stage 5 is two slots from commit, and the table row it read holds every commit
  // from five slots before it.
  localparam logic [SLOT_COUNT_W-1:0] KEY_DISTANCE = 3'd3;

  // COMMIT SEQUENCE
  event_t               event_r  [STAGE_OOT_READ:STAGE_COMMIT];
  event_t               event_s4;
  logic   [TOKEN_W-1:0] token;

  always_comb begin
    event_s4          = i_event;
    event_s4.token    = TOKEN_W'(i_event.token[TOKEN_BITS-1:0]);
    event_s4.quantity = QUANTITY_W'(i_event.quantity[AMOUNT_BITS-1:0]);
    token             = TOKEN_W'(i_token[TOKEN_BITS-1:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = STAGE_OOT_READ; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage].kind <= EVENT_NONE;
      end
    end else if (i_advance) begin
      event_r[STAGE_OOT_READ] <= event_s4;
      for (int stage = STAGE_OOT_READ + 1; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage] <= event_r[stage-1];
      end
    end
  end

  assign o_order_allowed = o_init_done && event_r[STAGE_OOT_READ].kind != EVENT_ORDER
      && event_r[STAGE_LEDGER_READ].kind != EVENT_ORDER
      && event_r[STAGE_COMMIT-1].kind != EVENT_ORDER;
  assign o_s7_order = event_r[STAGE_COMMIT].kind == EVENT_ORDER;

  // DUT
  report_key_t                    s5_report_key;
  logic                           s7_report_hit;
  logic          [QUANTITY_W-1:0] s7_report_leaves;
  logic                           report_committed;
  logic                           report_unknown;
  logic                           report_overfill;
  logic                           report_mismatch;
  // Debug data is not checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           debug_done;
  oot_way_view_t [  OOT_WAYS-1:0] debug_row;
  /* verilator lint_on UNUSEDSIGNAL */

  prg_oot #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS)
  ) u_oot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (i_advance),
      .o_init_done       (o_init_done),
      .i_event_s4        (event_r[STAGE_OOT_READ]),
      .i_event_s5        (event_r[STAGE_LEDGER_READ]),
      .i_event_s6        (event_r[STAGE_COMMIT-1]),
      .i_event_s7        (event_r[STAGE_COMMIT]),
      .i_s7_pass         (i_s7_pass),
      .o_s5_report_key   (s5_report_key),
      .o_s7_duplicate    (o_s7_duplicate),
      .o_s7_full         (o_s7_full),
      .o_s7_report_hit   (s7_report_hit),
      .o_s7_report_leaves(s7_report_leaves),
      .o_report_committed(report_committed),
      .o_report_unknown  (report_unknown),
      .o_report_overfill (report_overfill),
      .o_report_mismatch (report_mismatch),
      .i_debug_read      (i_debug_read),
      .i_debug_set       (i_debug_set),
      .o_debug_done      (debug_done),
      .o_debug_row       (debug_row)
  );

  // WATCHED SET MODEL
  // The set of the watched token is watched too. Its last committed row is on the write port in
  // the cycle after the commit, and in the shadow copy from then on.
  localparam int unsigned TAG_W = TOKEN_W - SET_W;
  localparam int unsigned ACCOUNT_W = $clog2(ACCOUNTS);
  localparam int unsigned INSTRUMENT_W = $clog2(INSTRUMENTS);
  localparam int unsigned HISTORY = OOT_FORWARD_DEPTH;

  typedef struct packed {
    logic                    valid;
    logic                    acked;
    logic                    sell;
    logic [TAG_W-1:0]        tag;
    logic [ACCOUNT_W-1:0]    account;
    logic [INSTRUMENT_W-1:0] instrument;
    logic [QUANTITY_W-1:0]   leaves;
    logic [QUANTITY_W-1:0]   filled;
  } way_t;

  typedef way_t [OOT_WAYS-1:0] row_t;

  function automatic logic unique_tags(input row_t row);
    for (int first = 0; first < OOT_WAYS; first++) begin
      for (int second = first + 1; second < OOT_WAYS; second++) begin
        if (row[first].valid && row[second].valid && row[first].tag == row[second].tag) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic [  SET_W-1:0] set;
  logic               set_s5;
  logic               set_s6;
  logic               set_s7;
  logic               row_commits;
  logic               row_pending_r;
  logic               write_watched;
  logic               debug_busy_r;
  row_t               shadow_r;
  row_t               last_row;
  logic [HISTORY-1:0] history_watched;
  logic [HISTORY-1:0] history_matches;
  logic               history_current;
  logic               swept;

  assign set = token[SET_W-1:0];
  assign set_s5 = event_r[STAGE_LEDGER_READ].kind != EVENT_NONE
      && event_r[STAGE_LEDGER_READ].token[SET_W-1:0] == set;
  assign set_s6 = event_r[STAGE_COMMIT-1].kind != EVENT_NONE
      && event_r[STAGE_COMMIT-1].token[SET_W-1:0] == set;
  assign set_s7 = event_r[STAGE_COMMIT].kind != EVENT_NONE
      && event_r[STAGE_COMMIT].token[SET_W-1:0] == set;
  assign row_commits = (o_s7_order && i_s7_pass) || s7_report_hit;
  assign write_watched = u_oot.u_table.i_write && u_oot.u_table.i_write_address == set;
  assign o_debug_busy = debug_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_pending_r <= 1'b0;
      debug_busy_r  <= 1'b0;
    end else begin
      row_pending_r <= i_advance && set_s7 && row_commits;
      if (i_debug_read) begin
        debug_busy_r <= 1'b1;
      end else if (debug_done) begin
        debug_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_init_done) begin
      shadow_r <= '0;
    end else if (row_pending_r) begin
      shadow_r <= u_oot.u_table.i_wdata;
    end
  end

  assign last_row = row_pending_r ? row_t'(u_oot.u_table.i_wdata) : shadow_r;

  // Newest history entry of the watched set, and the entries the commit stage should select
  always_comb begin
    history_current = 1'b1;
    for (int entry = HISTORY - 1; entry >= 0; entry--) begin
      history_watched[entry] = u_oot.hist_valid_r[entry] && u_oot.hist_set_r[entry] == set;
      history_matches[entry] = u_oot.hist_valid_r[entry]
          && u_oot.hist_set_r[entry] == event_r[STAGE_COMMIT].token[SET_W-1:0];
      if (history_watched[entry]) begin
        history_current = row_t'(u_oot.hist_row_r[entry]) == last_row;
      end
    end
  end

  assign swept = !o_init_done && u_oot.init_set_r > set;

  // Stage state that the induction needs stated
  logic pipeline_quiet;
  logic memory_current;
  logic read_current;
  logic hold_current;

  assign pipeline_quiet = u_oot.hist_valid_r == '0 && !u_oot.write_r
      && event_r[STAGE_OOT_READ].kind == EVENT_NONE
      && event_r[STAGE_LEDGER_READ].kind == EVENT_NONE
      && event_r[STAGE_COMMIT-1].kind == EVENT_NONE && event_r[STAGE_COMMIT].kind == EVENT_NONE;
  assign memory_current = row_t'(u_oot.u_table.g_flops.memory[set]) == shadow_r;
  assign read_current = u_oot.u_table.g_flops.read_r && !u_oot.u_table.g_flops.collision_r
      && u_oot.u_table.g_flops.rdata_r == u_oot.u_table.g_flops.memory[set];
  assign hold_current = u_oot.hold_row_r == u_oot.u_table.g_flops.memory[set];

  // ROW OWNERSHIP
  // No two valid ways of a written row, or of the row a commit works on, may share a tag.
  logic written_unique;
  logic forward_unique;

  always_comb begin
    written_unique = 1'b1;
    forward_unique = 1'b1;
    for (int first = 0; first < OOT_WAYS; first++) begin
      for (int second = first + 1; second < OOT_WAYS; second++) begin
        if (u_oot.hist_row_r[0][first].valid && u_oot.hist_row_r[0][second].valid
            && u_oot.hist_row_r[0][first].tag == u_oot.hist_row_r[0][second].tag) begin
          written_unique = 1'b0;
        end
        if (u_oot.forward_row[first].valid && u_oot.forward_row[second].valid
            && u_oot.forward_row[first].tag == u_oot.forward_row[second].tag) begin
          forward_unique = 1'b0;
        end
      end
    end
  end

  // WATCHED TOKEN MODEL
  // Slot distance counts commits since the token was installed, saturating past the window.
  event_t                         event_s7;
  logic                           watched_s7;
  logic                           live_r;
  logic        [  QUANTITY_W-1:0] leaves_r;
  logic        [SLOT_COUNT_W-1:0] since_install_r;
  logic                           expect_hit;
  logic                           closes;
  logic                           install;
  report_key_t                    key_r;  // ledger key of the watched order
  logic                           watched_s5;
  logic                           expect_key;

  assign event_s7 = event_r[STAGE_COMMIT];
  assign watched_s7 = event_s7.kind != EVENT_NONE && event_s7.token == token;
  assign expect_hit = live_r && since_install_r > INSTALL_WINDOW;
  assign install = watched_s7 && o_s7_order && i_s7_pass;
  assign watched_s5 = event_r[STAGE_LEDGER_READ].kind == EVENT_REPORT
      && event_r[STAGE_LEDGER_READ].token == token;
  assign expect_key = watched_s5 && live_r && since_install_r >= KEY_DISTANCE;

  always_comb begin
    closes = 1'b0;
    case (event_s7.report_type)
      REPORT_PARTIAL: closes = event_s7.quantity >= leaves_r;
      REPORT_FILL, REPORT_CANCEL, REPORT_REJECT: closes = 1'b1;
      default: closes = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r          <= 1'b0;
      leaves_r        <= '0;
      since_install_r <= '0;
    end else if (i_advance) begin
      if (since_install_r <= INSTALL_WINDOW) begin
        since_install_r <= since_install_r + 1'b1;
      end
      if (install) begin
        live_r          <= 1'b1;
        leaves_r        <= event_s7.quantity;
        since_install_r <= SLOT_COUNT_W'(1);
      end else if (watched_s7 && !o_s7_order && expect_hit) begin
        if (closes) begin
          live_r <= 1'b0;
        end else if (event_s7.report_type == REPORT_PARTIAL) begin
          leaves_r <= leaves_r - event_s7.quantity;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && install) begin
      key_r.sell       <= event_s7.sell;
      key_r.account    <= event_s7.account;
      key_r.instrument <= event_s7.instrument;
    end
  end

  // Slots in flight keep the form that the environment gives them.
  logic       events_well_formed;
  logic [2:0] orders_in_flight;

  always_comb begin
    events_well_formed = 1'b1;
    orders_in_flight   = '0;
    for (int stage = STAGE_OOT_READ; stage <= STAGE_COMMIT; stage++) begin
      if (!(event_r[stage].kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT})) begin
        events_well_formed = 1'b0;
      end
      if (event_r[stage].kind != EVENT_NONE
          && (event_r[stage].token != TOKEN_W'(event_r[stage].token[TOKEN_BITS-1:0])
          || event_r[stage].quantity != QUANTITY_W'(event_r[stage].quantity[AMOUNT_BITS-1:0]))) begin
        events_well_formed = 1'b0;
      end
      if (event_r[stage].kind == EVENT_ORDER) begin
        orders_in_flight = orders_in_flight + 1'b1;
        if (32'(event_r[stage].account) >= ACCOUNTS || 32'(event_r[stage].instrument) >= INSTRUMENTS
            || event_r[stage].quantity == '0) begin
          events_well_formed = 1'b0;
        end
      end
      if (event_r[stage].kind == EVENT_REPORT
          && !(event_r[stage].report_type inside {[REPORT_ACK : REPORT_REJECT]})) begin
        events_well_formed = 1'b0;
      end
    end
  end

  // WATCHED TOKEN IN THE TABLE
  // The model state of the watched token matches its way in the last committed row of its set,
  // and the install marks in the history match the slot distance.
  logic        [     TAG_W-1:0] tag;
  logic        [  OOT_WAYS-1:0] token_way;
  logic        [QUANTITY_W-1:0] token_leaves;
  report_key_t                  token_key;
  logic                         marked_in_window;
  logic                         marked_at_install;
  logic                         history_keeps_token;
  logic                         marks_single;
  logic                         marks_follow_install;
  logic                         history_unique;
  logic                         table_has_token;
  logic                         read_has_token;
  logic                         hold_has_token;

  function automatic logic [OOT_WAYS-1:0] ways_of(input row_t row, input logic [TAG_W-1:0] row_tag);
    for (int way = 0; way < OOT_WAYS; way++) begin
      ways_of[way] = row[way].valid && row[way].tag == row_tag;
    end
  endfunction

  function automatic logic has_owner(input row_t row, input logic [TAG_W-1:0] row_tag,
                                     input report_key_t key);
    has_owner = 1'b0;
    for (int way = 0; way < OOT_WAYS; way++) begin
      if (row[way].valid && row[way].tag == row_tag && row[way].sell == key.sell
          && ACCOUNT_FIELD_W'(row[way].account) == key.account
          && INSTRUMENT_FIELD_W'(row[way].instrument) == key.instrument) begin
        has_owner = 1'b1;
      end
    end
  endfunction

  assign tag = token[TOKEN_W-1:SET_W];

  always_comb begin
    token_leaves = '0;
    token_key    = '0;
    for (int way = 0; way < OOT_WAYS; way++) begin
      token_way[way] = last_row[way].valid && last_row[way].tag == tag;
      if (token_way[way]) begin
        token_leaves = token_leaves | last_row[way].leaves;
        token_key.sell = token_key.sell | last_row[way].sell;
        token_key.account = token_key.account | ACCOUNT_FIELD_W'(last_row[way].account);
        token_key.instrument = token_key.instrument | INSTRUMENT_FIELD_W'(last_row[way].instrument);
      end
    end
  end

  // Rows committed since the install still hold the token in the same way, and each install mark
  // is one way of a row that was installed in that slot.
  always_comb begin
    history_keeps_token  = 1'b1;
    marks_single         = 1'b1;
    marks_follow_install = 1'b1;
    history_unique       = 1'b1;
    for (int entry = 0; entry < HISTORY; entry++) begin
      if (history_watched[entry]) begin
        if ((u_oot.hist_installed_r[entry] & (u_oot.hist_installed_r[entry] - 1'b1)) != '0) begin
          marks_single = 1'b0;
        end
        if (!unique_tags(u_oot.hist_row_r[entry])) begin
          history_unique = 1'b0;
        end
        if (entry + 1 <= 32'(since_install_r) && (ways_of(
                u_oot.hist_row_r[entry], tag
            ) != token_way || !has_owner(
                u_oot.hist_row_r[entry], tag, key_r
            ))) begin
          history_keeps_token = 1'b0;
        end
        if ((u_oot.hist_installed_r[entry] & ways_of(
                u_oot.hist_row_r[entry], tag
            )) != '0 && 32'(since_install_r) > entry + 1) begin
          marks_follow_install = 1'b0;
        end
      end
    end
  end

  assign table_has_token = has_owner(u_oot.u_table.g_flops.memory[set], tag, key_r);
  assign read_has_token = has_owner(
      u_oot.u_table.g_flops.rdata_r, tag, key_r
  ) && unique_tags(
      u_oot.u_table.g_flops.rdata_r
  );
  assign hold_has_token = has_owner(u_oot.hold_row_r, tag, key_r) && unique_tags(u_oot.hold_row_r);

  always_comb begin
    marked_in_window  = 1'b0;
    marked_at_install = 1'b0;
    for (int entry = 0; entry < HISTORY; entry++) begin
      if (history_watched[entry] && (u_oot.hist_installed_r[entry] & token_way) != '0) begin
        marked_in_window = 1'b1;
        if (32'(since_install_r) == entry + 1) begin
          marked_at_install = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  logic watched_order;
  logic watched_report;
  logic outcome_ok;

  assign outcome_ok = report_committed == i_advance
      && report_unknown == (i_advance && !expect_hit)
      && report_overfill == (i_advance && expect_hit && event_s7.report_type == REPORT_PARTIAL
                             && event_s7.quantity > leaves_r)
      && report_mismatch == (i_advance && expect_hit && event_s7.report_type == REPORT_FILL
                             && event_s7.quantity != leaves_r);

  assign watched_order = watched_s7 && o_s7_order;
  assign watched_report = watched_s7 && !o_s7_order;

`ifdef FORMAL
  logic               first_cycle_r = 1'b1;
  logic [TOKEN_W-1:0] token_r;
  logic [  SET_W-1:0] debug_set_r;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    token_r       <= i_token;
    debug_set_r   <= i_debug_set;
  end

  // ENVIRONMENT
  // Ingress keeps orders four slots apart and sends only in-range, well-formed events after
  // initialisation. The checks pass only an order that is neither a duplicate nor full.
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && !first_cycle_r) begin
      assume (i_token == token_r);
    end
    assume (i_event.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT});
    if (!o_init_done) begin
      assume (i_event.kind == EVENT_NONE);
    end
    if (i_event.kind == EVENT_ORDER) begin
      assume (o_order_allowed);
      assume (32'(i_event.account) < ACCOUNTS && 32'(i_event.instrument) < INSTRUMENTS);
      assume (event_s4.quantity != '0);
    end
    if (i_event.kind == EVENT_REPORT) begin
      assume (i_event.report_type inside {[REPORT_ACK : REPORT_REJECT]});
    end
    if (i_s7_pass) begin
      assume (o_s7_order && !o_s7_duplicate && !o_s7_full);
    end
    if (i_debug_read) begin
      assume (o_init_done && !debug_busy_r);
    end
    if (debug_busy_r) begin
      assume (i_debug_set == debug_set_r);
    end
  end

  // A check in this cycle, not at the next edge, so that every step of the bound is checked.
  always_comb begin
    if (i_rst_n) begin
      // The proof watches one arbitrary set, while Verilator checks every set.
      if (u_oot.write_r && u_oot.hist_set_r[0] == set) begin
        written_tags_unique : assert (written_unique);
      end
      if (set_s7) begin
        forwarded_tags_unique : assert (forward_unique);
      end
      if (watched_order) begin
        live_token_is_duplicate : assert (o_s7_duplicate == live_r);
      end
      if (watched_report) begin
        report_matches_live_token : assert (s7_report_hit == expect_hit);
      end
      if (watched_report && expect_hit) begin
        report_sees_leaves : assert (s7_report_leaves == leaves_r);
      end
      if (watched_report) begin
        report_outcome_counted : assert (outcome_ok);
      end
      if (expect_key) begin
        report_key_of_owner : assert (s5_report_key == key_r);
      end
    end
  end

  // Rows of the watched set
  always_comb begin
    if (i_rst_n && o_init_done) begin
      if (set_s7) begin
        row_at_commit_is_last_committed : assert (row_t'(u_oot.forward_row) == last_row);
      end
      if (row_pending_r) begin
        row_written_to_set : assert (write_watched);
      end
      if (write_watched) begin
        set_written_only_by_owner : assert (row_pending_r);
      end
    end
  end

  // Strengthening invariants, checked as properties of their own
  always_comb begin
    if (i_rst_n) begin
      if (!o_init_done) begin
        quiet_before_init : assert (pipeline_quiet && !row_pending_r);
      end
      if (swept) begin
        sweep_clears_set : assert (memory_current && shadow_r == '0);
      end
      history_matches_selected : assert (u_oot.match_r == history_matches);
    end
    if (i_rst_n && o_init_done) begin
      set_table_holds_shadow : assert (memory_current);
      shadow_tags_unique : assert (unique_tags(shadow_r));
      if (row_pending_r) begin
        pending_row_is_newest : assert (history_watched[0]);
      end
      if (history_watched != '0) begin
        history_holds_last_row : assert (history_current);
      end
      if (event_r[STAGE_LEDGER_READ].kind != EVENT_NONE) begin
        row_read_present : assert (u_oot.pipe_read_r != u_oot.hold_valid_r);
      end
      if (set_s5 && u_oot.collision_r) begin
        collision_in_history : assert (history_watched[1]);
      end
      if (set_s5 && history_watched[1:0] == '0 && u_oot.pipe_read_r) begin
        row_read_current : assert (read_current);
      end
      if (set_s5 && history_watched[1:0] == '0 && u_oot.hold_valid_r) begin
        held_row_current : assert (hold_current);
      end
      if (set_s6 && history_watched[2:0] == '0) begin
        stage6_row_current : assert (row_t'(u_oot.s6_row_r) == last_row);
      end
      if (set_s7 && history_watched == '0) begin
        stage7_row_current : assert (row_t'(u_oot.s7_row_r) == last_row);
      end
    end
    if (i_rst_n) begin
      slots_well_formed : assert (events_well_formed && orders_in_flight <= 3'd1);
    end
    if (i_rst_n && o_init_done) begin
      token_live_in_row : assert (live_r == (token_way != '0));
      if (live_r) begin
        token_fields_in_row : assert (token_leaves == leaves_r && token_key == key_r);
        token_install_counted : assert (since_install_r != '0);
      end
      if (live_r && since_install_r > INSTALL_WINDOW) begin
        token_unmarked_after_window : assert (!marked_in_window);
      end
      if (live_r && since_install_r <= INSTALL_WINDOW) begin
        token_marked_at_install : assert (marked_at_install);
      end
      install_marks_single : assert (marks_single);
      history_rows_unique : assert (history_unique);
      if (live_r) begin
        history_keeps_token_way : assert (history_keeps_token);
        install_marks_follow_install : assert (marks_follow_install);
      end
      if (live_r && since_install_r >= 3'd2) begin
        table_keeps_token : assert (table_has_token);
      end
      if (set_s5 && live_r && since_install_r >= KEY_DISTANCE && !u_oot.collision_r
          && u_oot.pipe_read_r) begin
        read_row_keeps_token : assert (read_has_token);
      end
      if (set_s5 && live_r && since_install_r >= KEY_DISTANCE && !u_oot.collision_r
          && u_oot.hold_valid_r) begin
        held_row_keeps_token : assert (hold_has_token);
      end
    end
  end

  // REACHED STATES
  always_comb begin
    if (i_rst_n) begin
      cover_install : cover (i_advance && install);
      cover_duplicate : cover (watched_order && live_r);
      cover_report_too_early : cover (watched_report && live_r && !expect_hit);
      cover_report_closes : cover (i_advance && watched_report && expect_hit && closes);
      cover_key : cover (expect_key);
      cover_read_collision :
      cover (u_oot.collision_r && event_r[STAGE_LEDGER_READ].kind != EVENT_NONE);
      cover_held_row : cover (u_oot.hold_valid_r && event_r[STAGE_LEDGER_READ].kind != EVENT_NONE);
      cover_row_forwarded : cover (set_s7 && history_watched != '0 && i_advance);
      cover_debug_in_traffic : cover (debug_done && set_s7);
    end
  end
`else
  watched_token_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_token));

  known_event_kinds :
  assume property (@(posedge i_clk) i_event.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT});

  no_events_before_init :
  assume property (@(posedge i_clk) !o_init_done |-> i_event.kind == EVENT_NONE);

  orders_in_range :
  assume property (@(posedge i_clk)
      i_event.kind == EVENT_ORDER |-> o_order_allowed
      && 32'(i_event.account) < ACCOUNTS && 32'(i_event.instrument) < INSTRUMENTS
      && event_s4.quantity != '0);

  reports_typed :
  assume property (@(posedge i_clk)
      i_event.kind == EVENT_REPORT |-> i_event.report_type inside {[REPORT_ACK : REPORT_REJECT]});

  pass_only_free_order :
  assume property (@(posedge i_clk) i_s7_pass |-> o_s7_order && !o_s7_duplicate && !o_s7_full);

  debug_one_at_a_time :
  assume property (@(posedge i_clk) i_debug_read |-> o_init_done && !debug_busy_r);

  debug_set_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) debug_busy_r |-> $stable(i_debug_set));

  written_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_oot.write_r |-> written_unique);

  forwarded_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_s7.kind != EVENT_NONE |-> forward_unique);

  live_token_is_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_order |-> o_s7_duplicate == live_r);

  report_matches_live_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_report |-> s7_report_hit == expect_hit);

  report_sees_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_report && expect_hit |-> s7_report_leaves == leaves_r);

  report_outcome_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watched_report |-> outcome_ok);

  report_key_of_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_key |-> s5_report_key == key_r);

  row_at_commit_is_last_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s7 |-> row_t'(u_oot.forward_row) == last_row);

  row_written_to_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      row_pending_r |-> write_watched);

  set_written_only_by_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      write_watched |-> row_pending_r);

  quiet_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> pipeline_quiet && !row_pending_r);

  sweep_clears_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swept |-> memory_current && shadow_r == '0);

  history_matches_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_oot.match_r == history_matches);

  set_table_holds_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) memory_current);

  shadow_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) unique_tags(shadow_r));

  pending_row_is_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      row_pending_r |-> history_watched[0]);

  history_holds_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      history_watched != '0 |-> history_current);

  row_read_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      event_r[STAGE_LEDGER_READ].kind != EVENT_NONE |-> u_oot.pipe_read_r != u_oot.hold_valid_r);

  collision_in_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s5 && u_oot.collision_r |-> history_watched[1]);

  row_read_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s5 && history_watched[1:0] == '0 && u_oot.pipe_read_r |-> read_current);

  held_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s5 && history_watched[1:0] == '0 && u_oot.hold_valid_r |-> hold_current);

  stage6_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s6 && history_watched[2:0] == '0 |-> row_t'(u_oot.s6_row_r) == last_row);

  stage7_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s7 && history_watched == '0 |-> row_t'(u_oot.s7_row_r) == last_row);

  slots_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      events_well_formed && orders_in_flight <= 3'd1);

  token_live_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r == (token_way != '0));

  token_fields_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r |-> token_leaves == leaves_r && token_key == key_r);

  token_install_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r |-> since_install_r != '0);

  token_unmarked_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r && since_install_r > INSTALL_WINDOW |-> !marked_in_window);

  token_marked_at_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r && since_install_r <= INSTALL_WINDOW |-> marked_at_install);

  install_marks_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) marks_single);

  history_rows_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) history_unique);

  history_keeps_token_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r |-> history_keeps_token);

  install_marks_follow_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r |-> marks_follow_install);

  table_keeps_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      live_r && since_install_r >= 3'd2 |-> table_has_token);

  read_row_keeps_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s5 && live_r && since_install_r >= KEY_DISTANCE && !u_oot.collision_r
      && u_oot.pipe_read_r |-> read_has_token);

  held_row_keeps_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      set_s5 && live_r && since_install_r >= KEY_DISTANCE && !u_oot.collision_r
      && u_oot.hold_valid_r |-> hold_has_token);
`endif

endmodule
