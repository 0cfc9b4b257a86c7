// Formal harness of ledger forwarding with one watched entry and its last committed value.
module prg_ledger_formal
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS     = 2,
    parameter  int unsigned INSTRUMENTS  = 4,
    localparam int unsigned ACCOUNT_W    = $clog2(ACCOUNTS),
    localparam int unsigned INSTRUMENT_W = $clog2(INSTRUMENTS),
    localparam int unsigned INDEX_W      = ACCOUNT_W + INSTRUMENT_W
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_advance,
    input  event_t                                 i_event,             // slot entering stage 4
    input  report_key_t                            i_s5_report_key,
    input  logic                                   i_s7_pass,
    input  logic                                   i_s7_report_hit,
    input  logic          [        QUANTITY_W-1:0] i_s7_report_leaves,
    input  logic                                   i_debug_read,
    input  logic          [   ACCOUNT_FIELD_W-1:0] i_debug_account,
    input  logic          [INSTRUMENT_FIELD_W-1:0] i_debug_instrument,
    input  logic                                   i_restore,
    input  ledger_entry_t                          i_restore_entry,
    input  logic          [           INDEX_W-1:0] i_index,             // watched entry
    output logic                                   o_init_done,
    output logic                                   o_restore_allowed,   // restore ready last cycle
    output logic                                   o_debug_busy
);

  localparam int unsigned HISTORY_DEPTH = LEDGER_FORWARD_DEPTH - 1;

  // COMMIT SEQUENCE
  event_t                      event_r           [STAGE_OOT_READ:STAGE_COMMIT];
  logic          [INDEX_W-1:0] index_s5;
  logic          [INDEX_W-1:0] index_s6_r;
  logic          [INDEX_W-1:0] index_s7_r;
  logic                        restore_ready;
  logic                        restore_allowed_r;
  logic                        debug_busy_r;

  // The exposure outputs and debug data do not bear on the entry in use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        saturated;
  logic                        long_fail;
  logic                        short_fail;
  logic                        saturation_event;
  logic                        debug_done;
  ledger_entry_t               debug_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = STAGE_OOT_READ; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage].kind <= EVENT_NONE;
      end
    end else if (i_advance) begin
      event_r[STAGE_OOT_READ] <= i_event;
      for (int stage = STAGE_OOT_READ + 1; stage <= STAGE_COMMIT; stage++) begin
        event_r[stage] <= event_r[stage-1];
      end
    end
  end

  // An order carries its own key and a report takes the key of its open order at stage 5.
  always_comb begin
    if (event_r[STAGE_LEDGER_READ].kind == EVENT_ORDER) begin
      index_s5 = {
        event_r[STAGE_LEDGER_READ].account[ACCOUNT_W-1:0],
        event_r[STAGE_LEDGER_READ].instrument[INSTRUMENT_W-1:0]
      };
    end else begin
      index_s5 = {
        i_s5_report_key.account[ACCOUNT_W-1:0], i_s5_report_key.instrument[INSTRUMENT_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      index_s6_r <= index_s5;
      index_s7_r <= index_s6_r;
    end
  end

  // Restore and debug handshakes as the register block drives them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_allowed_r <= 1'b0;
      debug_busy_r      <= 1'b0;
    end else begin
      restore_allowed_r <= restore_ready;
      if (i_debug_read) begin
        debug_busy_r <= 1'b1;
      end else if (debug_done) begin
        debug_busy_r <= 1'b0;
      end
    end
  end

  assign o_debug_busy = debug_busy_r;
  assign o_restore_allowed = restore_allowed_r;

  // DUT
  prg_ledger #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ledger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (i_advance),
      .o_init_done       (o_init_done),
      .i_event_s4        (event_r[STAGE_OOT_READ]),
      .i_event_s5        (event_r[STAGE_LEDGER_READ]),
      .i_event_s6        (event_r[STAGE_COMMIT-1]),
      .i_event_s7        (event_r[STAGE_COMMIT]),
      .i_s5_report_key   (i_s5_report_key),
      .i_s7_long_room    ('0),
      .i_s7_short_room   ('0),
      .i_s7_pass         (i_s7_pass),
      .i_s7_report_hit   (i_s7_report_hit),
      .i_s7_report_leaves(i_s7_report_leaves),
      .o_s7_saturated    (saturated),
      .o_s7_long_fail    (long_fail),
      .o_s7_short_fail   (short_fail),
      .o_saturation_event(saturation_event),
      .i_debug_read      (i_debug_read),
      .i_debug_account   (i_debug_account),
      .i_debug_instrument(i_debug_instrument),
      .o_debug_done      (debug_done),
      .o_debug_entry     (debug_entry),
      .i_restore         (i_restore),
      .i_restore_entry   (i_restore_entry),
      .o_restore_ready   (restore_ready)
  );

  // WATCHED ENTRY MODEL
  // The last value committed to the watched entry is the one on the write port in the cycle after
  // its commit, and the shadow copy from then on.
  event_kind_e   kind_s6;
  event_kind_e   kind_s7;
  report_type_e  type_s7;
  logic          watched_s6;
  logic          watched_s7;
  logic          commits;
  logic          commit_pending_r;
  logic          restore_watched;
  logic          write_watched;
  logic          expected_write;
  ledger_entry_t shadow_r;
  ledger_entry_t last_committed;

  assign kind_s6 = event_r[STAGE_COMMIT-1].kind;
  assign kind_s7 = event_r[STAGE_COMMIT].kind;
  assign type_s7 = event_r[STAGE_COMMIT].report_type;
  assign watched_s6 = kind_s6 != EVENT_NONE && index_s6_r == i_index;
  assign watched_s7 = kind_s7 != EVENT_NONE && index_s7_r == i_index;
  assign restore_watched = i_restore
      && {i_debug_account[ACCOUNT_W-1:0], i_debug_instrument[INSTRUMENT_W-1:0]} == i_index;
  assign write_watched = u_ledger.u_table.i_write && u_ledger.u_table.i_write_address == i_index;
  assign expected_write = !o_init_done || restore_watched || commit_pending_r;

  always_comb begin
    commits = 1'b0;
    if (kind_s7 == EVENT_ORDER) begin
      commits = i_s7_pass;
    end else if (kind_s7 == EVENT_REPORT && i_s7_report_hit) begin
      commits = type_s7 inside {REPORT_PARTIAL, REPORT_FILL, REPORT_CANCEL, REPORT_REJECT};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pending_r <= 1'b0;
    end else begin
      commit_pending_r <= i_advance && watched_s7 && commits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_init_done) begin
      shadow_r <= '0;
    end else if (commit_pending_r) begin
      shadow_r <= u_ledger.u_table.i_wdata;
    end else if (restore_watched) begin
      shadow_r <= i_restore_entry;
    end
  end

  assign last_committed = commit_pending_r ? ledger_entry_t'(u_ledger.u_table.i_wdata) : shadow_r;

  // FORWARDING STATE
  // Newest history slot that holds a commit to the watched entry
  logic watched_history;
  logic history_current;
  logic memory_current;

  always_comb begin
    watched_history = 1'b0;
    history_current = 1'b1;
    for (int slot = HISTORY_DEPTH - 1; slot >= 0; slot--) begin
      if (u_ledger.history_valid_r[slot] && u_ledger.history_index_r[slot] == i_index) begin
        watched_history = 1'b1;
        history_current = u_ledger.history_entry_r[slot] == last_committed;
      end
    end
  end

  logic swept;

  assign memory_current = u_ledger.u_table.g_flops.memory[i_index] == shadow_r;
  assign swept = !o_init_done && u_ledger.init_index_r > i_index;

  // Stage state that the induction needs stated
  logic pipeline_quiet;
  logic keys_match;
  logic newest_is_watched;
  logic read_current;
  logic hold_current;
  logic restore_quiet;

  assign pipeline_quiet = u_ledger.history_valid_r == '0 && !u_ledger.write_valid_r
      && event_r[STAGE_OOT_READ].kind == EVENT_NONE
      && event_r[STAGE_LEDGER_READ].kind == EVENT_NONE && kind_s6 == EVENT_NONE
      && kind_s7 == EVENT_NONE;
  assign keys_match = (kind_s6 == EVENT_NONE || u_ledger.key_s6_r.index == index_s6_r)
      && (kind_s7 == EVENT_NONE || u_ledger.key_s7_r.index == index_s7_r);
  assign newest_is_watched = u_ledger.history_valid_r[0] && u_ledger.history_index_r[0] == i_index;
  assign read_current = u_ledger.u_table.g_flops.read_r && !u_ledger.u_table.g_flops.collision_r
      && u_ledger.u_table.g_flops.rdata_r == u_ledger.u_table.g_flops.memory[i_index];
  assign hold_current = u_ledger.hold_entry_r == u_ledger.u_table.g_flops.memory[i_index];
  assign restore_quiet = event_r[STAGE_LEDGER_READ].kind == EVENT_NONE
      && kind_s6 == EVENT_NONE && kind_s7 == EVENT_NONE && !u_ledger.write_valid_r;

  // PROPERTIES
  logic entry_ok;
  logic merged_ok;

  assign entry_ok  = u_ledger.base_entry == last_committed;
  assign merged_ok = u_ledger.merged_s6 == last_committed;

`ifdef FORMAL
  logic               first_cycle_r = 1'b1;
  logic [INDEX_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    index_r       <= i_index;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && !first_cycle_r) begin
      assume (i_index == index_r);
    end
    assume (i_event.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT});
    if (!o_init_done) begin
      assume (i_event.kind == EVENT_NONE);
    end
    if (i_s7_pass) begin
      assume (kind_s7 == EVENT_ORDER);
    end
    if (i_debug_read) begin
      assume (!debug_busy_r);
    end
    if (i_restore) begin
      assume (restore_allowed_r && !debug_busy_r && !i_debug_read);
    end
  end

  always_comb begin
    if (i_rst_n && o_init_done) begin
      if (watched_s7) begin
        entry_at_commit_is_last_committed : assert (entry_ok);
      end
      if (commit_pending_r) begin
        commit_written_to_entry : assert (write_watched);
      end
      if (write_watched) begin
        entry_written_only_by_owner : assert (expected_write);
      end
    end
  end

  // Strengthening invariants, checked as properties of their own
  always_comb begin
    if (i_rst_n && o_init_done) begin
      table_holds_shadow : assert (memory_current);
      stage_keys_match : assert (keys_match);
      if (commit_pending_r) begin
        pending_commit_is_newest : assert (newest_is_watched);
      end
      if (watched_s7) begin
        newest_forward_selected : assert (u_ledger.forward_newest_r == newest_is_watched);
      end
      if (kind_s6 != EVENT_NONE) begin
        read_data_present : assert (u_ledger.pipeline_read_r != u_ledger.hold_valid_r);
      end
      if (watched_s6 && !watched_history && u_ledger.pipeline_read_r) begin
        read_data_current : assert (read_current);
      end
      if (watched_s6 && !watched_history && u_ledger.hold_valid_r) begin
        held_data_current : assert (hold_current);
      end
      if (restore_allowed_r) begin
        restore_only_when_quiet : assert (restore_quiet);
      end
      if (watched_history) begin
        history_holds_last_commit : assert (history_current);
      end
      if (watched_s6) begin
        merged_entry_is_last_committed : assert (merged_ok);
      end
    end
  end

  always_comb begin
    if (i_rst_n && swept) begin
      sweep_clears_entry : assert (memory_current && shadow_r == '0);
    end
    if (i_rst_n && !o_init_done) begin
      quiet_before_init : assert (pipeline_quiet && !restore_allowed_r);
    end
  end

  // REACHED STATES
  always_comb begin
    if (i_rst_n && o_init_done) begin
      cover_forward_newest : cover (watched_s7 && u_ledger.forward_newest_r);
      cover_forward_history : cover (watched_s6 && watched_history && i_advance);
      cover_held_read : cover (watched_s6 && u_ledger.hold_valid_r && i_advance);
      cover_restore : cover (restore_watched);
      cover_commit_after_restore : cover (commit_pending_r && shadow_r != '0);
    end
  end
`else
  watched_index_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_index));

  known_event_kinds :
  assume property (@(posedge i_clk) i_event.kind inside {EVENT_NONE, EVENT_ORDER, EVENT_REPORT});

  no_events_before_init :
  assume property (@(posedge i_clk) !o_init_done |-> i_event.kind == EVENT_NONE);

  pass_only_orders :
  assume property (@(posedge i_clk) i_s7_pass |-> kind_s7 == EVENT_ORDER);

  debug_one_at_a_time :
  assume property (@(posedge i_clk) i_debug_read |-> !debug_busy_r);

  restore_when_ready :
  assume property (@(posedge i_clk)
      i_restore |-> restore_allowed_r && !debug_busy_r && !i_debug_read);

  entry_at_commit_is_last_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) watched_s7 |-> entry_ok);

  commit_written_to_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      commit_pending_r |-> write_watched);

  entry_written_only_by_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      write_watched |-> expected_write);

  table_holds_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) memory_current);

  history_holds_last_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      watched_history |-> history_current);

  sweep_clears_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swept |-> memory_current && shadow_r == '0);

  quiet_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> pipeline_quiet && !restore_allowed_r);

  stage_keys_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done) keys_match);

  pending_commit_is_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      commit_pending_r |-> newest_is_watched);

  newest_forward_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      watched_s7 |-> u_ledger.forward_newest_r == newest_is_watched);

  read_data_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      kind_s6 != EVENT_NONE |-> u_ledger.pipeline_read_r != u_ledger.hold_valid_r);

  read_data_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      watched_s6 && !watched_history && u_ledger.pipeline_read_r |-> read_current);

  held_data_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      watched_s6 && !watched_history && u_ledger.hold_valid_r |-> hold_current);

  restore_only_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      restore_allowed_r |-> restore_quiet);

  merged_entry_is_last_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !o_init_done)
      watched_s6 |-> merged_ok);
`endif

endmodule
