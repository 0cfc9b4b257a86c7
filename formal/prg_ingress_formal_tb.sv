// Random orders and reports through the ingress harness so that its properties run in Verilator.
module prg_ingress_formal_tb
  import prg_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned ACCOUNTS = 4;
  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned ORDER_BEATS = 4;
  localparam int unsigned RESET_ODDS = 5000;  // one reset in this many cycles
  localparam int unsigned MAX_INIT_CYCLES = 20;
  localparam int unsigned MIN_EVENTS = 100;
  localparam int unsigned PHASE_CYCLES = 64;  // stalls come in phases so that the queue fills

  logic                      clk;
  logic                      rst_n;
  logic                      advance;
  logic                      init_done;
  logic                      order_tvalid;
  logic         [DATA_W-1:0] order_tdata;
  logic                      order_tlast;
  logic                      report_tvalid;
  logic         [DATA_W-1:0] report_tdata;
  logic                      report_tlast;
  logic                      pick_order;
  logic                      pick_report;
  order_beat_t               order;
  report_beat_t              report;
  int unsigned               init_wait;
  int unsigned               stall_odds;
  int unsigned               order_index;
  int unsigned               report_index;
  int unsigned               slotted_orders;
  int unsigned               orders_after_reports;
  int unsigned               slotted_reports;
  int unsigned               reports_at_bound;
  int unsigned               full_queues;

  prg_ingress_formal #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_advance      (advance),
      .i_init_done    (init_done),
      .i_order_tvalid (order_tvalid),
      .i_order_tdata  (order_tdata),
      .i_order_tlast  (order_tlast),
      .i_report_tvalid(report_tvalid),
      .i_report_tdata (report_tdata),
      .i_report_tlast (report_tlast),
      .i_pick_order   (pick_order),
      .i_pick_report  (pick_report)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Most records are well formed and well framed. A few carry a bad field or a wrong tlast.
  initial begin
    rst_n                = 1'b0;
    advance              = 1'b0;
    init_done            = 1'b0;
    order_tvalid         = 1'b0;
    order_tdata          = '0;
    order_tlast          = 1'b0;
    report_tvalid        = 1'b0;
    report_tdata         = '0;
    report_tlast         = 1'b0;
    pick_order           = 1'b0;
    pick_report          = 1'b0;
    init_wait            = MAX_INIT_CYCLES;
    stall_odds           = 0;
    order_index          = 0;
    report_index         = 0;
    slotted_orders       = 0;
    orders_after_reports = 0;
    slotted_reports      = 0;
    reports_at_bound     = 0;
    full_queues          = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      if (!rst_n) begin
        init_wait    = $urandom_range(MAX_INIT_CYCLES, 2);
        order_index  = 0;
        report_index = 0;
      end else if (init_wait != 0) begin
        init_wait--;
      end
      init_done = rst_n && (init_wait == 0);
      if (cycle % PHASE_CYCLES == 0) begin
        stall_odds = $urandom_range(2) == 0 ? 0 : $urandom_range(3, 1);
      end
      advance = $urandom_range(stall_odds) == 0;

      order   = order_beat_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(15) != 0) begin
        order.version    = RECORD_VERSION;
        order.length     = ORDER_LENGTH;
        order.side       = $urandom_range(1) != 0 ? SIDE_SELL : SIDE_BUY;
        order.account    = ACCOUNT_FIELD_W'($urandom_range(ACCOUNTS - 1));
        order.instrument = INSTRUMENT_FIELD_W'($urandom_range(INSTRUMENTS - 1));
      end
      order_tvalid = $urandom_range(15) != 0;
      order_tdata = order;
      order_tlast = (order_index == ORDER_BEATS - 1) ?
          ($urandom_range(15) != 0) : ($urandom_range(31) == 0);

      report = report_beat_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(15) != 0) begin
        report.version     = RECORD_VERSION;
        report.length      = REPORT_LENGTH;
        report.report_type = 8'($urandom_range(32'(REPORT_REJECT), 32'(REPORT_ACK)));
      end
      report_tvalid = $urandom_range(7) != 0;
      report_tdata = report;
      report_tlast = (report_index == REPORT_BEATS - 1) ?
          ($urandom_range(15) != 0) : ($urandom_range(31) == 0);

      pick_order = $urandom_range(3) == 0;
      pick_report = $urandom_range(3) == 0;

      #1;
      if (u_harness.order_accept) begin
        order_index = order_tlast ? 0 : order_index + 1;
      end
      if (u_harness.report_accept) begin
        report_index = report_tlast ? 0 : report_index + 1;
      end
      @(negedge clk);
    end

    $display("prg_ingress_formal_tb: %0d cycles, %0d picked orders slotted (%0d after reports),",
             CYCLES, slotted_orders, orders_after_reports);
    $display("  %0d tracked reports slotted (%0d at the bound), %0d cycles with a full queue",
             slotted_reports, reports_at_bound, full_queues);
    if (slotted_orders < MIN_EVENTS || orders_after_reports < MIN_EVENTS
        || slotted_reports < MIN_EVENTS || reports_at_bound < MIN_EVENTS
        || full_queues < MIN_EVENTS) begin
      $fatal(1, "a property was exercised too rarely");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n) begin
      // Counted once, in the ready cycle that ends the pick
      if (u_harness.order_seen && u_harness.order_expected && advance) begin
        slotted_orders <= slotted_orders + 1;
      end
      if (u_harness.order_pick && u_harness.seen_waiting != '0) begin
        orders_after_reports <= orders_after_reports + 1;
      end
      if (u_harness.report_seen) begin
        slotted_reports <= slotted_reports + 1;
      end
      if (u_harness.report_seen && u_harness.report_wait_r == u_harness.REPORT_SLOT_BOUND - 1) begin
        reports_at_bound <= reports_at_bound + 1;
      end
      if (u_harness.waiting_r == 3'(REPORT_QUEUE_DEPTH)) begin
        full_queues <= full_queues + 1;
      end
    end
  end

endmodule
