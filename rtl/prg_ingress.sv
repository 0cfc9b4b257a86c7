// Order framing, beat-0 checks, report queue and the slot merge into the commit sequence.
module prg_ingress
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS    = 16,
    parameter int unsigned INSTRUMENTS = 1024
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_advance,
    input  logic                     i_init_done,
    // ORDER IN
    input  logic                     i_order_tvalid,
    output logic                     o_order_tready,
    input  logic        [DATA_W-1:0] i_order_tdata,
    input  logic                     i_order_tlast,
    // REPORT IN
    input  logic                     i_report_tvalid,
    output logic                     o_report_tready,
    input  logic        [DATA_W-1:0] i_report_tdata,
    input  logic                     i_report_tlast,
    // ORDER PATH
    output beat_t                    o_beat,
    output logic                     o_s1_lookup,
    output order_beat_t              o_s1_order,
    output logic                     o_s4_first,
    output reason_e                  o_s4_reason,
    // COMMIT SEQUENCE
    output event_t                   o_event_s4,
    output event_t                   o_event_s5,
    output event_t                   o_event_s6,
    output event_t                   o_event_s7,
    output logic                     o_report_malformed
);

  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_BEATS + 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } marks_t;

  // Beat-0 fields carried from stage 1 to the merge
  typedef struct packed {
    reason_e                       reason;
    logic                          sell;
    logic [ACCOUNT_FIELD_W-1:0]    account;
    logic [INSTRUMENT_FIELD_W-1:0] instrument;
    logic [TOKEN_W-1:0]            token;
    logic [QUANTITY_W-1:0]         quantity;
  } head_t;

  typedef struct packed {
    report_type_e          report_type;
    logic [TOKEN_W-1:0]    token;
    logic [QUANTITY_W-1:0] quantity;
  } queued_report_t;

  localparam int unsigned QUEUED_REPORT_W = $bits(queued_report_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(REPORT_QUEUE_DEPTH + 1);

  // ORDER PORT
  order_beat_t port_order;
  logic        order_accept;
  logic        order_open_r;
  marks_t      s0_marks;
  reason_e     s0_reason;

  assign o_order_tready = i_advance && i_init_done && i_rst_n;
  assign order_accept   = i_order_tvalid && o_order_tready;
  assign port_order     = order_beat_t'(i_order_tdata);

  assign s0_marks.valid = order_accept;
  assign s0_marks.first = order_accept && !order_open_r;
  assign s0_marks.last  = order_accept && i_order_tlast;

  assign o_beat.valid   = order_accept;
  assign o_beat.first   = s0_marks.first;
  assign o_beat.last    = i_order_tlast;
  assign o_beat.data    = i_order_tdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_open_r <= 1'b0;
    end else if (order_accept) begin
      order_open_r <= !i_order_tlast;
    end
  end

  // BEAT-0 CHECKS, LOWEST CODE FIRST
  always_comb begin
    if (port_order.version != RECORD_VERSION) begin
      s0_reason = REASON_VERSION;
    end else if (port_order.length != ORDER_LENGTH) begin
      s0_reason = REASON_LENGTH;
    end else if (int'(port_order.account) >= int'(ACCOUNTS)) begin
      s0_reason = REASON_ACCOUNT;
    end else if (int'(port_order.instrument) >= int'(INSTRUMENTS)) begin
      s0_reason = REASON_INSTRUMENT;
    end else if (port_order.side != SIDE_BUY && port_order.side != SIDE_SELL) begin
      s0_reason = REASON_SIDE;
    end else if (port_order.quantity == '0) begin
      s0_reason = REASON_ZERO_QUANTITY;
    end else begin
      s0_reason = REASON_NONE;
    end
  end

  // STAGES 1 TO 3
  marks_t      s1_marks_r;
  marks_t      s2_marks_r;
  marks_t      s3_marks_r;
  order_beat_t s1_order_r;
  reason_e     s1_reason_r;
  head_t       s1_head;
  head_t       s2_head_r;
  head_t       s3_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_marks_r <= '0;
      s2_marks_r <= '0;
      s3_marks_r <= '0;
    end else if (i_advance) begin
      s1_marks_r <= s0_marks;
      s2_marks_r <= s1_marks_r;
      s3_marks_r <= s2_marks_r;
    end
  end

  assign s1_head.reason     = s1_reason_r;
  assign s1_head.sell       = (s1_order_r.side == SIDE_SELL);
  assign s1_head.account    = s1_order_r.account;
  assign s1_head.instrument = s1_order_r.instrument;
  assign s1_head.token      = s1_order_r.token;
  assign s1_head.quantity   = s1_order_r.quantity;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      s1_order_r  <= port_order;
      s1_reason_r <= s0_reason;
      s2_head_r   <= s1_head;
      s3_head_r   <= s2_head_r;
    end
  end

  assign o_s1_order  = s1_order_r;
  assign o_s1_lookup = s1_marks_r.valid && s1_marks_r.first && !s1_marks_r.last;

  // FRAMING VERDICT
  logic    s3_shape_ok;
  logic    framing_ok;
  logic    order_slot;
  reason_e s4_reason_nxt;
  logic    s4_first_r;
  reason_e s4_reason_r;

  assign s3_shape_ok = s3_marks_r.valid && s3_marks_r.first && !s3_marks_r.last
                    && s2_marks_r.valid && !s2_marks_r.last
                    && s1_marks_r.valid && !s1_marks_r.last;

  // Port tvalid and tlast reach the event mux and the queue pop through this AND only.
  assign framing_ok = s3_shape_ok && order_accept && i_order_tlast;
  assign order_slot = framing_ok && (s3_head_r.reason == REASON_NONE);

  always_comb begin
    s4_reason_nxt = REASON_NONE;
    if (s3_marks_r.first) begin
      s4_reason_nxt = framing_ok ? s3_head_r.reason : REASON_FRAMING;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_first_r  <= 1'b0;
      s4_reason_r <= REASON_NONE;
    end else if (i_advance) begin
      s4_first_r  <= s3_marks_r.first;
      s4_reason_r <= s4_reason_nxt;
    end
  end

  assign o_s4_first  = s4_first_r;
  assign o_s4_reason = s4_reason_r;

  // REPORT FRAMING
  // The reserved bits and the fill price are not used by the gate.
  /* verilator lint_off UNUSEDSIGNAL */
  report_beat_t                        port_report;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                report_accept;
  logic           [REPORT_COUNT_W-1:0] report_beats_r;
  logic                                report_header_ok_r;
  queued_report_t                      report_head_r;
  logic                                report_well_formed;
  logic                                report_push;

  assign port_report   = report_beat_t'(i_report_tdata);
  assign report_accept = i_report_tvalid && o_report_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_beats_r     <= '0;
      report_header_ok_r <= 1'b0;
    end else if (report_accept) begin
      if (i_report_tlast) begin
        report_beats_r <= '0;
      end else if (report_beats_r != REPORT_COUNT_W'(REPORT_BEATS)) begin
        report_beats_r <= report_beats_r + 1'b1;
      end
      if (report_beats_r == '0) begin
        report_header_ok_r <= port_report.version == RECORD_VERSION
                           && port_report.length == REPORT_LENGTH
                           && port_report.report_type >= 8'(REPORT_ACK)
                           && port_report.report_type <= 8'(REPORT_REJECT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_accept && report_beats_r == '0) begin
      report_head_r.report_type <= report_type_e'(port_report.report_type[REPORT_TYPE_W-1:0]);
      report_head_r.token       <= port_report.token;
      report_head_r.quantity    <= port_report.fill_quantity;
    end
  end

  // The header was captured from an earlier beat, so a single-beat report never passes.
  assign report_well_formed = report_header_ok_r
                           && report_beats_r == REPORT_COUNT_W'(REPORT_BEATS - 1);
  assign report_push = report_accept && i_report_tlast && report_well_formed;

  assign o_report_malformed = report_accept && i_report_tlast && !report_well_formed;

  // REPORT QUEUE
  queued_report_t                     queue_head;
  logic                               queue_pop;
  logic                               queue_empty;
  logic                               queue_full;
  logic           [QUEUE_COUNT_W-1:0] queue_count;

  assign o_report_tready = i_init_done && !queue_full && i_rst_n;
  assign queue_pop       = i_advance && !order_slot && !queue_empty;

  prg_fifo #(
      .DEPTH(REPORT_QUEUE_DEPTH),
      .WIDTH(QUEUED_REPORT_W)
  ) u_report_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (report_push),
      .i_data (report_head_r),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  // SLOT MERGE
  event_t event_s4_nxt;
  event_t event_r[STAGE_OOT_READ:STAGE_COMMIT];

  always_comb begin
    event_s4_nxt = '{kind: EVENT_NONE, report_type: REPORT_NONE, default: '0};
    if (order_slot) begin
      event_s4_nxt.kind       = EVENT_ORDER;
      event_s4_nxt.sell       = s3_head_r.sell;
      event_s4_nxt.account    = s3_head_r.account;
      event_s4_nxt.instrument = s3_head_r.instrument;
      event_s4_nxt.token      = s3_head_r.token;
      event_s4_nxt.quantity   = s3_head_r.quantity;
    end else if (!queue_empty) begin
      event_s4_nxt.kind        = EVENT_REPORT;
      event_s4_nxt.report_type = queue_head.report_type;
      event_s4_nxt.token       = queue_head.token;
      event_s4_nxt.quantity    = queue_head.quantity;
    end
  end

  // EVENT PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = STAGE_OOT_READ; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage].kind <= EVENT_NONE;
      end
    end else if (i_advance) begin
      event_r[STAGE_OOT_READ] <= event_s4_nxt;
      for (int stage = STAGE_OOT_READ + 1; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage] <= event_r[stage-1];
      end
    end
  end

  assign o_event_s4 = event_r[STAGE_OOT_READ];
  assign o_event_s5 = event_r[STAGE_LEDGER_READ];
  assign o_event_s6 = event_r[STAGE_COMMIT-1];
  assign o_event_s7 = event_r[STAGE_COMMIT];

  // ASSERTIONS
`ifndef SYNTHESIS
  no_order_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !(i_order_tvalid && o_order_tready));

  no_report_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !(i_report_tvalid && o_report_tready));

  order_ready_needs_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_order_tready |-> i_advance);

  report_ready_low_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_full |-> !o_report_tready);

  report_ready_below_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_tready |-> queue_count < QUEUE_COUNT_W'(REPORT_QUEUE_DEPTH));

  queue_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_full |-> !report_push);

  pop_only_on_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> i_advance);

  first_beat_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat.first |-> o_beat.valid);

  orders_four_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event_s4.kind == EVENT_ORDER |->
      o_event_s5.kind != EVENT_ORDER
      && o_event_s6.kind != EVENT_ORDER
      && o_event_s7.kind != EVENT_ORDER);

  event_kinds_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event_s4.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT}
      && o_event_s5.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT}
      && o_event_s6.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT}
      && o_event_s7.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT});

  queued_report_type_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !queue_empty |-> queue_head.report_type inside {[REPORT_ACK : REPORT_REJECT]});
`endif

endmodule
