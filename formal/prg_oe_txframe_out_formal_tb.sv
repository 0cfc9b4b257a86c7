// Random frames, verdicts, closes and MAC stalls through the frame output harness in Verilator.
module prg_oe_txframe_out_formal_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned CONNECTIONS = 4;
  localparam int unsigned RESET_ODDS = 5000;  // one reset in this many cycles
  localparam int unsigned MAX_BEATS = 6;
  localparam int unsigned MIN_FRAMES = 1000;

  logic                             clk;
  logic                             rst_n;
  logic                             beat_valid;
  logic           [     BEAT_W-1:0] beat_data;
  logic           [ BEAT_BYTES-1:0] beat_keep;
  logic                             beat_last;
  logic                             mark_forced;
  logic                             mark_verdict;
  logic           [CONNECTIONS-1:0] kill_select;
  logic           [CONNECTIONS-1:0] close;
  frame_done_t                      frame;
  verdict_state_e                   verdict_state [VERDICTS];
  logic                             mac_tready;
  logic                             mac_tvalid;
  logic                             mac_tlast;
  logic                             mac_tuser;
  int unsigned                      beats_left;
  int unsigned                      stall_odds;
  int unsigned                      good_frames;
  int unsigned                      marked_frames;
  int unsigned                      late_frames;
  int unsigned                      held_marks;

  prg_oe_txframe_out_formal #(
      .CONNECTIONS(CONNECTIONS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_beat_valid   (beat_valid),
      .i_beat_data    (beat_data),
      .i_beat_keep    (beat_keep),
      .i_beat_last    (beat_last),
      .i_mark_forced  (mark_forced),
      .i_mark_verdict (mark_verdict),
      .i_kill_select  (kill_select),
      .i_close        (close),
      .i_close_now    ('0),
      .i_frame        (frame),
      .i_verdict_state(verdict_state),
      .i_mac_tx_tready(mac_tready),
      .o_mac_tx_tvalid(mac_tvalid),
      .o_mac_tx_tlast (mac_tlast),
      .o_mac_tx_tuser (mac_tuser)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // The builder offers every beat of a frame back to back once it has started, and pauses
  // only between frames. Verdicts change at random around each last beat.
  initial begin
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat_data = '0;
    beat_keep = '1;
    beat_last = 1'b0;
    mark_forced = 1'b0;
    mark_verdict = 1'b0;
    kill_select = '0;
    close = '0;
    frame = '0;
    mac_tready = 1'b0;
    beats_left = 0;
    stall_odds = 1;
    good_frames = 0;
    marked_frames = 0;
    late_frames = 0;
    held_marks = 0;
    for (int entry = 0; entry < VERDICTS; entry++) begin
      verdict_state[entry] = VERDICT_FREE;
    end
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 256 == 0) begin
        stall_odds = $urandom_range(3);
      end
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      if (beats_left == 0) begin
        beat_valid = $urandom_range(3) != 0;
        if (beat_valid) begin
          beats_left = $urandom_range(MAX_BEATS, 1);
          frame = frame_done_t'({$urandom, $urandom, $urandom});
          frame.vidx = VERDICT_INDEX_W'($urandom_range(3));
          mark_forced = $urandom_range(7) == 0;
          mark_verdict = $urandom_range(1) == 0;
          kill_select = (frame.kind == FRAME_HOST) ? '0 : CONNECTIONS'(1) << frame.conn[1:0];
        end
      end
      beat_last = beats_left == 1;
      beat_data = {$urandom, $urandom, $urandom, $urandom};
      beat_keep = beat_last ? BEAT_BYTES'((1 << $urandom_range(BEAT_BYTES, 1)) - 1) : '1;
      for (int entry = 0; entry < 4; entry++) begin
        if ($urandom_range(3) == 0) begin
          verdict_state[entry] = verdict_state_e'($urandom_range(3));
        end
      end
      close = ($urandom_range(15) == 0) ? CONNECTIONS'(1) << $urandom_range(CONNECTIONS - 1) : '0;
      mac_tready = $urandom_range(stall_odds) == 0;
      @(posedge clk);
      if (!rst_n) begin
        beats_left = 0;
      end else if (u_harness.advance && beats_left != 0) begin
        beats_left = beats_left - 1;
      end
      @(negedge clk);
    end

    $display("prg_oe_txframe_out_formal_tb: %0d cycles, %0d good frames, %0d marked, %0d late",
             CYCLES, good_frames, marked_frames, late_frames);
    $display("  %0d cycles of a marked last beat held by the MAC", held_marks);
    if (good_frames < MIN_FRAMES || marked_frames < MIN_FRAMES || late_frames < MIN_FRAMES
        || held_marks < MIN_FRAMES) begin
      $fatal(1, "too few good, marked or late frames, or held marks");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && mac_tvalid && mac_tlast && mac_tuser && !mac_tready) begin
      held_marks <= held_marks + 1;
    end
    if (rst_n && u_harness.done_valid) begin
      if (u_harness.done.good) begin
        good_frames <= good_frames + 1;
      end else begin
        marked_frames <= marked_frames + 1;
      end
      if (u_harness.done.late) begin
        late_frames <= late_frames + 1;
      end
    end
  end

endmodule
