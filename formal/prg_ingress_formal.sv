// Formal harness of order framing, the report queue and the slot merge against the slot rule.
module prg_ingress_formal
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS    = 4,
    parameter int unsigned INSTRUMENTS = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_advance,
    input logic              i_init_done,
    input logic              i_order_tvalid,
    input logic [DATA_W-1:0] i_order_tdata,
    input logic              i_order_tlast,
    input logic              i_report_tvalid,
    input logic [DATA_W-1:0] i_report_tdata,
    input logic              i_report_tlast,
    input logic              i_pick_order,     // follow the order whose first beat is accepted now
    input logic              i_pick_report     // follow the report accepted now
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(REPORT_QUEUE_DEPTH + 1);
  localparam int unsigned SEEN_W = QUEUE_COUNT_W + 1;  // room to show an overfull queue
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_BEATS + 1);
  localparam int unsigned LAST_BEAT = 3;  // beat that carries tlast in a well-framed order
  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] SLOT_SEEN_AGE = AGE_W'(LAST_BEAT + 1);
  localparam int unsigned BOUND_W = 3;
  localparam logic [BOUND_W-1:0] REPORT_SLOT_BOUND = 3'd4;  // ready cycles after eligibility

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic well_formed;  // beat-0 fields pass every check
  } marks_t;

  typedef struct packed {
    report_type_e          report_type;
    logic [TOKEN_W-1:0]    token;
    logic [QUANTITY_W-1:0] quantity;
  } report_fields_t;

  // Lowest failing beat-0 check of an order
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reason_e beat_reason(input order_beat_t beat);
    if (beat.version != RECORD_VERSION) begin
      return REASON_VERSION;
    end
    if (beat.length != ORDER_LENGTH) begin
      return REASON_LENGTH;
    end
    if (32'(beat.account) >= ACCOUNTS) begin
      return REASON_ACCOUNT;
    end
    if (32'(beat.instrument) >= INSTRUMENTS) begin
      return REASON_INSTRUMENT;
    end
    if (beat.side != SIDE_BUY && beat.side != SIDE_SELL) begin
      return REASON_SIDE;
    end
    if (beat.quantity == '0) begin
      return REASON_ZERO_QUANTITY;
    end
    return REASON_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // DUT
  logic        order_tready;
  logic        report_tready;
  beat_t       beat;
  logic        s1_lookup;
  order_beat_t s1_order;
  logic        s4_first;
  reason_e     s4_reason;
  event_t      event_s4;
  event_t      event_s5;
  event_t      event_s6;
  event_t      event_s7;
  logic        report_malformed;

  prg_ingress #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (i_advance),
      .i_init_done       (i_init_done),
      .i_order_tvalid    (i_order_tvalid),
      .o_order_tready    (order_tready),
      .i_order_tdata     (i_order_tdata),
      .i_order_tlast     (i_order_tlast),
      .i_report_tvalid   (i_report_tvalid),
      .o_report_tready   (report_tready),
      .i_report_tdata    (i_report_tdata),
      .i_report_tlast    (i_report_tlast),
      .o_beat            (beat),
      .o_s1_lookup       (s1_lookup),
      .o_s1_order        (s1_order),
      .o_s4_first        (s4_first),
      .o_s4_reason       (s4_reason),
      .o_event_s4        (event_s4),
      .o_event_s5        (event_s5),
      .o_event_s6        (event_s6),
      .o_event_s7        (event_s7),
      .o_report_malformed(report_malformed)
  );

  // PORT VIEW
  order_beat_t  port_order;
  // The reserved bits and the fill price are not used by the gate.
  /* verilator lint_off UNUSEDSIGNAL */
  report_beat_t port_report;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         order_accept;
  logic         report_accept;

  assign port_order    = order_beat_t'(i_order_tdata);
  assign port_report   = report_beat_t'(i_report_tdata);
  assign order_accept  = i_order_tvalid && order_tready;
  assign report_accept = i_report_tvalid && report_tready;

  // ORDER FRAMING MODEL
  logic   order_open_r;
  marks_t port_marks;
  marks_t marks_r      [1:LAST_BEAT];  // beats of the last three ready cycles, newest first
  logic   order_slot;

  assign port_marks.valid = order_accept;
  assign port_marks.first = order_accept && !order_open_r;
  assign port_marks.last = order_accept && i_order_tlast;
  assign port_marks.well_formed = beat_reason(port_order) == REASON_NONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_open_r <= 1'b0;
      for (int back = 1; back <= LAST_BEAT; back++) begin
        marks_r[back] <= '0;
      end
    end else begin
      if (order_accept) begin
        order_open_r <= !i_order_tlast;
      end
      if (i_advance) begin
        marks_r[1] <= port_marks;
        for (int back = 2; back <= LAST_BEAT; back++) begin
          marks_r[back] <= marks_r[back-1];
        end
      end
    end
  end

  assign order_slot = marks_r[3].valid && marks_r[3].first && !marks_r[3].last
      && marks_r[3].well_formed && marks_r[2].valid && !marks_r[2].last
      && marks_r[1].valid && !marks_r[1].last && port_marks.last;

  // REPORT FRAMING MODEL
  logic           [REPORT_COUNT_W-1:0] report_beats_r;
  logic                                report_header_ok_r;
  report_fields_t                      report_fields_r;
  logic                                report_done;
  logic                                report_well_formed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_beats_r     <= '0;
      report_header_ok_r <= 1'b0;
    end else if (report_accept) begin
      if (i_report_tlast) begin
        report_beats_r <= '0;
      end else if (report_beats_r < REPORT_COUNT_W'(REPORT_BEATS)) begin
        report_beats_r <= report_beats_r + 1'b1;
      end
      if (report_beats_r == '0) begin
        report_header_ok_r <= port_report.version == RECORD_VERSION
            && port_report.length == REPORT_LENGTH
            && port_report.report_type inside {[8'(REPORT_ACK) : 8'(REPORT_REJECT)]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_accept && report_beats_r == '0) begin
      report_fields_r.report_type <= report_type_e'(port_report.report_type[REPORT_TYPE_W-1:0]);
      report_fields_r.token       <= port_report.token;
      report_fields_r.quantity    <= port_report.fill_quantity;
    end
  end

  assign report_done = report_accept && i_report_tlast;
  assign report_well_formed = report_done && report_header_ok_r
      && report_beats_r == REPORT_COUNT_W'(REPORT_BEATS - 1);

  // SLOT RULE MODEL
  // A slot goes to the order whose beat 3 is accepted now, else to the oldest eligible report.
  logic [SEEN_W-1:0] waiting_r;  // eligible reports without a slot
  logic report_slot;
  event_kind_e slot_kind;
  event_kind_e expect_r[STAGE_OOT_READ:STAGE_COMMIT];

  assign report_slot = i_advance && !order_slot && (waiting_r != '0);

  always_comb begin
    if (order_slot) begin
      slot_kind = EVENT_ORDER;
    end else if (waiting_r != '0) begin
      slot_kind = EVENT_REPORT;
    end else begin
      slot_kind = EVENT_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      for (int stage = STAGE_OOT_READ; stage <= STAGE_COMMIT; stage++) begin
        expect_r[stage] <= EVENT_NONE;
      end
    end else begin
      waiting_r <= waiting_r - SEEN_W'(report_slot) + SEEN_W'(report_well_formed);
      if (i_advance) begin
        expect_r[STAGE_OOT_READ] <= slot_kind;
        for (int stage = STAGE_OOT_READ + 1; stage <= STAGE_COMMIT; stage++) begin
          expect_r[stage] <= expect_r[stage-1];
        end
      end
    end
  end

  // SLOTS SEEN AT THE DUT
  // The slot of a ready cycle shows in stage 4 in the next cycle. Waiting reports are counted
  // from the slots the DUT gave, so that the picked order and report depend on nothing else.
  logic              advanced_r;
  logic              seen_report;
  logic [SEEN_W-1:0] seen_waiting_r;
  logic [SEEN_W-1:0] seen_waiting;  // accepted before this cycle, no slot before it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advanced_r     <= 1'b0;
      seen_waiting_r <= '0;
    end else begin
      advanced_r     <= i_advance;
      seen_waiting_r <= seen_waiting + SEEN_W'(report_well_formed);
    end
  end

  assign seen_report  = advanced_r && event_s4.kind == EVENT_REPORT;
  assign seen_waiting = seen_waiting_r - SEEN_W'(seen_report);

  // PICKED ORDER
  // Age counts ready cycles from the first beat. At age four the order's slot is in stage 4.
  logic                     order_picked_r;
  logic        [ AGE_W-1:0] order_age_r;
  logic                     order_framed_r;
  order_beat_t              order_beat_r;
  logic        [SEEN_W-1:0] order_pending_r;  // reports that must take a slot first
  logic                     order_pick;
  logic                     order_beat_due;
  logic                     order_beat_ok;
  logic                     order_seen;
  logic                     order_expected;
  reason_e                  order_reason;
  event_t                   order_event;

  assign order_pick = i_pick_order && port_marks.first && !order_picked_r;
  assign order_beat_due = order_picked_r && i_advance && (order_age_r <= AGE_W'(LAST_BEAT));
  assign order_beat_ok = order_accept && (i_order_tlast == (order_age_r == AGE_W'(LAST_BEAT)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_picked_r  <= 1'b0;
      order_age_r     <= '0;
      order_framed_r  <= 1'b0;
      order_pending_r <= '0;
    end else if (order_pick) begin
      order_picked_r  <= 1'b1;
      order_age_r     <= AGE_W'(1);
      order_framed_r  <= !i_order_tlast;
      order_pending_r <= seen_waiting;
    end else if (order_picked_r) begin
      if (seen_report && order_pending_r != '0) begin
        order_pending_r <= order_pending_r - 1'b1;
      end
      if (order_beat_due) begin
        order_age_r    <= order_age_r + 1'b1;
        order_framed_r <= order_framed_r && order_beat_ok;
      end
      if (i_advance && order_age_r == SLOT_SEEN_AGE) begin
        order_picked_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (order_pick) begin
      order_beat_r <= port_order;
    end
  end

  always_comb begin
    order_seen             = order_picked_r && (order_age_r == SLOT_SEEN_AGE);
    order_reason           = order_framed_r ? beat_reason(order_beat_r) : REASON_FRAMING;
    order_expected         = order_reason == REASON_NONE;

    order_event            = event_s4;
    order_event.kind       = EVENT_ORDER;
    order_event.sell       = order_beat_r.side == SIDE_SELL;
    order_event.account    = order_beat_r.account;
    order_event.instrument = order_beat_r.instrument;
    order_event.token      = order_beat_r.token;
    order_event.quantity   = order_beat_r.quantity;
  end

  // TRACKED REPORT
  // A report is eligible from the cycle after it is accepted. Slots seen in a cycle belong to the
  // ready cycle before it, so the first slot seen after the pick is never the tracked report's.
  logic                         report_picked_r;
  logic                         report_fresh_r;
  report_fields_t               report_tracked_r;
  logic           [ SEEN_W-1:0] report_ahead_r;
  logic           [BOUND_W-1:0] report_wait_r;  // ready cycles since eligible, not its own
  logic                         report_pick;
  logic                         report_seen;
  event_t                       report_event;

  assign report_pick = i_pick_report && report_well_formed && !report_picked_r;
  assign report_seen = report_picked_r && seen_report && (report_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_picked_r <= 1'b0;
      report_fresh_r  <= 1'b0;
      report_ahead_r  <= '0;
      report_wait_r   <= '0;
    end else if (report_pick) begin
      report_picked_r <= 1'b1;
      report_fresh_r  <= 1'b1;
      report_ahead_r  <= seen_waiting;
      report_wait_r   <= '0;
    end else if (report_picked_r) begin
      report_fresh_r <= 1'b0;
      if (report_seen) begin
        report_picked_r <= 1'b0;
      end else if (seen_report) begin
        report_ahead_r <= report_ahead_r - 1'b1;
      end
      if (advanced_r && !report_fresh_r && !report_seen) begin
        report_wait_r <= report_wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_pick) begin
      report_tracked_r <= report_fields_r;
    end
  end

  always_comb begin
    report_event             = event_s4;
    report_event.kind        = EVENT_REPORT;
    report_event.report_type = report_tracked_r.report_type;
    report_event.token       = report_tracked_r.token;
    report_event.quantity    = report_tracked_r.quantity;
  end

  // EVENT SHIFT MODEL
  event_t carried_r[STAGE_LEDGER_READ:STAGE_COMMIT];  // events as they left stage 4

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      carried_r[STAGE_LEDGER_READ] <= event_s4;
      for (int stage = STAGE_LEDGER_READ + 1; stage <= STAGE_COMMIT; stage++) begin
        carried_r[stage] <= carried_r[stage-1];
      end
    end
  end

  // PROPERTIES
  logic readys_match;
  logic kinds_match;
  logic beat_matches;
  logic lookup_matches;
  logic events_carried;

  assign readys_match = order_tready == (i_advance && i_init_done)
      && report_tready == (i_init_done && waiting_r < SEEN_W'(REPORT_QUEUE_DEPTH));
  assign kinds_match = event_s4.kind == expect_r[STAGE_OOT_READ]
      && event_s5.kind == expect_r[STAGE_LEDGER_READ]
      && event_s6.kind == expect_r[STAGE_COMMIT-1]
      && event_s7.kind == expect_r[STAGE_COMMIT];
  assign beat_matches = beat.valid == order_accept && beat.first == port_marks.first
      && (!order_accept || (beat.last == i_order_tlast && beat.data == i_order_tdata));
  assign lookup_matches = s1_lookup == (marks_r[1].valid && marks_r[1].first && !marks_r[1].last);
  assign events_carried = (event_s5.kind == EVENT_NONE || event_s5 == carried_r[STAGE_LEDGER_READ])
      && (event_s6.kind == EVENT_NONE || event_s6 == carried_r[STAGE_COMMIT-1])
      && (event_s7.kind == EVENT_NONE || event_s7 == carried_r[STAGE_COMMIT]);

`ifdef FORMAL
  logic first_cycle_r = 1'b1;
  logic init_done_r;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    init_done_r   <= i_rst_n && i_init_done;
    reset_r       <= !i_rst_n;
  end

  // ENVIRONMENT
  // Initialisation ends some time after reset and stays done.
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && reset_r) begin
      assume (!i_init_done);
    end
    if (i_rst_n && init_done_r) begin
      assume (i_init_done);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_in_reset : assert (!order_tready && !report_tready);
    end else begin
      readys_follow_rule : assert (readys_match);
      malformed_reports_flagged : assert (report_malformed == (report_done && !report_well_formed));
      at_most_three_waiting : assert (waiting_r <= SEEN_W'(REPORT_QUEUE_DEPTH));
      queue_holds_waiting_reports : assert (SEEN_W'(u_ingress.queue_count) == waiting_r);
      slots_follow_rule : assert (kinds_match);
      events_carried_unchanged : assert (events_carried);
      beat_marks_match : assert (beat_matches);
      lookup_on_first_beat : assert (lookup_matches);
      if (event_s4.kind == EVENT_ORDER) begin
        orders_four_slots_apart :
        assert (event_s5.kind != EVENT_ORDER && event_s6.kind != EVENT_ORDER
            && event_s7.kind != EVENT_ORDER);
      end
      if (order_picked_r && order_age_r == AGE_W'(1)) begin
        first_beat_at_stage_1 : assert (s1_order == order_beat_r);
      end
      if (order_seen) begin
        order_slot_when_valid :
        assert ((event_s4.kind == EVENT_ORDER) == order_expected && s4_first
            && s4_reason == order_reason);
      end
      if (order_seen && order_expected) begin
        order_after_earlier_reports : assert (event_s4 == order_event && order_pending_r == '0);
      end
      if (seen_report) begin
        report_slot_has_report : assert (seen_waiting_r != '0);
      end
      at_most_three_seen : assert (seen_waiting <= SEEN_W'(REPORT_QUEUE_DEPTH));
      if (report_fresh_r) begin
        report_not_before_eligible : assert (!report_seen);
      end
      if (report_seen) begin
        report_slot_in_order : assert (event_s4 == report_event);
      end
      if (report_picked_r) begin
        report_slot_in_time : assert (report_wait_r < REPORT_SLOT_BOUND);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_order_behind_reports :
      cover (order_pick && seen_waiting == SEEN_W'(REPORT_QUEUE_DEPTH));
      cover_order_slotted : cover (order_seen && order_expected);
      cover_report_at_bound : cover (report_seen && report_wait_r == REPORT_SLOT_BOUND - 1'b1);
      cover_queue_full : cover (waiting_r == SEEN_W'(REPORT_QUEUE_DEPTH) && !i_advance);
    end
  end
`else
  initialisation_monotonic :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_init_done |=> i_init_done);

  initialisation_after_reset :
  assume property (@(posedge i_clk) !i_rst_n |=> !i_init_done);

  quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !order_tready && !report_tready);

  readys_follow_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) readys_match);

  malformed_reports_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_malformed == (report_done && !report_well_formed));

  at_most_three_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r <= SEEN_W'(REPORT_QUEUE_DEPTH));

  queue_holds_waiting_reports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SEEN_W'(u_ingress.queue_count) == waiting_r);

  slots_follow_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kinds_match);

  events_carried_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events_carried);

  beat_marks_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_matches);

  lookup_on_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_matches);

  first_beat_at_stage_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_picked_r && order_age_r == AGE_W'(1) |-> s1_order == order_beat_r);

  orders_four_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_s4.kind == EVENT_ORDER |->
      event_s5.kind != EVENT_ORDER && event_s6.kind != EVENT_ORDER
      && event_s7.kind != EVENT_ORDER);

  order_slot_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_seen |-> (event_s4.kind == EVENT_ORDER) == order_expected
      && s4_first && s4_reason == order_reason);

  order_after_earlier_reports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_seen && order_expected |-> event_s4 == order_event && order_pending_r == '0);

  report_slot_has_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_report |-> seen_waiting_r != '0);

  at_most_three_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seen_waiting <= SEEN_W'(REPORT_QUEUE_DEPTH));

  report_not_before_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_fresh_r |-> !report_seen);

  report_slot_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_seen |-> event_s4 == report_event);

  report_slot_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_picked_r |-> report_wait_r < REPORT_SLOT_BOUND);
`endif

endmodule
