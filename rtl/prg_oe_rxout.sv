// Receive output: decided byte ranges of stored segments to the app stream, host frames out.
module prg_oe_rxout
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // DECISIONS
    input  logic                              i_decision_valid,
    input  rx_decision_t                      i_decision,
    // APP FIFO
    input  logic                              i_app_fifo_valid,
    input  logic         [        BEAT_W-1:0] i_app_fifo_data,
    input  logic         [    BEAT_BYTES_W:0] i_app_fifo_bytes,
    input  logic                              i_app_fifo_last,
    output logic                              o_app_fifo_pop,
    output logic         [               1:0] o_segments_retired,
    // HOST FIFO
    input  logic                              i_host_fifo_valid,
    input  logic         [        BEAT_W-1:0] i_host_fifo_data,
    input  logic         [    BEAT_BYTES-1:0] i_host_fifo_keep,
    input  logic                              i_host_fifo_last,
    input  logic         [HOST_RX_USER_W-1:0] i_host_fifo_user,
    output logic                              o_host_fifo_pop,
    // APP RECEIVE OUT
    output logic                              o_app_tvalid,
    input  logic                              i_app_tready,
    output logic         [        BEAT_W-1:0] o_app_tdata,
    output logic         [    BEAT_BYTES-1:0] o_app_tkeep,
    output logic                              o_app_tlast,
    output logic         [    APP_USER_W-1:0] o_app_tuser,
    // HOST RECEIVE OUT
    output logic                              o_host_rx_tvalid,
    input  logic                              i_host_rx_tready,
    output logic         [        BEAT_W-1:0] o_host_rx_tdata,
    output logic         [    BEAT_BYTES-1:0] o_host_rx_tkeep,
    output logic                              o_host_rx_tlast,
    output logic         [HOST_RX_USER_W-1:0] o_host_rx_tuser
);

  localparam int unsigned SKIP_WORDS_W = PAYLOAD_LENGTH_W - BEAT_BYTES_W;
  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic [APP_USER_W-1:0] user;
  } app_beat_t;

  typedef struct packed {
    logic [BEAT_W-1:0]         data;
    logic [BEAT_BYTES-1:0]     keep;
    logic                      last;
    logic [HOST_RX_USER_W-1:0] user;
  } host_beat_t;

  // Progress through one stored segment
  typedef struct packed {
    logic [CONN_W-1:0]           conn;
    logic [BEAT_BYTES_W-1:0]     shift;        // byte offset of the range inside its words
    logic [SKIP_WORDS_W-1:0]     skip_words;   // whole words still to drop before the range
    logic [PAYLOAD_LENGTH_W-1:0] left;         // bytes of the range not yet sent
    logic                        carry_valid;
    logic                        flush;        // send the carry alone in the next cycle
    logic                        words_done;   // last word popped, flush still to send
    logic                        deliver;
  } segment_t;

  function automatic logic [BEAT_BYTES-1:0] first_bytes(input logic [BEAT_BYTES_W:0] count);
    logic [BEAT_BYTES-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[index] = 32'(count) > index;
    end
    return mask;
  endfunction

  function automatic logic [BEAT_W-1:0] byte_bits(input logic [BEAT_BYTES-1:0] mask);
    logic [BEAT_W-1:0] bits;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      bits[8*index+:8] = {8{mask[index]}};
    end
    return bits;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] keep_of(input logic [PAYLOAD_LENGTH_W-1:0] left);
    return (32'(left) >= BEAT_BYTES) ? '1 : first_bytes(left[BEAT_BYTES_W:0]);
  endfunction

  function automatic segment_t segment_start(input rx_decision_t decision);
    segment_t segment;
    segment.conn        = decision.conn;
    segment.shift       = decision.skip[BEAT_BYTES_W-1:0];
    segment.skip_words  = decision.skip[PAYLOAD_LENGTH_W-1:BEAT_BYTES_W];
    segment.left        = decision.deliver ? decision.bytes : '0;
    segment.carry_valid = 1'b0;
    segment.flush       = 1'b0;
    segment.words_done  = 1'b0;
    segment.deliver     = decision.deliver;
    return segment;
  endfunction

  // DECISION QUEUE
  // A decision that finds the output idle starts at once and never enters the queue.
  // Otherwise it waits here, so the queue is empty whenever no segment is active.
  logic                                         queue_push;
  logic                                         queue_pop;
  logic                                         queue_empty;
  rx_decision_t                                 queue_head;
  logic                                         unused_queue_full;
  logic         [$clog2(APP_FIFO_FRAMES+1)-1:0] queue_count;

  prg_fifo #(
      .DEPTH(APP_FIFO_FRAMES),
      .WIDTH($bits(rx_decision_t))
  ) u_decisions (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_decision),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_full (unused_queue_full),
      .o_count(queue_count)
  );

  // CURRENT SEGMENT
  // An idle output takes a new decision in its arrival cycle, and when the range starts on
  // a word boundary it sends the first beat from the head word in that same cycle.
  logic                         active_r;
  segment_t                     segment_r;
  segment_t                     current;
  segment_t                     progress;
  logic                         start;
  logic                         work;
  logic      [      BEAT_W-1:0] carry_r;
  logic      [      BEAT_W-1:0] rotated;
  logic      [  BEAT_BYTES-1:0] from_carry;
  logic      [  BEAT_BYTES_W:0] carry_bytes;
  logic      [BEAT_BYTES_W-1:0] data_shift;
  logic                         out_room;
  logic                         emit;
  app_beat_t                    emit_beat;
  logic                         word_pop;
  logic                         segment_end;
  logic                         carry_load;

  assign start = !active_r && i_decision_valid;
  assign current = active_r ? segment_r : segment_start(i_decision);
  assign work = active_r || (start && i_decision.skip[BEAT_BYTES_W-1:0] == '0);

  // The rotation is driven from registers only: a segment starting in its arrival cycle has
  // no shift, and one with a shift waits a cycle
  assign data_shift = active_r ? segment_r.shift : '0;
  assign rotated = BEAT_W'({i_app_fifo_data, i_app_fifo_data} >> (8 * data_shift));
  assign carry_bytes = (BEAT_BYTES_W + 1)'(BEAT_BYTES) - (BEAT_BYTES_W + 1)'(data_shift);
  assign from_carry = first_bytes(carry_bytes);

  always_comb begin
    progress       = current;
    emit           = 1'b0;
    emit_beat.data = rotated;
    emit_beat.keep = '1;
    emit_beat.last = 1'b0;
    emit_beat.user = APP_USER_W'(current.conn) << APP_USER_CONN_LSB;
    word_pop       = 1'b0;
    carry_load     = 1'b0;
    segment_end    = 1'b0;

    if (!work) begin
      // nothing to do
    end else if (current.flush) begin
      emit           = 1'b1;
      emit_beat.data = carry_r;
      emit_beat.keep = keep_of(current.left);
      emit_beat.last = 1'b1;
      if (out_room) begin
        progress.left        = '0;
        progress.flush       = 1'b0;
        progress.carry_valid = 1'b0;
        segment_end          = current.words_done;
      end
    end else if (i_app_fifo_valid) begin
      if (current.skip_words != '0) begin
        progress.skip_words = current.skip_words - 1'b1;
      end else if (current.left != '0 && current.carry_valid) begin
        // Carry bytes first, then the head of this word; the rest of this word is carried
        emit           = 1'b1;
        emit_beat.data = (carry_r & byte_bits(from_carry)) | (rotated & ~byte_bits(from_carry));
        carry_load     = 1'b1;
        if (32'(current.left) <= BEAT_BYTES) begin
          emit_beat.keep       = first_bytes(current.left[BEAT_BYTES_W:0]);
          emit_beat.last       = 1'b1;
          progress.left        = '0;
          progress.carry_valid = 1'b0;
        end else begin
          progress.left  = current.left - PAYLOAD_LENGTH_W'(BEAT_BYTES);
          progress.flush = 32'(progress.left) <= 32'(carry_bytes) || i_app_fifo_last;
          emit_beat.last = 1'b0;
        end
      end else if (current.left != '0 && 32'(current.left) <= 32'(carry_bytes)) begin
        emit           = 1'b1;
        emit_beat.keep = first_bytes(current.left[BEAT_BYTES_W:0]);
        emit_beat.last = 1'b1;
        progress.left  = '0;
      end else if (current.left != '0 && data_shift == '0) begin
        // A word wholly inside the range; a segment whose data runs out still ends its packet
        emit           = 1'b1;
        emit_beat.last = i_app_fifo_last;
        progress.left  = current.left - PAYLOAD_LENGTH_W'(BEAT_BYTES);
      end else if (current.left != '0) begin
        carry_load           = 1'b1;
        progress.carry_valid = 1'b1;
        progress.flush       = i_app_fifo_last;
      end

      word_pop = !emit || out_room;
      if (!word_pop) begin
        progress   = current;
        carry_load = 1'b0;
      end else if (i_app_fifo_last) begin
        progress.words_done = 1'b1;
        segment_end         = !progress.flush;
      end
    end
  end

  assign o_app_fifo_pop = word_pop;

  // A delivered segment retires when its last beat leaves, a discarded one when its last
  // word is popped, so rxparse counts the segments of the output stage as held. The two
  // can fall in one cycle.
  assign o_segments_retired = 2'(o_app_tvalid && i_app_tready && o_app_tlast)
      + 2'(segment_end && !current.deliver);

  // Next segment: the queue head first, else a decision arriving now
  assign queue_pop = segment_end && !queue_empty;
  assign queue_push = i_decision_valid && active_r && !(segment_end && queue_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (segment_end) begin
      active_r <= !queue_empty || (i_decision_valid && active_r);
    end else begin
      active_r <= active_r || start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_r <= '0;
    end else if (segment_end && !queue_empty) begin
      segment_r <= segment_start(queue_head);
    end else if (segment_end) begin
      segment_r <= segment_start(i_decision);
    end else begin
      segment_r <= progress;
    end
  end

  always_ff @(posedge i_clk) begin
    if (carry_load) begin
      carry_r <= rotated;
    end
  end

  // APP OUTPUT
  logic                                app_empty;
  logic                                app_full;
  app_beat_t                           app_out;
  logic      [$clog2(OUT_DEPTH+1)-1:0] unused_app_count;

  assign out_room = !app_full;

  prg_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(app_beat_t))
  ) u_app_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (emit && out_room),
      .i_data (emit_beat),
      .i_pop  (o_app_tvalid && i_app_tready),
      .o_data (app_out),
      .o_empty(app_empty),
      .o_full (app_full),
      .o_count(unused_app_count)
  );

  assign o_app_tvalid = !app_empty && i_rst_n;
  assign o_app_tdata  = app_out.data;
  assign o_app_tkeep  = app_out.keep;
  assign o_app_tlast  = app_out.last;
  assign o_app_tuser  = app_out.user;

  // HOST OUTPUT
  host_beat_t                           host_in;
  host_beat_t                           host_out;
  logic                                 host_empty;
  logic                                 host_full;
  logic       [$clog2(OUT_DEPTH+1)-1:0] unused_host_count;

  assign host_in.data    = i_host_fifo_data;
  assign host_in.keep    = i_host_fifo_keep;
  assign host_in.last    = i_host_fifo_last;
  assign host_in.user    = i_host_fifo_user;
  assign o_host_fifo_pop = i_host_fifo_valid && !host_full;

  prg_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(host_beat_t))
  ) u_host_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (o_host_fifo_pop),
      .i_data (host_in),
      .i_pop  (o_host_rx_tvalid && i_host_rx_tready),
      .o_data (host_out),
      .o_empty(host_empty),
      .o_full (host_full),
      .o_count(unused_host_count)
  );

  assign o_host_rx_tvalid = !host_empty && i_rst_n;
  assign o_host_rx_tdata  = host_out.data;
  assign o_host_rx_tkeep  = host_out.keep;
  assign o_host_rx_tlast  = host_out.last;
  assign o_host_rx_tuser  = host_out.user;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic app_stall;
  logic host_stall;

  assign app_stall  = o_app_tvalid && !i_app_tready;
  assign host_stall = o_host_rx_tvalid && !i_host_rx_tready;

  app_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_stall |=> o_app_tvalid && $stable(
      {o_app_tdata, o_app_tkeep, o_app_tlast, o_app_tuser}
  ));

  host_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_stall |=> o_host_rx_tvalid && $stable(
      {o_host_rx_tdata, o_host_rx_tkeep, o_host_rx_tlast, o_host_rx_tuser}
  ));

  host_marks_only_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_rx_tvalid && !o_host_rx_tlast |-> o_host_rx_tuser == '0);

  host_cut_frame_without_fcs_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_rx_tvalid && o_host_rx_tuser[HOST_RX_USER_CUT]
      |-> !o_host_rx_tuser[HOST_RX_USER_BAD_FCS]);

  app_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_app_tvalid |-> o_app_tkeep != '0 && ((o_app_tkeep + 1'b1) & o_app_tkeep) == '0);

  app_keep_full_inside_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_app_tvalid && !o_app_tlast |-> o_app_tkeep == '1);

  decision_connection_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decision_valid |-> 32'(i_decision.conn) < CONNECTIONS);

  idle_means_no_queued_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> queue_empty);

  decision_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> 32'(queue_count) < APP_FIFO_FRAMES || queue_pop);

  // The range of a decision must lie inside the segment's stored bytes
  range_inside_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) segment_end |-> progress.left == '0);

  word_bytes_cover_emitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_pop && emit && data_shift == '0 && !current.flush
      |-> 32'($countones(
      emit_beat.keep
  )) <= 32'(i_app_fifo_bytes));
`endif

endmodule
