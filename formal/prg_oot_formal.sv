// Formal harness of the open-order table with one watched token and row ownership checks.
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
    output logic                 o_init_done,
    output logic                 o_order_allowed,  // no order in the three slots ahead
    output logic                 o_s7_order,
    output logic                 o_s7_duplicate,
    output logic                 o_s7_full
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
  // Debug reads are tied off because they only read the table.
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
      .i_debug_read      (1'b0),
      .i_debug_set       (SET_W'(0)),
      .o_debug_done      (debug_done),
      .o_debug_row       (debug_row)
  );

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

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    token_r       <= i_token;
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
  end

  // A check in this cycle, not at the next edge, so that every step of the bound is checked.
  always_comb begin
    if (i_rst_n) begin
      if (u_oot.write_r) begin
        written_tags_unique : assert (written_unique);
      end
      if (event_s7.kind != EVENT_NONE) begin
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
`endif

endmodule
