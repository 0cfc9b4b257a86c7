// Random messages, verdicts and closes through the verdict queue harness in Verilator.
module prg_oe_txin_formal_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned CONNECTIONS = 4;
  localparam int unsigned RESET_ODDS = 20000;  // one reset in this many cycles
  localparam int unsigned PHASE_CYCLES = 1024;  // verdicts are withheld in some phases
  localparam int unsigned MIN_EVENTS = 500;

  logic                           clk;
  logic                           rst_n;
  logic                           msg_tvalid;
  logic        [      BEAT_W-1:0] msg_tdata;
  logic                           msg_tlast;
  logic        [  MSG_USER_W-1:0] msg_tuser;
  logic                           verdict_valid;
  logic                           verdict_pass;
  logic        [ CONNECTIONS-1:0] conn_ready;
  logic        [ CONNECTIONS-1:0] conn_established;
  logic        [GENERATION_W-1:0] generation       [CONNECTIONS];
  logic        [ CONNECTIONS-1:0] close;
  frame_done_t                    frame_done;
  discard_t                       discard;
  logic                           track;
  logic                           msg_tready;
  logic                           verdict_ready;
  int unsigned                    beats_left;
  logic                           withhold;
  int unsigned                    decided;
  int unsigned                    freed;
  int unsigned                    full_cycles;

  prg_oe_txin_formal #(
      .CONNECTIONS(CONNECTIONS)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_msg_tvalid      (msg_tvalid),
      .i_msg_tdata       (msg_tdata),
      .i_msg_tlast       (msg_tlast),
      .i_msg_tuser       (msg_tuser),
      .i_verdict_valid   (verdict_valid),
      .i_verdict_pass    (verdict_pass),
      .i_conn_ready      (conn_ready),
      .i_conn_established(conn_established),
      .i_generation      (generation),
      .i_close           (close),
      .i_time            (16'd0),
      .i_verdict_latency (8'd12),
      .i_frame_done_valid(1'b0),
      .i_frame_done      (frame_done),
      .i_discard_valid   (1'b0),
      .i_discard         (discard),
      .i_track           (track),
      .o_msg_tready      (msg_tready),
      .o_verdict_ready   (verdict_ready)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Messages are mostly one or two beats, so that first beats come often, and some end early
  // or late or pause. Closes free the entries whose verdicts have arrived.
  initial begin
    rst_n = 1'b0;
    msg_tvalid = 1'b0;
    msg_tdata = '0;
    msg_tlast = 1'b0;
    msg_tuser = '0;
    verdict_valid = 1'b0;
    verdict_pass = 1'b0;
    conn_ready = '1;
    conn_established = '1;
    close = '0;
    frame_done = '0;
    discard = '0;
    track = 1'b0;
    beats_left = 0;
    withhold = 1'b0;
    decided = 0;
    freed = 0;
    full_cycles = 0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      generation[conn] = '0;
    end
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        withhold = $urandom_range(2) == 0;
      end
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      msg_tvalid = $urandom_range(7) != 0;
      msg_tdata = {$urandom, $urandom, $urandom, $urandom};
      if (beats_left == 0) begin
        msg_tuser = MSG_USER_W'($urandom);
        msg_tuser[MSG_USER_LENGTH_LSB+:LENGTH_W] = LENGTH_W'($urandom_range(40, 1));
        msg_tuser[MSG_USER_CONN_LSB+:CONN_W] = CONN_W'($urandom_range(CONNECTIONS));
        msg_tuser[MSG_USER_SPEC_BIT] = $urandom_range(3) != 0;
        beats_left = $urandom_range(3, 1);
      end
      msg_tlast = beats_left == 1;
      verdict_valid = !withhold && $urandom_range(2) == 0;
      verdict_pass = $urandom_range(1) == 0;
      conn_ready = CONNECTIONS'($urandom) | CONNECTIONS'($urandom);
      conn_established = conn_ready | CONNECTIONS'($urandom);
      close = ($urandom_range(7) == 0) ? CONNECTIONS'(1) << $urandom_range(CONNECTIONS - 1) : '0;
      for (int conn = 0; conn < CONNECTIONS; conn++) begin
        if (close[conn] && $urandom_range(1) == 0) begin
          generation[conn] = generation[conn] + 1'b1;
        end
      end
      track = $urandom_range(3) == 0;
      @(posedge clk);
      if (!rst_n) begin
        beats_left = 0;
      end else if (msg_tvalid && msg_tready) begin
        beats_left = beats_left - 1;
      end
      @(negedge clk);
    end

    $display("prg_oe_txin_formal_tb: %0d cycles, %0d tracked verdicts, %0d tracked entries freed",
             CYCLES, decided, freed);
    $display("  %0d cycles with the verdict queue full", full_cycles);
    if (decided < MIN_EVENTS || freed < MIN_EVENTS || full_cycles < MIN_EVENTS) begin
      $fatal(1, "too few tracked verdicts, freed entries or full cycles");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && u_harness.tracked_verdict) begin
      decided <= decided + 1;
    end
    if (rst_n && u_harness.tracked_freed) begin
      freed <= freed + 1;
    end
    if (rst_n && 32'(u_harness.owed_r) == VERDICTS && verdict_ready) begin
      full_cycles <= full_cycles + 1;
    end
  end

endmodule
