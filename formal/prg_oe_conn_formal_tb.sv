// Random grants, frame ends, ACKs and commands for connection 0 through the table harness.
module prg_oe_conn_formal_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned CONNECTIONS = 4;
  localparam int unsigned RESET_ODDS = 20000;  // one reset in this many cycles
  localparam int unsigned MIN_EVENTS = 1000;

  logic                            clk;
  logic                            rst_n;
  logic                            command_valid;
  conn_command_t                   command;
  timer_config_t                   timer_config;
  logic          [     TIME_W-1:0] time_base;
  conn_setup_t                     conn_setup        [CONNECTIONS];
  logic          [CONNECTIONS-1:0] txbuf_empty;
  msg_head_t                       head              [CONNECTIONS];
  logic                            grant_event_valid;
  grant_event_t                    grant_event;
  logic                            rollback_valid;
  rollback_t                       rollback;
  logic                            frame_done_valid;
  frame_done_t                     frame_done;
  logic                            summary_valid;
  seg_summary_t                    summary;
  logic                            live;
  logic          [      SEQ_W-1:0] unsent;
  logic          [      SEQ_W-1:0] room;
  logic          [      SEQ_W-1:0] length;
  int unsigned                     acks;
  int unsigned                     good_ends;
  int unsigned                     returns;
  logic                            reset_held;

  prg_oe_conn_formal #(
      .CONNECTIONS(CONNECTIONS)
  ) u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_command_valid    (command_valid),
      .i_command          (command),
      .i_timer_config     (timer_config),
      .i_time             (time_base),
      .i_conn_setup       (conn_setup),
      .i_txbuf_empty      (txbuf_empty),
      .i_head             (head),
      .i_grant_event_valid(grant_event_valid),
      .i_grant_event      (grant_event),
      .i_rollback_valid   (rollback_valid),
      .i_rollback         (rollback),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .i_summary_valid    (summary_valid),
      .i_summary          (summary),
      .o_live             (live)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Every event is decided from the table's view in the same cycle, as the scheduler and the
  // frame builder would: grants inside the send buffer, ends and returns inside the granted
  // bytes, and ACKs around snd_una and snd_nxt.
  initial begin
    rst_n = 1'b0;
    command_valid = 1'b0;
    command = '0;
    timer_config = '{timeout: 16'd3, backoff_limit: 4'd3, retry_limit: 4'd6};
    time_base = '0;
    txbuf_empty = '0;
    grant_event_valid = 1'b0;
    grant_event = '0;
    rollback_valid = 1'b0;
    rollback = '0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    summary_valid = 1'b0;
    summary = '0;
    acks = 0;
    good_ends = 0;
    returns = 0;
    reset_held = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_setup[conn] = '0;
      conn_setup[conn].rcv_window = 16'hffff;
      head[conn] = '0;
    end
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // The table's own checks of state changes sample the cycle before, so a reset is held
      // for two cycles
      rst_n = !reset_held && $urandom_range(RESET_ODDS - 1) != 0;
      reset_held = !rst_n && !reset_held;
      time_base = time_base + 1'b1;
      unsent = u_harness.unsent_span;
      room = SEQ_W'(MAX_SEND_BUFFER) - u_harness.granted_span;

      // Commands
      command = '0;
      command_valid = 1'b0;
      if (!live && $urandom_range(7) == 0) begin
        command_valid = 1'b1;
        command.kind = CONN_COMMAND_OPEN;
        command.snd_nxt = ($urandom_range(3) == 0) ? 32'hffff_ff00 : $urandom;
        command.rcv_nxt = $urandom;
        command.snd_window = 16'hffff;
        command.snd_scale = 4'($urandom_range(2));
      end else if (live && $urandom_range(2999) == 0) begin
        command_valid = 1'b1;
        command.kind  = CONN_COMMAND_ABORT;
      end

      // Grants, returns and frame ends of connection 0
      grant_event = '0;
      grant_event_valid = live && $urandom_range(2) == 0;
      length = SEQ_W'($urandom_range(MAX_MESSAGE_BYTES, 1));
      if (length > room) begin
        grant_event_valid = 1'b0;
      end
      grant_event.kind = FRAME_MESSAGE;
      grant_event.length = LENGTH_W'(length);
      frame_done = '0;
      frame_done_valid = 1'b0;
      rollback = '0;
      rollback_valid = 1'b0;
      if (live && unsent != '0 && $urandom_range(1) == 0) begin
        length = SEQ_W'($urandom_range(
                        32'(unsent > SEQ_W'(MAX_MESSAGE_BYTES) ? MAX_MESSAGE_BYTES : unsent), 1));
        case ($urandom_range(
            5
        ))
          0: begin
            rollback_valid  = 1'b1;
            rollback.length = LENGTH_W'(length);
          end
          1: begin
            frame_done_valid = 1'b1;
            frame_done.kind = FRAME_MESSAGE;
            frame_done.length = LENGTH_W'(length);
            frame_done.generation = u_harness.view[0].generation;
          end
          default: begin
            frame_done_valid = 1'b1;
            frame_done.kind = FRAME_MESSAGE;
            frame_done.good = 1'b1;
            frame_done.length = LENGTH_W'(length);
            frame_done.generation = u_harness.view[0].generation;
          end
        endcase
      end

      // ACKs, at most every other cycle
      summary = '0;
      summary_valid = live && !summary_valid && $urandom_range(2) == 0;
      summary.checksum_ok = 1'b1;
      summary.fcs_ok = 1'b1;
      summary.flags[TCP_ACK] = 1'b1;
      summary.seq = u_harness.view[0].rcv_nxt;
      summary.window = 16'hffff;
      summary.ack = u_harness.view[0].snd_una +
          SEQ_W'($urandom_range(32'(u_harness.sent_span) + 16)) - SEQ_W'($urandom_range(8));
      @(negedge clk);
    end

    $display("prg_oe_conn_formal_tb: %0d cycles, %0d advancing ACKs, %0d good frame ends,", CYCLES,
             acks, good_ends);
    $display("  %0d rollbacks and aborted frames", returns);
    if (acks < MIN_EVENTS || good_ends < MIN_EVENTS || returns < MIN_EVENTS) begin
      $fatal(1, "too few ACKs, frame ends or returns");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && live) begin
      if (u_harness.u_conn.late_valid_r && u_harness.u_conn.late_advance_r) begin
        acks <= acks + 1;
      end
      if (u_harness.done_current && frame_done.good) begin
        good_ends <= good_ends + 1;
      end
      if (rollback_valid || u_harness.done_current && !frame_done.good) begin
        returns <= returns + 1;
      end
    end
  end

endmodule
