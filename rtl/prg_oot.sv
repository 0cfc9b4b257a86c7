// Open-order table with whole-row forwarding, duplicate and full checks and report matching.
module prg_oot
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS    = 16,
    parameter  int unsigned INSTRUMENTS = 1024,
    parameter  int unsigned OPEN_ORDERS = 4096,
    localparam int unsigned SETS        = OPEN_ORDERS / OOT_WAYS,
    localparam int unsigned SET_W       = $clog2(SETS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_advance,
    output logic                           o_init_done,
    // COMMIT SEQUENCE
    // Waived because the early stages use only the kind and token of their
    // events, and the ingress range checks leave the high key bits at zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_t                         i_event_s4,
    input  event_t                         i_event_s5,
    input  event_t                         i_event_s6,
    input  event_t                         i_event_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_s7_pass,
    output report_key_t                    o_s5_report_key,
    output logic                           o_s7_duplicate,
    output logic                           o_s7_full,
    output logic                           o_s7_report_hit,
    output logic          [QUANTITY_W-1:0] o_s7_report_leaves,
    // REPORT OUTCOMES
    output logic                           o_report_committed,
    output logic                           o_report_unknown,
    output logic                           o_report_overfill,
    output logic                           o_report_mismatch,
    // DEBUG READ
    input  logic                           i_debug_read,
    input  logic          [     SET_W-1:0] i_debug_set,
    output logic                           o_debug_done,
    output oot_way_view_t [  OOT_WAYS-1:0] o_debug_row
);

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
  localparam int unsigned ROW_W = $bits(row_t);

  // INITIALISATION
  logic                              init_done_r;
  logic [   SET_W-1:0]               init_set_r;

  // TABLE PORTS
  logic                              ram_read;
  logic [   SET_W-1:0]               ram_read_set;
  row_t                              ram_row;
  logic                              ram_write;
  logic [   SET_W-1:0]               ram_write_set;
  row_t                              ram_write_row;
  logic                              write_r;  // commit result in hist_row_r[0]

  // STAGE 4 AND 5
  logic [   SET_W-1:0]               set_s4;
  logic                              pipe_read;
  logic                              pipe_read_r;
  logic                              read_collision;
  logic                              collision_r;  // stage-5 row is in hist_row_r[1]
  logic                              hold_valid_r;
  row_t                              hold_row_r;
  row_t                              s5_row;
  logic [   TAG_W-1:0]               tag_s5;
  logic [OOT_WAYS-1:0]               key_match;

  // STAGE 6 AND 7
  row_t                              s6_row_r;
  row_t                              s7_row_r;
  logic [   SET_W-1:0]               set_s6;
  logic [   SET_W-1:0]               set_s7;
  logic [   TAG_W-1:0]               tag_s7;
  logic                              event_s7_valid;
  logic                              order_s7;
  logic                              report_s7;

  // FORWARDING HISTORY, NEWEST FIRST
  logic [ HISTORY-1:0]               hist_valid_r;
  logic [ HISTORY-1:0][   SET_W-1:0] hist_set_r;
  row_t [ HISTORY-1:0]               hist_row_r;
  logic [ HISTORY-1:0][OOT_WAYS-1:0] hist_installed_r;
  logic [ HISTORY-1:0]               match_nxt;
  logic [ HISTORY-1:0]               match_r;
  row_t                              forward_row;
  logic [OOT_WAYS-1:0]               installed_window;

  // COMMIT
  logic [OOT_WAYS-1:0]               tag_match;
  logic [OOT_WAYS-1:0]               free;
  logic [OOT_WAYS-1:0]               hit_way;
  logic [OOT_WAYS-1:0]               install_way;
  logic [OOT_WAYS-1:0]               overfill;
  logic [OOT_WAYS-1:0]               exact;
  logic                              duplicate;
  logic                              full;
  logic                              install;
  logic                              report_hit;
  way_t                              new_way;
  way_t [OOT_WAYS-1:0]               report_way;
  row_t                              next_row;

  // DEBUG READ
  logic                              debug_pending_r;
  logic                              debug_wanted;
  logic                              debug_from_write;
  logic                              debug_issue;
  logic                              debug_ram_read;
  logic                              debug_done_r;
  logic                              debug_bypass_r;
  logic                              debug_shifted_r;
  row_t                              debug_row;

  // INITIALISATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_set_r  <= '0;
      init_done_r <= 1'b0;
    end else if (!init_done_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == SET_W'(SETS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done   = init_done_r;

  // TABLE
  assign ram_read      = pipe_read || debug_ram_read;
  assign ram_read_set  = pipe_read ? set_s4 : i_debug_set;
  assign ram_write     = !init_done_r || write_r;
  assign ram_write_set = init_done_r ? hist_set_r[0] : init_set_r;
  assign ram_write_row = init_done_r ? hist_row_r[0] : '0;

  prg_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_table (
      .i_clk          (i_clk),
      .i_read         (ram_read),
      .i_read_address (ram_read_set),
      .o_rdata        (ram_row),
      .i_write        (ram_write),
      .i_write_address(ram_write_set),
      .i_wdata        (ram_write_row)
  );

  // STAGE 4 READ
  assign set_s4 = i_event_s4.token[SET_W-1:0];
  assign pipe_read = i_advance && (i_event_s4.kind != EVENT_NONE);
  assign read_collision = pipe_read && write_r && (hist_set_r[0] == set_s4);

  // STAGE 5 ROW
  // A read that meets the write of its own set takes the written row instead. That row moves
  // to history entry 1 on the same advance and stays there while the event is at stage 5.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_read_r  <= 1'b0;
      collision_r  <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      pipe_read_r <= pipe_read;
      if (i_advance) begin
        collision_r  <= read_collision;
        hold_valid_r <= 1'b0;
      end else if (pipe_read_r) begin
        hold_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_read_r && !i_advance) begin
      hold_row_r <= ram_row;
    end
  end

  always_comb begin
    if (collision_r) begin
      s5_row = hist_row_r[1];
    end else if (hold_valid_r) begin
      s5_row = hold_row_r;
    end else begin
      s5_row = ram_row;
    end
  end

  // STAGE 5 REPORT KEY
  assign tag_s5 = i_event_s5.token[TOKEN_W-1:SET_W];

  always_comb begin
    o_s5_report_key = '0;
    for (int way = 0; way < OOT_WAYS; way++) begin
      key_match[way] = s5_row[way].valid && (s5_row[way].tag == tag_s5);
      if (key_match[way] && (i_event_s5.kind == EVENT_REPORT)) begin
        o_s5_report_key.sell = o_s5_report_key.sell | s5_row[way].sell;
        o_s5_report_key.account = o_s5_report_key.account | ACCOUNT_FIELD_W'(s5_row[way].account);
        o_s5_report_key.instrument = o_s5_report_key.instrument |
                                     INSTRUMENT_FIELD_W'(s5_row[way].instrument);
      end
    end
  end

  // STAGE 6 AND 7 ROWS
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      s6_row_r <= s5_row;
      s7_row_r <= s6_row_r;
    end
  end

  // FORWARD MATCHES
  // Set compares are made one slot ahead, against the history as it will be after the shift.
  assign set_s6         = i_event_s6.token[SET_W-1:0];
  assign set_s7         = i_event_s7.token[SET_W-1:0];
  assign tag_s7         = i_event_s7.token[TOKEN_W-1:SET_W];
  assign event_s7_valid = i_event_s7.kind != EVENT_NONE;
  assign order_s7       = i_event_s7.kind == EVENT_ORDER;
  assign report_s7      = i_event_s7.kind == EVENT_REPORT;

  always_comb begin
    match_nxt[0] = event_s7_valid && (set_s7 == set_s6);
    for (int entry = 1; entry < HISTORY; entry++) begin
      match_nxt[entry] = hist_valid_r[entry-1] && (hist_set_r[entry-1] == set_s6);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else if (i_advance) begin
      match_r <= match_nxt;
    end
  end

  // FORWARD MUX
  always_comb begin
    forward_row      = s7_row_r;
    installed_window = '0;
    for (int entry = HISTORY - 1; entry >= 0; entry--) begin
      if (match_r[entry]) begin
        forward_row      = hist_row_r[entry];
        installed_window = installed_window | hist_installed_r[entry];
      end
    end
  end

  // STAGE 7 LOOKUP
  always_comb begin
    for (int way = 0; way < OOT_WAYS; way++) begin
      tag_match[way] = forward_row[way].valid && (forward_row[way].tag == tag_s7);
      free[way]      = !forward_row[way].valid;
      hit_way[way]   = report_s7 && tag_match[way] && !installed_window[way];
    end
  end

  assign duplicate   = |tag_match;
  assign full        = !duplicate && !(|free);
  assign install_way = free & (~free + 1'b1);
  assign install     = order_s7 && i_s7_pass;
  assign report_hit  = |hit_way;

  // REPORT CANDIDATES
  // Every way gets its own update and compares, so the tag match only has to select.
  always_comb begin
    for (int way = 0; way < OOT_WAYS; way++) begin
      overfill[way] = i_event_s7.quantity > forward_row[way].leaves;
      exact[way]    = i_event_s7.quantity == forward_row[way].leaves;

      report_way[way] = forward_row[way];
      case (i_event_s7.report_type)
        REPORT_ACK: begin
          report_way[way].acked = 1'b1;
        end
        REPORT_PARTIAL: begin
          report_way[way].leaves = forward_row[way].leaves - i_event_s7.quantity;
          report_way[way].filled = forward_row[way].filled + i_event_s7.quantity;
          if (overfill[way] || exact[way]) begin
            report_way[way] = '0;
          end
        end
        REPORT_FILL, REPORT_CANCEL, REPORT_REJECT: begin
          report_way[way] = '0;
        end
        default: begin
        end
      endcase
    end
  end

  // NEW ENTRY
  always_comb begin
    new_way            = '0;
    new_way.valid      = 1'b1;
    new_way.sell       = i_event_s7.sell;
    new_way.tag        = tag_s7;
    new_way.account    = i_event_s7.account[ACCOUNT_W-1:0];
    new_way.instrument = i_event_s7.instrument[INSTRUMENT_W-1:0];
    new_way.leaves     = i_event_s7.quantity;
  end

  // COMMIT ROW
  always_comb begin
    for (int way = 0; way < OOT_WAYS; way++) begin
      if (install && install_way[way]) begin
        next_row[way] = new_way;
      end else if (hit_way[way]) begin
        next_row[way] = report_way[way];
      end else begin
        next_row[way] = forward_row[way];
      end
    end
  end

  // HISTORY SHIFT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
      write_r      <= 1'b0;
    end else begin
      write_r <= i_advance && (install || report_hit);
      if (i_advance) begin
        hist_valid_r <= {hist_valid_r[HISTORY-2:0], event_s7_valid};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      hist_set_r       <= {hist_set_r[HISTORY-2:0], set_s7};
      hist_row_r       <= {hist_row_r[HISTORY-2:0], next_row};
      hist_installed_r <= {hist_installed_r[HISTORY-2:0], install ? install_way : '0};
    end
  end

  // STAGE 7 OUTPUTS
  assign o_s7_duplicate  = order_s7 && duplicate;
  assign o_s7_full       = order_s7 && full;
  assign o_s7_report_hit = report_hit;

  always_comb begin
    o_s7_report_leaves = '0;
    for (int way = 0; way < OOT_WAYS; way++) begin
      if (hit_way[way]) begin
        o_s7_report_leaves = o_s7_report_leaves | forward_row[way].leaves;
      end
    end
  end

  assign o_report_committed = i_advance && report_s7;
  assign o_report_unknown = i_advance && report_s7 && !report_hit;
  assign o_report_overfill  = i_advance && (i_event_s7.report_type == REPORT_PARTIAL) &&
                              |(hit_way & overfill);
  assign o_report_mismatch  = i_advance && (i_event_s7.report_type == REPORT_FILL) &&
                              |(hit_way & ~exact);

  // DEBUG READ
  // A set that the write port updates in this cycle is taken from the history instead of
  // the table. One advance later that row has moved to history entry 1.
  assign debug_wanted = i_debug_read || debug_pending_r;
  assign debug_from_write = write_r && (hist_set_r[0] == i_debug_set);
  assign debug_issue = debug_wanted && init_done_r && (debug_from_write || !pipe_read);
  assign debug_ram_read = debug_issue && !debug_from_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_pending_r <= 1'b0;
      debug_done_r    <= 1'b0;
      debug_bypass_r  <= 1'b0;
      debug_shifted_r <= 1'b0;
    end else begin
      debug_pending_r <= debug_wanted && !debug_issue;
      debug_done_r    <= debug_issue;
      debug_bypass_r  <= debug_from_write;
      debug_shifted_r <= i_advance;
    end
  end

  always_comb begin
    if (!debug_bypass_r) begin
      debug_row = ram_row;
    end else if (debug_shifted_r) begin
      debug_row = hist_row_r[1];
    end else begin
      debug_row = hist_row_r[0];
    end
  end

  always_comb begin
    for (int way = 0; way < OOT_WAYS; way++) begin
      o_debug_row[way].valid      = debug_row[way].valid;
      o_debug_row[way].acked      = debug_row[way].acked;
      o_debug_row[way].sell       = debug_row[way].sell;
      o_debug_row[way].account    = ACCOUNT_FIELD_W'(debug_row[way].account);
      o_debug_row[way].instrument = INSTRUMENT_FIELD_W'(debug_row[way].instrument);
      o_debug_row[way].token      = debug_row[way].valid ? {debug_row[way].tag, i_debug_set} : '0;
      o_debug_row[way].leaves     = debug_row[way].leaves;
      o_debug_row[way].filled     = debug_row[way].filled;
    end
  end

  assign o_debug_done = debug_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic tags_unique(row_t row);
    for (int first = 0; first < OOT_WAYS; first++) begin
      for (int second = first + 1; second < OOT_WAYS; second++) begin
        if (row[first].valid && row[second].valid && (row[first].tag == row[second].tag)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic [$bits(hist_valid_r)+$bits(hist_set_r)+$bits(hist_installed_r)+HISTORY-1:0] history_state;
  logic [$bits(history_state)-1:0] history_state_r;
  assign history_state = {hist_valid_r, hist_set_r, hist_installed_r, match_r};

  always_ff @(posedge i_clk) begin
    history_state_r <= history_state;
  end

  logic debug_open;
  assign debug_open = debug_pending_r || debug_done_r;

  written_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> tags_unique(hist_row_r[0]));

  forwarded_tag_at_most_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_s7_valid |-> $onehot0(tag_match));

  install_into_free_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && install |-> !duplicate && !full);

  reads_only_when_initialised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_read |-> init_done_r);

  one_reader_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pipe_read && debug_ram_read));

  debug_read_misses_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      debug_ram_read && write_r |-> hist_set_r[0] != i_debug_set);

  history_shifts_on_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_advance |=> history_state == history_state_r);

  init_writes_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !write_r);

  init_sweep_covers_every_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(init_done_r) |-> init_set_r == '0);

  no_events_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> i_event_s4.kind == EVENT_NONE && i_event_s7.kind == EVENT_NONE);

  debug_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_debug_read |-> !debug_pending_r);

  debug_set_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) debug_open |-> $stable(i_debug_set));

  debug_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_debug_read |-> ##[1:16] o_debug_done);
`endif

endmodule
