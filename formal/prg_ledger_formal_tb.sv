// Random events, stalls, debug reads and restores through the ledger harness in Verilator.
module prg_ledger_formal_tb
  import prg_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned ACCOUNTS = 2;
  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned INDEX_W = $clog2(ACCOUNTS) + $clog2(INSTRUMENTS);
  localparam int unsigned AMOUNT_BITS = 3;
  localparam int unsigned RESET_ODDS = 3000;  // one reset in this many cycles
  localparam int unsigned MIN_HITS = 100;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   advance;
  event_t                                 slot;
  report_key_t                            report_key;
  logic                                   s7_pass;
  logic                                   report_hit;
  logic          [        QUANTITY_W-1:0] report_leaves;
  logic                                   debug_read;
  logic          [   ACCOUNT_FIELD_W-1:0] debug_account;
  logic          [INSTRUMENT_FIELD_W-1:0] debug_instrument;
  logic                                   restore;
  ledger_entry_t                          restore_entry;
  logic          [           INDEX_W-1:0] index;
  logic                                   init_done;
  logic                                   restore_allowed;
  logic                                   debug_busy;
  int unsigned                            checks;
  int unsigned                            newest_forwards;
  int unsigned                            history_forwards;
  int unsigned                            held_reads;
  int unsigned                            restores;
  int unsigned                            quiet_left;  // idle slots left, to let restores in

  prg_ledger_formal #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_advance         (advance),
      .i_event           (slot),
      .i_s5_report_key   (report_key),
      .i_s7_pass         (s7_pass),
      .i_s7_report_hit   (report_hit),
      .i_s7_report_leaves(report_leaves),
      .i_debug_read      (debug_read),
      .i_debug_account   (debug_account),
      .i_debug_instrument(debug_instrument),
      .i_restore         (restore),
      .i_restore_entry   (restore_entry),
      .i_index           (index),
      .o_init_done       (init_done),
      .o_restore_allowed (restore_allowed),
      .o_debug_busy      (debug_busy)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  initial begin
    rst_n = 1'b0;
    advance = 1'b0;
    slot = '{kind: EVENT_NONE, report_type: REPORT_NONE, default: '0};
    report_key = '0;
    s7_pass = 1'b0;
    report_hit = 1'b0;
    report_leaves = '0;
    debug_read = 1'b0;
    debug_account = '0;
    debug_instrument = '0;
    restore = 1'b0;
    restore_entry = '0;
    index = INDEX_W'($urandom_range(2 ** INDEX_W - 1));
    checks = 0;
    newest_forwards = 0;
    history_forwards = 0;
    held_reads = 0;
    restores = 0;
    quiet_left = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      if (!rst_n) begin
        index = INDEX_W'($urandom_range(2 ** INDEX_W - 1));
      end
      advance = $urandom_range(3) != 0;

      // Event entering stage 4
      slot = '{kind: EVENT_NONE, report_type: REPORT_NONE, default: '0};
      if (quiet_left != 0) begin
        quiet_left--;
      end else if ($urandom_range(39) == 0) begin
        quiet_left = 8;
      end
      if (init_done && quiet_left == 0 && $urandom_range(3) != 0) begin
        slot.kind = $urandom_range(1) != 0 ? EVENT_ORDER : EVENT_REPORT;
        slot.sell = $urandom_range(1) != 0;
        slot.account = ACCOUNT_FIELD_W'($urandom_range(ACCOUNTS - 1));
        slot.instrument = INSTRUMENT_FIELD_W'($urandom_range(INSTRUMENTS - 1));
        slot.quantity = QUANTITY_W'($urandom_range(2 ** AMOUNT_BITS - 1));
        if (slot.kind == EVENT_REPORT) begin
          slot.report_type = report_type_e'($urandom_range(32'(REPORT_REJECT), 32'(REPORT_ACK)));
        end
      end
      report_key.sell = $urandom_range(1) != 0;
      report_key.account = ACCOUNT_FIELD_W'($urandom_range(ACCOUNTS - 1));
      report_key.instrument = INSTRUMENT_FIELD_W'($urandom_range(INSTRUMENTS - 1));

      // Verdicts at commit
      s7_pass = u_harness.kind_s7 == EVENT_ORDER && $urandom_range(3) != 0;
      report_hit = $urandom_range(3) != 0;
      report_leaves = QUANTITY_W'($urandom_range(2 ** AMOUNT_BITS - 1));

      // Register traffic
      restore = rst_n && restore_allowed && !debug_busy && $urandom_range(1) != 0;
      debug_read = rst_n && !restore && !debug_busy && $urandom_range(7) == 0;
      if (!debug_busy && $urandom_range(1) != 0) begin
        debug_account = ACCOUNT_FIELD_W'($urandom_range(ACCOUNTS - 1));
        debug_instrument = INSTRUMENT_FIELD_W'($urandom_range(INSTRUMENTS - 1));
      end else if (!debug_busy) begin
        {debug_account, debug_instrument} = {
          ACCOUNT_FIELD_W'(index[INDEX_W-1:$clog2(INSTRUMENTS)]),
          INSTRUMENT_FIELD_W'(index[$clog2(INSTRUMENTS)-1:0])
        };
      end
      restore_entry.saturated = $urandom_range(7) == 0;
      restore_entry.position  = LEDGER_W'(signed'($urandom_range(64)) - 32);
      restore_entry.open_buy  = LEDGER_W'($urandom_range(64));
      restore_entry.open_sell = LEDGER_W'($urandom_range(64));
      @(negedge clk);
    end

    $display("prg_ledger_formal_tb: %0d cycles, %0d commit checks of the watched entry,", CYCLES,
             checks);
    $display("  %0d newest forwards, %0d history forwards, %0d held reads, %0d restores",
             newest_forwards, history_forwards, held_reads, restores);
    if (checks < MIN_HITS || newest_forwards < MIN_HITS || history_forwards < MIN_HITS
        || held_reads < MIN_HITS || restores < MIN_HITS) begin
      $fatal(1, "a property was exercised too rarely");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      checks <= checks + 32'(u_harness.watched_s7 && advance);
      newest_forwards <= newest_forwards + 32'(u_harness.watched_s7 && advance
                                               && u_harness.u_ledger.forward_newest_r);
      history_forwards <= history_forwards + 32'(u_harness.watched_s6 && advance
                                                 && u_harness.watched_history);
      held_reads <= held_reads + 32'(u_harness.watched_s6 && advance
                                     && u_harness.u_ledger.hold_valid_r);
      restores <= restores + 32'(u_harness.restore_watched);
    end
  end

endmodule
