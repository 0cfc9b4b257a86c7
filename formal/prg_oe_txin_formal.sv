// Formal harness of the verdict queue of the message input with one tracked speculative message.
module prg_oe_txin_formal
  import prg_oe_pkg::*;
#(
    parameter  int unsigned CONNECTIONS = 4,
    localparam int unsigned CONN_BITS   = $clog2(CONNECTIONS),
    localparam int unsigned COUNT_W     = $clog2(VERDICTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_msg_tvalid,
    input logic [BEAT_W-1:0] i_msg_tdata,
    input logic i_msg_tlast,
    input logic [MSG_USER_W-1:0] i_msg_tuser,
    input logic i_verdict_valid,
    input logic i_verdict_pass,
    input logic [CONNECTIONS-1:0] i_conn_ready,
    input logic [CONNECTIONS-1:0] i_conn_established,
    input logic [GENERATION_W-1:0] i_generation[CONNECTIONS],
    input logic [CONNECTIONS-1:0] i_close,
    input logic [TIME_W-1:0] i_time,
    input logic [7:0] i_verdict_latency,
    input logic i_frame_done_valid,
    input frame_done_t i_frame_done,
    input logic i_discard_valid,
    input discard_t i_discard,
    input logic i_track,  // follow this speculative first beat
    output logic o_msg_tready,
    output logic o_verdict_ready
);

  // DUT
  conn_view_t                  conn_view          [CONNECTIONS];
  verdict_state_e              verdict_state      [   VERDICTS];
  logic                        start_valid;
  msg_start_t                  start;
  logic                        unused_write_valid;
  logic                        unused_end_valid;
  logic                        unused_outputs;
  logic           [BEAT_W-1:0] unused_write_data;
  msg_end_t                    unused_end;
  txin_events_t                unused_events;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_view[conn]            = '0;
      conn_view[conn].generation = i_generation[conn];
    end
  end

  prg_oe_txin #(
      .CONNECTIONS(CONNECTIONS)
  ) u_txin (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_msg_tvalid      (i_msg_tvalid),
      .o_msg_tready      (o_msg_tready),
      .i_msg_tdata       (i_msg_tdata),
      .i_msg_tlast       (i_msg_tlast),
      .i_msg_tuser       (i_msg_tuser),
      .i_verdict_valid   (i_verdict_valid),
      .o_verdict_ready   (o_verdict_ready),
      .i_verdict_pass    (i_verdict_pass),
      .i_conn_ready      (i_conn_ready),
      .i_conn_established(i_conn_established),
      .i_conn_view       (conn_view),
      .i_close           (i_close),
      .i_time            (i_time),
      .i_verdict_latency (i_verdict_latency),
      .o_start_valid     (start_valid),
      .o_start           (start),
      .o_write_valid     (unused_write_valid),
      .o_write_data      (unused_write_data),
      .o_end_valid       (unused_end_valid),
      .o_end             (unused_end),
      .o_verdict_state   (verdict_state),
      .i_frame_done_valid(i_frame_done_valid),
      .i_frame_done      (i_frame_done),
      .i_discard_valid   (i_discard_valid),
      .i_discard         (i_discard),
      .o_events          (unused_events)
  );

  assign unused_outputs = ^{unused_write_valid, unused_write_data, unused_end_valid, unused_end,
                            unused_events, start_valid, start};

  // FIRST BEATS
  // A first beat is the first transfer after reset or after a tlast, whatever the unit
  // decides about the message.
  logic open_r;
  logic transfer;
  logic first_beat;
  logic spec_first;
  logic verdict_transfer;

  assign transfer = i_msg_tvalid && o_msg_tready;
  assign first_beat = transfer && !open_r;
  assign spec_first = first_beat && i_msg_tuser[MSG_USER_SPEC_BIT];
  assign verdict_transfer = i_verdict_valid && o_verdict_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (transfer) begin
      open_r <= !i_msg_tlast;
    end
  end

  // The unit is idle exactly between messages, and then waits for no beat. While it receives,
  // at least one beat is due.
  logic input_state_matches;

  assign input_state_matches = (2'(u_txin.state_r) == 2'd0) == !open_r
      && 2'(u_txin.state_r) != 2'd3 && (open_r || u_txin.expected_r == '0)
      && (2'(u_txin.state_r) != 2'd1 || u_txin.expected_r != '0);

  // OWED VERDICTS
  logic [COUNT_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + COUNT_W'(spec_first) - COUNT_W'(verdict_transfer);
    end
  end

  // ENTRY STATES
  logic [VERDICTS-1:0] waiting_mask;
  logic [ COUNT_W-1:0] waiting_entries;
  logic                allocated_free;

  always_comb begin
    waiting_entries = '0;
    for (int entry = 0; entry < VERDICTS; entry++) begin
      waiting_mask[entry] = verdict_state[entry] == VERDICT_WAITING;
      waiting_entries += COUNT_W'(waiting_mask[entry]);
    end
    allocated_free = verdict_state[start.vidx] == VERDICT_FREE;
  end

  // TRACKED MESSAGE
  // Phase one waits for the verdict, phase two holds the verdict until the entry is free.
  logic                                 tracking_r;
  logic                                 decided_r;
  logic           [VERDICT_INDEX_W-1:0] tracked_entry_r;
  logic           [         CONN_W-1:0] tracked_conn_r;
  logic           [   GENERATION_W-1:0] tracked_generation_r;
  logic           [        COUNT_W-1:0] ahead_r;  // verdicts owed to earlier messages
  logic                                 tracked_pass_r;
  logic                                 track_start;
  logic                                 tracked_verdict;
  logic           [         CONN_W-1:0] first_conn;
  logic                                 tracked_freed;
  verdict_state_e                       tracked_state;
  verdict_state_e                       decided_state;

  assign first_conn = i_msg_tuser[MSG_USER_CONN_LSB+:CONN_W];
  assign track_start = i_track && spec_first && !tracking_r;
  assign tracked_verdict = tracking_r && !decided_r && verdict_transfer && ahead_r == '0;
  assign tracked_state = verdict_state[tracked_entry_r];
  assign tracked_freed = tracking_r && decided_r && tracked_state == VERDICT_FREE;
  assign decided_state = tracked_pass_r ? VERDICT_PASS : VERDICT_CANCEL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      decided_r  <= 1'b0;
      ahead_r    <= '0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      decided_r  <= 1'b0;
      ahead_r    <= owed_r - COUNT_W'(verdict_transfer);
    end else if (tracked_freed) begin
      tracking_r <= 1'b0;
    end else if (tracked_verdict) begin
      decided_r <= 1'b1;
    end else if (tracking_r && !decided_r) begin
      ahead_r <= ahead_r - COUNT_W'(verdict_transfer);
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_entry_r      <= start.vidx;
      tracked_conn_r       <= first_conn;
      tracked_generation_r <= i_generation[CONN_BITS'(first_conn)];
    end
    if (tracked_verdict) begin
      tracked_pass_r <= i_verdict_pass;
    end
  end

  // QUEUE ORDER
  // The waiting queue lists the waiting entries in the order of their first beats, each once
  localparam int unsigned SLOT_W = $clog2(VERDICTS);

  logic [ SLOT_W-1:0] read_slot;
  logic [COUNT_W-1:0] queue_count;
  logic               queued_entries_waiting;  // and every waiting entry is queued
  logic               queued_entries_distinct;
  logic               tracked_in_queue;
  logic               queue_slots_consistent;

  assign read_slot = u_txin.u_waiting.read_index_r;
  assign queue_count = u_txin.u_waiting.count_r;
  assign queue_slots_consistent = u_txin.u_waiting.write_index_r == read_slot + SLOT_W'(queue_count)
      && 32'(queue_count) <= VERDICTS;

  // Slots are compared by their place in the ring, so no slot is selected by a variable
  logic [VERDICTS-1:0] occupied;
  logic [VERDICTS-1:0] queued_mask;

  always_comb begin
    queued_entries_waiting  = 1'b1;
    queued_entries_distinct = 1'b1;
    queued_mask             = '0;
    for (int slot = 0; slot < VERDICTS; slot++) begin
      occupied[slot] = SLOT_W'(slot) - read_slot < SLOT_W'(queue_count) || queue_count[SLOT_W];
    end
    for (int slot = 0; slot < VERDICTS; slot++) begin
      if (occupied[slot]) begin
        queued_mask[u_txin.u_waiting.entries_r[slot]] = 1'b1;
      end
      for (int other = slot + 1; other < VERDICTS; other++) begin
        if (occupied[slot] && occupied[other]
            && u_txin.u_waiting.entries_r[slot] == u_txin.u_waiting.entries_r[other]) begin
          queued_entries_distinct = 1'b0;
        end
      end
    end
    queued_entries_waiting = queued_mask == waiting_mask;
    tracked_in_queue = ahead_r < queue_count
        && u_txin.u_waiting.entries_r[read_slot + SLOT_W'(ahead_r)] == tracked_entry_r;
  end

  // PROPERTIES
  logic ready_when_owed;
  logic waiting_matches_owed;
  logic tags_kept;

  assign ready_when_owed = o_verdict_ready == (owed_r != '0);
  assign waiting_matches_owed = waiting_entries == owed_r && queue_count == owed_r;
  assign tags_kept = u_txin.entry_conn_r[tracked_entry_r] == tracked_conn_r
      && u_txin.entry_generation_r[tracked_entry_r] == tracked_generation_r;

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // CHECKS
  // Unclocked, so that a check fails in the cycle of the fault and not one cycle later
  always_comb begin
    if (i_rst_n) begin
      input_state_follows_stream : assert (input_state_matches);
      verdict_ready_when_owed : assert (ready_when_owed);
      one_waiting_entry_per_owed_verdict : assert (waiting_matches_owed);
      waiting_entries_queued : assert (queued_entries_waiting);
      queued_entries_unique : assert (queued_entries_distinct);
      queue_slots_match_count : assert (queue_slots_consistent);
      if (spec_first) begin
        entry_taken_from_free : assert (allocated_free);
      end
      if (tracking_r) begin
        tracked_tags_kept : assert (tags_kept);
      end
      if (tracking_r && !tracked_freed) begin
        tracked_entry_not_taken_again : assert (!(spec_first && start.vidx == tracked_entry_r));
      end
      if (tracking_r && !decided_r) begin
        tracked_entry_waits : assert (tracked_state == VERDICT_WAITING);
        tracked_entry_queued : assert (tracked_in_queue);
      end
      if (tracking_r && decided_r) begin
        tracked_entry_holds_verdict : assert (tracked_state == decided_state || tracked_freed);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_tracked_right_after_another : cover (tracked_verdict && $past(ahead_r) == COUNT_W'(1));
      cover_tracked_freed_after_pass : cover (tracked_freed && tracked_pass_r);
    end
  end
`else
  input_state_follows_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_state_matches);

  verdict_ready_when_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_when_owed);

  one_waiting_entry_per_owed_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_matches_owed);

  waiting_entries_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_entries_waiting);

  queued_entries_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_entries_distinct);

  queue_slots_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_slots_consistent);

  entry_taken_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_first |-> allocated_free);

  tracked_tags_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> tags_kept);

  tracked_entry_not_taken_again :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking_r && !tracked_freed |-> !(spec_first && start.vidx == tracked_entry_r));

  tracked_entry_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking_r && !decided_r |-> tracked_state == VERDICT_WAITING);

  tracked_entry_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking_r && !decided_r |-> tracked_in_queue);

  tracked_entry_holds_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracking_r && decided_r |-> tracked_state == decided_state || tracked_freed);
`endif

endmodule
