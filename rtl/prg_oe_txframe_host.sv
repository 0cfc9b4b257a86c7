// Host transmit buffer: whole frames from software, read ahead in order for the frame builder.
module prg_oe_txframe_host
  import prg_oe_pkg::*;
#(
    parameter  int unsigned WORDS   = HOST_TX_WORDS,
    parameter  int unsigned FRAMES  = 8,
    parameter  int unsigned LONGEST = MAX_FRAME_BEATS,  // beats of a frame that is sent
    localparam int unsigned ADDR_W  = $clog2(WORDS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // HOST TRANSMIT IN
    input  logic                  i_host_tx_tvalid,
    output logic                  o_host_tx_tready,
    input  logic [    BEAT_W-1:0] i_host_tx_tdata,
    input  logic [BEAT_BYTES-1:0] i_host_tx_tkeep,
    input  logic                  i_host_tx_tlast,
    output logic                  o_discard,         // a frame over LONGEST beats ended
    // FRAMES
    output logic                  o_pending,
    output logic [    ADDR_W-1:0] o_last_beat,       // of the oldest frame not yet taken
    input  logic                  i_take,
    // BEATS
    output logic                  o_beat_valid,
    output logic [    BEAT_W-1:0] o_beat_data,
    output logic [BEAT_BYTES-1:0] o_beat_keep,
    input  logic                  i_beat_pop
);

  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned WORD_W = BEAT_W + BEAT_BYTES;
  localparam int unsigned STAGE_DEPTH = 3;  // covers the RAM latency at one beat per cycle
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAMES + 1);

  // WRITE SIDE
  logic [        PTR_W-1:0] write_ptr_r;
  logic [        PTR_W-1:0] commit_ptr_r;
  logic [        PTR_W-1:0] read_ptr_r;
  logic [         ADDR_W:0] used_r;  // words between the read and write pointers
  logic [         ADDR_W:0] frame_words_r;
  logic                     discard_r;
  logic                     discard_end_r;
  logic                     ready_r;

  logic                     beat_in;
  logic                     overlong;
  logic                     write;
  logic                     commit;
  logic                     drop;
  logic                     fetch;
  logic [FRAME_COUNT_W-1:0] frame_count;

  logic [        PTR_W-1:0] write_ptr_nxt;
  logic [         ADDR_W:0] used_nxt;
  logic [         ADDR_W:0] frame_words_nxt;
  logic                     discard_nxt;
  logic                     frame_full_nxt;
  logic                     buffer_full_nxt;
  logic                     frames_full_nxt;

  assign o_host_tx_tready = ready_r && i_rst_n;

  // A beat that would make the frame longer than LONGEST starts the discard, which runs to tlast.
  // The frame's words are given back at once by moving the write pointer to the commit.
  always_comb begin
    beat_in = i_host_tx_tvalid && o_host_tx_tready;
    overlong = frame_words_r == (ADDR_W + 1)'(LONGEST);
    write = beat_in && !discard_r && !overlong;
    commit = write && i_host_tx_tlast;
    drop = beat_in && !discard_r && overlong;

    write_ptr_nxt = write_ptr_r;
    used_nxt = used_r - (ADDR_W + 1)'(fetch);
    if (drop) begin
      write_ptr_nxt = commit_ptr_r;
      used_nxt = used_r - frame_words_r - (ADDR_W + 1)'(fetch);
    end else if (write) begin
      write_ptr_nxt = write_ptr_r + 1'b1;
      used_nxt = used_r + (ADDR_W + 1)'(!fetch);
    end

    frame_words_nxt = frame_words_r;
    if (commit || drop) begin
      frame_words_nxt = '0;
    end else if (write) begin
      frame_words_nxt = frame_words_r + 1'b1;
    end

    discard_nxt = discard_r;
    if (drop) begin
      discard_nxt = !i_host_tx_tlast;
    end else if (beat_in && i_host_tx_tlast) begin
      discard_nxt = 1'b0;
    end

    // The ready register is formed from comparisons of registers, so the input handshake only
    // selects among them. A frame that has reached LONGEST keeps tready high so that its next
    // beat can be seen and dropped.
    frame_full_nxt = !commit && !drop
        && (write ? frame_words_r == (ADDR_W + 1)'(LONGEST - 1) : overlong);
    buffer_full_nxt = !drop
        && ((used_r == (ADDR_W + 1)'(WORDS) && write == fetch)
            || (used_r == (ADDR_W + 1)'(WORDS - 1) && write && !fetch));
    frames_full_nxt = (frame_count == FRAME_COUNT_W'(FRAMES) && commit == i_take)
        || (frame_count == FRAME_COUNT_W'(FRAMES - 1) && commit && !i_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r   <= '0;
      commit_ptr_r  <= '0;
      read_ptr_r    <= '0;
      used_r        <= '0;
      frame_words_r <= '0;
      discard_r     <= 1'b0;
      discard_end_r <= 1'b0;
      ready_r       <= 1'b1;
      o_pending     <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      commit_ptr_r <= commit ? write_ptr_r + 1'b1 : commit_ptr_r;
      read_ptr_r <= read_ptr_r + PTR_W'(fetch);
      used_r <= used_nxt;
      frame_words_r <= frame_words_nxt;
      discard_r <= discard_nxt;
      discard_end_r <= beat_in && i_host_tx_tlast && (discard_r || drop);
      ready_r <= discard_nxt || frame_full_nxt || (!buffer_full_nxt && !frames_full_nxt);
      o_pending     <= commit || frame_count > FRAME_COUNT_W'(1)
          || (frame_count == FRAME_COUNT_W'(1) && !i_take);
    end
  end

  assign o_discard = discard_end_r;

  // FRAME LENGTHS
  logic frames_empty;
  logic frames_full;

  prg_fifo #(
      .DEPTH(FRAMES),
      .WIDTH(ADDR_W)
  ) u_frames (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (commit),
      .i_data (frame_words_r[ADDR_W-1:0]),
      .i_pop  (i_take),
      .o_data (o_last_beat),
      .o_empty(frames_empty),
      .o_full (frames_full),
      .o_count(frame_count)
  );

  // BUFFER
  logic [WORD_W-1:0] read_word;

  prg_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_read         (fetch),
      .i_read_address (read_ptr_r[ADDR_W-1:0]),
      .o_rdata        (read_word),
      .i_write        (write),
      .i_write_address(write_ptr_r[ADDR_W-1:0]),
      .i_wdata        ({i_host_tx_tkeep, i_host_tx_tdata})
  );

  // READ AHEAD
  // Committed words are read into a short queue ahead of any grant, so a host frame can start
  // two cycles after its grant like every other frame.
  logic                     fetch_pipe_r;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic                     stage_empty;
  logic                     stage_full;
  logic [       WORD_W-1:0] stage_word;

  assign fetch = read_ptr_r != commit_ptr_r
      && (3'(stage_count) + 3'(fetch_pipe_r)) < 3'(STAGE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pipe_r <= 1'b0;
    end else begin
      fetch_pipe_r <= fetch;
    end
  end

  prg_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(WORD_W)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fetch_pipe_r),
      .i_data (read_word),
      .i_pop  (i_beat_pop),
      .o_data (stage_word),
      .o_empty(stage_empty),
      .o_full (stage_full),
      .o_count(stage_count)
  );

  assign o_beat_valid = !stage_empty;
  assign o_beat_data  = stage_word[BEAT_W-1:0];
  assign o_beat_keep  = stage_word[WORD_W-1:BEAT_W];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Host frames are sent byte for byte, so their tkeep must already have the MAC's form
  host_keep_from_byte_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_in |-> i_host_tx_tkeep[0] && ((i_host_tx_tkeep & (i_host_tx_tkeep + 1'b1)) == '0)
      && (i_host_tx_tlast || &i_host_tx_tkeep));

  take_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !frames_empty);

  pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> o_beat_valid);

  no_commit_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !frames_full || i_take);

  stage_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pipe_r |-> !stage_full);

  buffer_never_overruns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r <= (ADDR_W + 1)'(WORDS) && PTR_W'(write_ptr_r - read_ptr_r) == PTR_W'(used_r));

  discard_gives_words_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_end_r |-> write_ptr_r == commit_ptr_r && frame_words_r == '0 && !discard_r);

  frame_within_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_words_r <= (ADDR_W + 1)'(LONGEST));

  committed_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(commit_ptr_r - read_ptr_r) <= PTR_W'(write_ptr_r - read_ptr_r));
`endif

endmodule
