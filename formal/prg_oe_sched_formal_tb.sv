// Random heads, views, verdicts and frame ends through the scheduler harness in Verilator.
module prg_oe_sched_formal_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned CONNECTIONS = 4;
  localparam int unsigned RESET_ODDS = 5000;  // one reset in this many cycles
  localparam int unsigned CLOSE_ODDS = 400;  // per connection and cycle
  localparam int unsigned MIN_EVENTS = 500;
  localparam int unsigned FRAME_SLOTS = 2;  // frames the builder holds between take and end
  localparam int unsigned PHASE_CYCLES = 512;  // every connection keeps asking in a steady phase

  logic                              clk;
  logic                              rst_n;
  msg_head_t                         head             [CONNECTIONS];
  retx_head_t                        retx_head        [CONNECTIONS];
  verdict_state_e                    verdict_state    [   VERDICTS];
  conn_view_t                        conn_view        [CONNECTIONS];
  logic           [ CONNECTIONS-1:0] resend_owed;
  logic           [ CONNECTIONS-1:0] close;
  logic                              end_valid;
  msg_end_t                          msg_end;
  logic                              host_pending;
  logic                              grant_ready;
  logic                              frame_done_valid;
  frame_done_t                       frame_done;
  logic                              grant_valid;
  logic           [DESC_INDEX_W-1:0] next_desc        [CONNECTIONS];
  int unsigned                       conn_grants;
  int unsigned                       blocked_grants;
  int unsigned                       long_waits;
  logic                              steady;

  prg_oe_sched_formal #(
      .CONNECTIONS(CONNECTIONS)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_head            (head),
      .i_retx_head       (retx_head),
      .i_verdict_state   (verdict_state),
      .i_conn_view       (conn_view),
      .i_resend_owed     (resend_owed),
      .i_close           (close),
      .i_end_valid       (end_valid),
      .i_end             (msg_end),
      .i_host_pending    (host_pending),
      .i_grant_ready     (grant_ready),
      .i_frame_done_valid(frame_done_valid),
      .i_frame_done      (frame_done),
      .o_grant_valid     (grant_valid)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // FRAMES ON THE WIRE
  // Taken grants end in order after a random delay, as the frame builder reports them.
  grant_t on_wire[$];
  // A frame end carries no offset or payload sum
  /* verilator lint_off UNUSEDSIGNAL */
  grant_t ending;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      on_wire.delete();
    end else begin
      if (frame_done_valid) begin
        void'(on_wire.pop_front());
      end
      if (grant_valid && grant_ready) begin
        on_wire.push_back(u_harness.grant);
      end
    end
  end

  // STIMULUS
  // Connections close and reopen with a new generation. Each message of a connection has its
  // own descriptor, as in the send buffer's ring.
  initial begin
    rst_n = 1'b0;
    close = '0;
    end_valid = 1'b0;
    msg_end = '0;
    host_pending = 1'b0;
    grant_ready = 1'b0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    conn_grants = 0;
    blocked_grants = 0;
    long_waits = 0;
    steady = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      head[conn] = '0;
      retx_head[conn] = '0;
      conn_view[conn] = '0;
      conn_view[conn].state = CONN_ESTABLISHED;
      conn_view[conn].snd_wnd = 32'h0001_0000;
      next_desc[conn] = '0;
    end
    for (int entry = 0; entry < VERDICTS; entry++) begin
      verdict_state[entry] = VERDICT_FREE;
    end
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        steady = $urandom_range(1) == 0;
      end
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      for (int entry = 0; entry < VERDICTS; entry++) begin
        verdict_state[entry] = verdict_state_e'($urandom_range(3));
      end
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        close[conn] = 1'b0;
        if (conn_view[conn].state == CONN_ESTABLISHED) begin
          if ($urandom_range(CLOSE_ODDS - 1) == 0) begin
            conn_view[conn].state = CONN_CLOSED;
            close[conn] = 1'b1;
          end
        end else if ($urandom_range(15) == 0) begin
          conn_view[conn].state = CONN_ESTABLISHED;
          conn_view[conn].generation = conn_view[conn].generation + 1'b1;
        end
        conn_view[conn].pending_ack = $urandom_range(7) == 0;
        conn_view[conn].probe = $urandom_range(63) == 0;
        conn_view[conn].ack_owed = $urandom_range(15) == 0;
        resend_owed[conn] = !steady && $urandom_range(7) == 0;
        head[conn].valid = $urandom_range(3) != 0;
        head[conn].due = $urandom_range(7) != 0;
        head[conn].complete = $urandom_range(3) != 0;
        head[conn].dropped = $urandom_range(31) == 0;
        head[conn].spec = $urandom_range(1) == 0;
        head[conn].vidx = VERDICT_INDEX_W'($urandom);
        head[conn].length = LENGTH_W'($urandom_range(MAX_MESSAGE_BYTES, 1));
        head[conn].desc = next_desc[conn];
        head[conn].generation = conn_view[conn].generation;
        if (steady) begin
          head[conn].valid    = 1'b1;
          head[conn].due      = 1'b1;
          head[conn].complete = 1'b1;
          head[conn].dropped  = 1'b0;
          head[conn].spec     = 1'b0;
        end
        retx_head[conn].valid = $urandom_range(15) == 0;
        retx_head[conn].desc = next_desc[conn] - 1'b1;
        retx_head[conn].length = LENGTH_W'($urandom_range(MAX_MESSAGE_BYTES, 1));
        retx_head[conn].generation = conn_view[conn].generation;
      end
      end_valid = $urandom_range(3) == 0;
      msg_end.conn = CONN_W'($urandom_range(CONNECTIONS - 1));
      msg_end.ok = $urandom_range(7) != 0;
      host_pending = steady || $urandom_range(3) == 0;
      grant_ready = on_wire.size() < FRAME_SLOTS && $urandom_range(2) != 0;

      // The oldest frame on the wire ends. A good end of a speculative frame needs its pass,
      // and a good message frame starts at snd_nxt.
      frame_done_valid = rst_n && on_wire.size() != 0 && $urandom_range(2) == 0;
      frame_done = '0;
      if (frame_done_valid) begin
        ending = on_wire[0];
        frame_done.kind = ending.kind;
        frame_done.conn = ending.conn;
        frame_done.length = ending.length;
        frame_done.spec = ending.spec;
        frame_done.dropped = ending.dropped;
        frame_done.vidx = ending.vidx;
        frame_done.desc = ending.desc;
        frame_done.ack = ending.ack;
        frame_done.generation = ending.generation;
        frame_done.good = !ending.dropped && !ending.killed && $urandom_range(3) != 0;
        frame_done.late = !frame_done.good && ending.spec && $urandom_range(1) == 0;
        if (ending.kind != FRAME_HOST) begin
          frame_done.stale = ending.killed
              || conn_view[ending.conn[1:0]].generation != ending.generation
              || conn_view[ending.conn[1:0]].state != CONN_ESTABLISHED;
          if (frame_done.good && ending.spec) begin
            verdict_state[ending.vidx] = VERDICT_PASS;
          end
          if (frame_done.good && ending.kind == FRAME_MESSAGE) begin
            conn_view[ending.conn[1:0]].snd_nxt = ending.seq;
          end
        end
      end
      @(negedge clk);
    end

    $display("prg_oe_sched_formal_tb: %0d cycles, %0d connection grants, %0d held back", CYCLES,
             conn_grants, blocked_grants);
    $display("  %0d waits of four grants or more", long_waits);
    if (conn_grants < MIN_EVENTS || blocked_grants < MIN_EVENTS || long_waits < MIN_EVENTS) begin
      $fatal(1, "too few grants, held grants or long waits");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && grant_valid && u_harness.conn_grant) begin
      conn_grants <= conn_grants + 1;
      if (u_harness.grant.kind == FRAME_MESSAGE) begin
        next_desc[u_harness.grant.conn[1:0]] <= u_harness.grant.desc + 1'b1;
      end
    end
    if (rst_n && u_harness.u_sched.load && (u_harness.blocking & u_harness.u_sched.live) != '0) begin
      blocked_grants <= blocked_grants + 1;
    end
    if (rst_n && u_harness.u_sched.load && 32'(u_harness.waited_r[0]) >= 4) begin
      long_waits <= long_waits + 1;
    end
  end

endmodule
