// Position ledger with commit-stage forwarding and exposure checks.
module prg_ledger
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS      = 16,
    parameter  int unsigned INSTRUMENTS   = 1024,
    localparam int unsigned ACCOUNT_W     = $clog2(ACCOUNTS),
    localparam int unsigned INSTRUMENT_W  = $clog2(INSTRUMENTS),
    localparam int unsigned ENTRIES       = ACCOUNTS * INSTRUMENTS,
    localparam int unsigned INDEX_W       = ACCOUNT_W + INSTRUMENT_W,
    localparam int unsigned HISTORY_DEPTH = LEDGER_FORWARD_DEPTH - 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_advance,
    output logic                                   o_init_done,
    // COMMIT SEQUENCE
    input  event_t                                 i_event_s4,
    input  event_t                                 i_event_s5,
    input  event_t                                 i_event_s6,
    input  event_t                                 i_event_s7,
    input  report_key_t                            i_s5_report_key,
    input  logic signed   [          LEDGER_W+1:0] i_s7_long_room,
    input  logic signed   [          LEDGER_W+1:0] i_s7_short_room,
    input  logic                                   i_s7_pass,
    input  logic                                   i_s7_report_hit,
    input  logic          [        QUANTITY_W-1:0] i_s7_report_leaves,
    output logic                                   o_s7_saturated,
    output logic                                   o_s7_long_fail,
    output logic                                   o_s7_short_fail,
    output logic                                   o_saturation_event,
    // DEBUG READ AND RESTORE
    input  logic                                   i_debug_read,
    input  logic          [   ACCOUNT_FIELD_W-1:0] i_debug_account,
    input  logic          [INSTRUMENT_FIELD_W-1:0] i_debug_instrument,
    output logic                                   o_debug_done,
    output ledger_entry_t                          o_debug_entry,
    input  logic                                   i_restore,
    input  ledger_entry_t                          i_restore_entry,
    output logic                                   o_restore_ready
);

  localparam int unsigned SUM_W = LEDGER_W + 3;  // position + open - room, exact
  localparam int unsigned UPPER_W = LEDGER_W - QUANTITY_W;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(ENTRIES - 1);
  localparam logic [LEDGER_W-1:0] POSITION_MAX = {1'b0, {(LEDGER_W - 1) {1'b1}}};
  localparam logic [LEDGER_W-1:0] POSITION_MIN = {1'b1, {(LEDGER_W - 1) {1'b0}}};

  typedef struct packed {
    logic               sell;
    logic [INDEX_W-1:0] index;
  } key_t;

  typedef struct packed {
    logic                clipped;
    logic [LEDGER_W-1:0] value;
  } update_t;

  // SATURATING UPDATES
  // The high part of a field only takes the carry of the low add, so its two candidates and the
  // clip test are formed in parallel with the carry chain and selected by the carry.
  function automatic update_t open_add(input logic [LEDGER_W-1:0] open,
                                       input logic [QUANTITY_W-1:0] quantity);
    logic [QUANTITY_W:0] low;
    logic [UPPER_W-1:0] high;
    logic [UPPER_W-1:0] high_carried;
    update_t result;
    high = open[LEDGER_W-1:QUANTITY_W];
    high_carried = high + 1'b1;
    low = {1'b0, open[QUANTITY_W-1:0]} + {1'b0, quantity};
    result.clipped = low[QUANTITY_W] && (&high);
    result.value = {low[QUANTITY_W] ? high_carried : high, low[QUANTITY_W-1:0]};
    if (result.clipped) begin
      result.value = '1;
    end
    return result;
  endfunction

  function automatic update_t open_subtract(input logic [LEDGER_W-1:0] open,
                                            input logic [QUANTITY_W-1:0] quantity);
    logic [QUANTITY_W:0] low;
    logic [UPPER_W-1:0] high;
    logic [UPPER_W-1:0] high_borrowed;
    update_t result;
    high = open[LEDGER_W-1:QUANTITY_W];
    high_borrowed = high - 1'b1;
    low = {1'b0, open[QUANTITY_W-1:0]} - {1'b0, quantity};
    result.clipped = low[QUANTITY_W] && (high == '0);
    result.value = {low[QUANTITY_W] ? high_borrowed : high, low[QUANTITY_W-1:0]};
    if (result.clipped) begin
      result.value = '0;
    end
    return result;
  endfunction

  function automatic update_t position_move(
      input logic [LEDGER_W-1:0] position, input logic [QUANTITY_W-1:0] quantity, input logic down);
    logic [QUANTITY_W:0] low;
    logic [UPPER_W-1:0] high;
    logic [UPPER_W-1:0] high_carried;
    update_t result;
    high = position[LEDGER_W-1:QUANTITY_W];
    if (down) begin
      high_carried = high - 1'b1;
      low = {1'b0, position[QUANTITY_W-1:0]} - {1'b0, quantity};
      result.clipped = low[QUANTITY_W] && (high == POSITION_MIN[LEDGER_W-1:QUANTITY_W]);
    end else begin
      high_carried = high + 1'b1;
      low = {1'b0, position[QUANTITY_W-1:0]} + {1'b0, quantity};
      result.clipped = low[QUANTITY_W] && (high == POSITION_MAX[LEDGER_W-1:QUANTITY_W]);
    end
    result.value = {low[QUANTITY_W] ? high_carried : high, low[QUANTITY_W-1:0]};
    if (result.clipped) begin
      result.value = down ? POSITION_MIN : POSITION_MAX;
    end
    return result;
  endfunction

  // Reduce three addends to two with one full-adder row, so a single carry chain decides the sign.
  function automatic logic sum_is_nonnegative(input logic [SUM_W-1:0] first,
                                              input logic [SUM_W-1:0] second,
                                              input logic [SUM_W-1:0] third, input logic carry_in);
    logic [SUM_W-1:0] partial;
    logic [SUM_W-1:0] majority;
    logic [SUM_W-1:0] total;
    partial = first ^ second ^ third;
    majority = (first & second) | (first & third) | (second & third);
    total = partial + ((majority << 1) | SUM_W'(carry_in));
    return !total[SUM_W-1];
  endfunction

  // TABLE PORTS
  logic ram_read;
  logic [INDEX_W-1:0] ram_read_address;
  logic [LEDGER_ENTRY_W-1:0] ram_rdata;
  ledger_entry_t read_entry;
  logic ram_write;
  logic [INDEX_W-1:0] ram_write_address;
  ledger_entry_t ram_wdata;

  // INITIALISATION
  logic init_done_r;
  logic [INDEX_W-1:0] init_index_r;
  logic init_write;

  // READ STAGE
  logic pipeline_read;
  logic pipeline_read_r;  // a pipeline read was issued in the previous cycle
  key_t key_s5;
  key_t key_s6_r;
  key_t key_s7_r;
  logic hold_valid_r;
  ledger_entry_t hold_entry_r;
  ledger_entry_t data_s7_r;

  // FORWARDING
  logic [HISTORY_DEPTH-1:0] history_valid_r;
  logic [INDEX_W-1:0] history_index_r[HISTORY_DEPTH];
  ledger_entry_t history_entry_r[HISTORY_DEPTH];
  ledger_entry_t read_data_s6;
  ledger_entry_t merged_s6;
  logic forward_newest_nxt;
  logic forward_newest_r;
  ledger_entry_t base_entry;

  // COMMIT STAGE
  logic is_order;
  logic is_report;
  logic [SUM_W-1:0] position_wide;
  logic long_exceeded;
  logic short_exceeded;
  logic [LEDGER_W-1:0] side_open;
  update_t order_open;
  update_t open_less_fill;
  update_t open_less_leaves;
  update_t moved_position;
  logic fill_within_leaves;
  update_t report_open;
  logic report_moves;
  logic report_changes;
  ledger_entry_t order_entry;
  ledger_entry_t report_entry;
  ledger_entry_t commit_entry;
  logic commit_write;
  logic write_valid_r;

  // DEBUG
  logic [INDEX_W-1:0] debug_index;
  logic debug_wanted;
  logic debug_issue;
  logic debug_pending_r;
  logic debug_read_r;
  logic debug_bypass_r;
  ledger_entry_t debug_bypass_entry_r;

  // Event fields the ledger has no use for
  logic unused_fields;
  assign unused_fields = ^{
    i_event_s4.report_type,
    i_event_s4.sell,
    i_event_s4.account,
    i_event_s4.instrument,
    i_event_s4.token,
    i_event_s4.quantity,
    i_event_s5.report_type,
    i_event_s5.token,
    i_event_s5.quantity,
    i_event_s6.report_type,
    i_event_s6.sell,
    i_event_s6.account,
    i_event_s6.instrument,
    i_event_s6.token,
    i_event_s6.quantity,
    i_event_s7.sell,
    i_event_s7.account,
    i_event_s7.instrument,
    i_event_s7.token,
    i_debug_account,
    i_debug_instrument
  };

  // TABLE
  prg_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(LEDGER_ENTRY_W)
  ) u_table (
      .i_clk          (i_clk),
      .i_read         (ram_read),
      .i_read_address (ram_read_address),
      .o_rdata        (ram_rdata),
      .i_write        (ram_write),
      .i_write_address(ram_write_address),
      .i_wdata        (ram_wdata)
  );

  assign read_entry = ledger_entry_t'(ram_rdata);

  // INITIALISATION
  assign init_write = !init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      init_done_r  <= (init_index_r == LAST_INDEX);
    end
  end

  assign o_init_done = init_done_r;

  // LEDGER READ
  always_comb begin
    if (i_event_s5.kind == EVENT_ORDER) begin
      key_s5.sell  = i_event_s5.sell;
      key_s5.index = {i_event_s5.account[ACCOUNT_W-1:0], i_event_s5.instrument[INSTRUMENT_W-1:0]};
    end else begin
      key_s5.sell = i_s5_report_key.sell;
      key_s5.index = {
        i_s5_report_key.account[ACCOUNT_W-1:0], i_s5_report_key.instrument[INSTRUMENT_W-1:0]
      };
    end
  end

  assign pipeline_read = i_advance && (i_event_s5.kind != EVENT_NONE);
  assign ram_read = pipeline_read || debug_issue;
  assign ram_read_address = pipeline_read ? key_s5.index : debug_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipeline_read_r <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      pipeline_read_r <= pipeline_read;
      if (i_advance) begin
        hold_valid_r <= 1'b0;
      end else if (pipeline_read_r) begin
        hold_valid_r <= 1'b1;
      end
    end
  end

  // The read data lasts one cycle, so a stall right after the read parks it here.
  always_ff @(posedge i_clk) begin
    if (pipeline_read_r && !i_advance) begin
      hold_entry_r <= read_entry;
    end
  end

  // STAGE 6 FORWARDING
  // Older slots are merged here, so the commit stage keeps a 2:1 select. The slot just before the
  // read may write the entry in the read cycle, and the RAM data is X exactly when its history entry
  // matches and wins.
  assign read_data_s6 = hold_valid_r ? hold_entry_r : read_entry;

  always_comb begin
    merged_s6 = read_data_s6;
    for (int slot = HISTORY_DEPTH - 1; slot >= 0; slot--) begin
      if (history_valid_r[slot] && (history_index_r[slot] == key_s6_r.index)) begin
        merged_s6 = history_entry_r[slot];
      end
    end
  end

  assign forward_newest_nxt = commit_write && (key_s6_r.index == key_s7_r.index);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      key_s6_r  <= key_s5;
      key_s7_r  <= key_s6_r;
      data_s7_r <= merged_s6;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_newest_r <= 1'b0;
    end else if (i_advance) begin
      forward_newest_r <= forward_newest_nxt;
    end
  end

  // STAGE 7 FORWARDING
  assign base_entry = forward_newest_r ? history_entry_r[0] : data_s7_r;

  // EXPOSURE CHECKS
  assign is_order = (i_event_s7.kind == EVENT_ORDER);
  assign is_report = (i_event_s7.kind == EVENT_REPORT);

  // The limit is exceeded when position + open buy - long room - 1 is not negative, and likewise
  // open sell - position - short room - 1 on the short side.
  assign position_wide = SUM_W'($signed(base_entry.position));
  assign long_exceeded = sum_is_nonnegative(
      position_wide, SUM_W'(base_entry.open_buy), ~SUM_W'(i_s7_long_room), 1'b0
  );
  assign short_exceeded = sum_is_nonnegative(
      SUM_W'(base_entry.open_sell), ~position_wide, ~SUM_W'(i_s7_short_room), 1'b1
  );

  assign o_s7_saturated = is_order && base_entry.saturated;
  assign o_s7_long_fail = is_order && !key_s7_r.sell && long_exceeded;
  assign o_s7_short_fail = is_order && key_s7_r.sell && short_exceeded;

  // ORDER UPDATE
  assign side_open = key_s7_r.sell ? base_entry.open_sell : base_entry.open_buy;
  assign order_open = open_add(side_open, i_event_s7.quantity);

  always_comb begin
    order_entry = base_entry;
    order_entry.saturated = base_entry.saturated || order_open.clipped;
    if (key_s7_r.sell) begin
      order_entry.open_sell = order_open.value;
    end else begin
      order_entry.open_buy = order_open.value;
    end
  end

  // REPORT UPDATE
  assign open_less_fill = open_subtract(side_open, i_event_s7.quantity);
  assign open_less_leaves = open_subtract(side_open, i_s7_report_leaves);
  assign moved_position = position_move(base_entry.position, i_event_s7.quantity, key_s7_r.sell);
  assign fill_within_leaves = (i_event_s7.quantity <= i_s7_report_leaves);

  always_comb begin
    report_changes = 1'b1;
    report_moves   = 1'b0;
    report_open    = open_less_leaves;
    case (i_event_s7.report_type)
      REPORT_PARTIAL: begin
        report_moves = 1'b1;
        report_open  = fill_within_leaves ? open_less_fill : open_less_leaves;
      end
      REPORT_FILL: begin
        report_moves = 1'b1;
      end
      REPORT_CANCEL, REPORT_REJECT: begin
      end
      default: begin
        report_changes = 1'b0;
      end
    endcase
  end

  always_comb begin
    report_entry = base_entry;
    report_entry.saturated = base_entry.saturated || report_open.clipped ||
        (report_moves && moved_position.clipped);
    if (report_moves) begin
      report_entry.position = moved_position.value;
    end
    if (key_s7_r.sell) begin
      report_entry.open_sell = report_open.value;
    end else begin
      report_entry.open_buy = report_open.value;
    end
  end

  // COMMIT
  // The entry is computed without the verdict, so i_s7_pass only reaches the write and history
  // valid bits.
  assign commit_entry = is_order ? order_entry : report_entry;
  assign commit_write = (is_order && i_s7_pass) || (is_report && i_s7_report_hit && report_changes);
  assign o_saturation_event = i_advance && commit_write && commit_entry.saturated &&
      !base_entry.saturated;

  // HISTORY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else if (i_restore) begin
      history_valid_r <= '0;
    end else if (i_advance) begin
      history_valid_r <= {history_valid_r[HISTORY_DEPTH-2:0], commit_write};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      history_index_r[0] <= key_s7_r.index;
      history_entry_r[0] <= commit_entry;
      for (int slot = 1; slot < HISTORY_DEPTH; slot++) begin
        history_index_r[slot] <= history_index_r[slot-1];
        history_entry_r[slot] <= history_entry_r[slot-1];
      end
    end
  end

  // WRITE PORT
  // A commit is written from history slot 0 in the next cycle, which holds it until then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_advance && commit_write;
    end
  end

  always_comb begin
    if (init_write) begin
      ram_write_address = init_index_r;
      ram_wdata         = '0;
    end else if (i_restore) begin
      ram_write_address = debug_index;
      ram_wdata         = i_restore_entry;
    end else begin
      ram_write_address = history_index_r[0];
      ram_wdata         = history_entry_r[0];
    end
  end

  assign ram_write = init_write || i_restore || write_valid_r;

  // DEBUG READ
  assign debug_index = {i_debug_account[ACCOUNT_W-1:0], i_debug_instrument[INSTRUMENT_W-1:0]};
  assign debug_wanted = i_debug_read || debug_pending_r;
  assign debug_issue = debug_wanted && init_done_r && !pipeline_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_pending_r <= 1'b0;
      debug_read_r    <= 1'b0;
      debug_bypass_r  <= 1'b0;
    end else begin
      debug_pending_r <= debug_wanted && !debug_issue;
      debug_read_r    <= debug_issue;
      debug_bypass_r  <= debug_issue && ram_write && (ram_write_address == debug_index);
    end
  end

  // A debug read that meets a write to its entry takes the write data instead of the X that the RAM
  // returns. Waiting for a cycle without that write could starve behind orders on the same key.
  always_ff @(posedge i_clk) begin
    if (debug_issue) begin
      debug_bypass_entry_r <= ram_wdata;
    end
  end

  assign o_debug_done = debug_read_r;
  assign o_debug_entry = debug_bypass_r ? debug_bypass_entry_r : read_entry;

  // RESTORE
  assign o_restore_ready = init_done_r && !write_valid_r &&
      (i_event_s4.kind == EVENT_NONE) && (i_event_s5.kind == EVENT_NONE) &&
      (i_event_s6.kind == EVENT_NONE) && (i_event_s7.kind == EVENT_NONE);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [HISTORY_DEPTH-1:0] history_valid_last;
  logic forward_newest_last;
  logic base_known;

  always_ff @(posedge i_clk) begin
    history_valid_last  <= history_valid_r;
    forward_newest_last <= forward_newest_r;
  end

  assign base_known = !$isunknown(base_entry);

  read_in_ready_cycle_or_debug :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read |-> (i_advance && !debug_issue) || (debug_issue && !pipeline_read));

  stage7_data_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && (i_event_s6.kind != EVENT_NONE) |-> pipeline_read_r || hold_valid_r);

  history_shifts_on_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_advance && !i_restore |=> history_valid_r == history_valid_last);

  forward_select_holds_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_advance |=> forward_newest_r == forward_newest_last);

  base_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && (is_order || (is_report && i_s7_report_hit)) |-> base_known);

  restore_never_meets_commit_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore |-> !write_valid_r);

  restore_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore |-> $past(o_restore_ready));

  table_idle_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore || write_valid_r || (i_event_s5.kind != EVENT_NONE) || debug_issue |->
      init_done_r);

  one_debug_read_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_debug_read |-> !debug_pending_r);

  saturation_event_in_ready_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_saturation_event |-> i_advance);
`endif

endmodule
