// Random events through the open-order table harness so that its properties run in Verilator.
module prg_oot_formal_tb
  import prg_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned ACCOUNTS = 4;
  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned OPEN_ORDERS = 8;
  localparam int unsigned TOKEN_BITS = 4;
  localparam int unsigned AMOUNT_BITS = 3;
  localparam int unsigned RESET_ODDS = 3000;  // one reset in this many cycles
  localparam int unsigned MIN_HITS = 100;
  // The stream beat counts leave a free slot among a few, and debug reads wait for one.
  localparam int unsigned MAX_BUSY_SLOTS = 3;

  logic                      clk;
  logic                      rst_n;
  logic                      advance;
  event_t                    slot;
  logic                      s7_pass;
  logic        [TOKEN_W-1:0] token;
  logic                      debug_read;
  logic                      debug_set;
  logic                      debug_busy;
  logic                      init_done;
  logic                      order_allowed;
  logic                      s7_order;
  logic                      s7_duplicate;
  logic                      s7_full;
  int unsigned               installs;
  int unsigned               duplicates;
  int unsigned               hits;
  int unsigned               too_early;
  int unsigned               full_sets;
  int unsigned               row_forwards;
  int unsigned               debug_reads;
  int unsigned               busy_slots;

  prg_oot_formal #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS),
      .TOKEN_BITS (TOKEN_BITS),
      .AMOUNT_BITS(AMOUNT_BITS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_advance      (advance),
      .i_event        (slot),
      .i_s7_pass      (s7_pass),
      .i_token        (token),
      .i_debug_read   (debug_read),
      .i_debug_set    (debug_set),
      .o_init_done    (init_done),
      .o_order_allowed(order_allowed),
      .o_s7_order     (s7_order),
      .o_s7_duplicate (s7_duplicate),
      .o_s7_full      (s7_full),
      .o_debug_busy   (debug_busy)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // The verdict is set after the table outputs of the cycle have settled.
  initial begin
    rst_n   = 1'b0;
    advance = 1'b0;
    slot    = '{kind: EVENT_NONE, report_type: REPORT_NONE, default: '0};
    s7_pass = 1'b0;
    token   = TOKEN_W'($urandom_range(2 ** TOKEN_BITS - 1));
    installs = 0;
    duplicates = 0;
    hits = 0;
    too_early = 0;
    full_sets = 0;
    row_forwards = 0;
    debug_reads = 0;
    busy_slots = 0;
    debug_read = 1'b0;
    debug_set = 1'b0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      if (!rst_n) begin
        token = TOKEN_W'($urandom_range(2 ** TOKEN_BITS - 1));
      end
      advance = $urandom_range(4) != 0;

      slot = '{kind: EVENT_NONE, report_type: REPORT_NONE, default: '0};
      slot.token = TOKEN_W'($urandom_range(2 ** TOKEN_BITS - 1));
      if (init_done && order_allowed && $urandom_range(2) != 0) begin
        slot.kind       = EVENT_ORDER;
        slot.sell       = $urandom_range(1) != 0;
        slot.account    = ACCOUNT_FIELD_W'($urandom_range(ACCOUNTS - 1));
        slot.instrument = INSTRUMENT_FIELD_W'($urandom_range(INSTRUMENTS - 1));
        slot.quantity   = QUANTITY_W'($urandom_range(2 ** AMOUNT_BITS - 1, 1));
      end else if (init_done && $urandom_range(3) != 0) begin
        slot.kind        = EVENT_REPORT;
        slot.report_type = report_type_e'($urandom_range(32'(REPORT_REJECT), 32'(REPORT_ACK)));
        slot.quantity    = QUANTITY_W'($urandom_range(2 ** AMOUNT_BITS - 1));
      end
      if (busy_slots == MAX_BUSY_SLOTS) begin
        slot.kind = EVENT_NONE;
      end
      if (advance) begin
        busy_slots = slot.kind == EVENT_NONE ? 0 : busy_slots + 1;
      end

      debug_read = rst_n && init_done && !debug_busy && $urandom_range(7) == 0;
      if (debug_read) begin
        debug_set = $urandom_range(1) != 0;
      end

      #1;
      s7_pass = s7_order && !s7_duplicate && !s7_full && ($urandom_range(4) != 0);
      @(negedge clk);
    end

    $display("prg_oot_formal_tb: %0d cycles, watched token installed %0d times, %0d duplicates,",
             CYCLES, installs, duplicates);
    $display("  %0d report hits, %0d reports inside the install window, %0d full sets", hits,
             too_early, full_sets);
    $display("  %0d forwarded rows of the watched set, %0d debug reads", row_forwards, debug_reads);
    if (installs < MIN_HITS || duplicates < MIN_HITS || hits < MIN_HITS || too_early < MIN_HITS
        || full_sets < MIN_HITS || row_forwards < MIN_HITS || debug_reads < MIN_HITS) begin
      $fatal(1, "a property was exercised too rarely");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && advance) begin
      installs <= installs + 32'(u_harness.install);
      duplicates <= duplicates + 32'(u_harness.watched_order && s7_duplicate);
      hits <= hits + 32'(u_harness.watched_report && u_harness.expect_hit);
      too_early  <= too_early + 32'(u_harness.watched_report && u_harness.live_r
                                    && !u_harness.expect_hit);
      full_sets <= full_sets + 32'(s7_order && s7_full);
      row_forwards <= row_forwards + 32'(u_harness.set_s7 && u_harness.history_watched != '0);
      debug_reads <= debug_reads + 32'(debug_read);
    end
  end

endmodule
