// Cover points of the order-entry engine, bound into prg_oe_top in coverage builds.
// The points read a few fields of whole structs and of the captured write data.
/* verilator lint_off UNUSEDSIGNAL */
module prg_oe_cover
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_msg_tvalid,
    input logic                              o_msg_tready,
    input logic                              i_msg_tlast,
    input logic            [ MSG_USER_W-1:0] i_msg_tuser,
    input logic                              i_verdict_valid,
    input logic                              o_verdict_ready,
    input logic                              i_verdict_pass,
    input logic                              o_mac_tx_tvalid,
    input logic                              i_csr_awvalid,
    input logic                              o_csr_awready,
    input logic            [ CSR_ADDR_W-1:0] i_csr_awaddr,
    input logic                              i_csr_wvalid,
    input logic                              o_csr_wready,
    input logic            [ CSR_DATA_W-1:0] i_csr_wdata,
    input logic                              o_csr_bvalid,
    input logic                              i_csr_bready,
    input logic            [            1:0] o_csr_bresp,
    input logic            [     TIME_W-1:0] time_count,
    input conn_view_t                        conn_view        [CONNECTIONS],
    input logic            [CONNECTIONS-1:0] conn_room,
    input logic            [CONNECTIONS-1:0] conn_established,
    input logic            [CONNECTIONS-1:0] conn_live,
    input logic                              command_valid,
    input conn_command_t                     command,
    input logic            [CONNECTIONS-1:0] close,
    input close_reason_e                     close_reason     [CONNECTIONS],
    input retx_head_t                        retx_head        [CONNECTIONS],
    input verdict_state_e                    verdict_state    [   VERDICTS],
    input logic                              grant_valid,
    input grant_t                            grant,
    input logic                              grant_ready,
    input logic                              grant_event_valid,
    input grant_event_t                      grant_event,
    input logic                              frame_done_valid,
    input frame_done_t                       frame_done,
    input logic                              summary_valid,
    input seg_summary_t                      summary,
    input txin_events_t                      txin_events,
    input rxparse_events_t                   rxparse_events,
    input conn_events_t                      conn_events
);

  localparam int unsigned CONN_BITS = $clog2(CONNECTIONS);
  localparam int unsigned OUTSTANDING_W = VERDICT_INDEX_W + 1;
  localparam logic [3:0] OPCODE_OPEN = 4'd1;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [CONNECTIONS-1:0] conn_mask_t;

  // MESSAGE INPUT
  // Verdicts bind in order to speculative first beats, so a ring of their connections and
  // cycles tells which message each verdict decides.
  logic                       msg_take;
  logic                       first_beat;
  logic                       in_message_r;
  logic [         CONN_W-1:0] message_conn_r;
  logic [         CONN_W-1:0] first_conn;
  logic                       verdict_take;
  logic [         CONN_W-1:0] bound_conn     [VERDICTS];
  logic [         TIME_W-1:0] bound_time     [VERDICTS];
  logic [VERDICT_INDEX_W-1:0] verdict_head;
  logic [VERDICT_INDEX_W-1:0] verdict_tail;
  logic [  OUTSTANDING_W-1:0] outstanding;

  assign msg_take = i_msg_tvalid && o_msg_tready;
  assign first_beat = msg_take && !in_message_r;
  assign first_conn = i_msg_tuser[MSG_USER_CONN_LSB+:CONN_W];
  assign verdict_take = i_verdict_valid && o_verdict_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= 1'b0;
      message_conn_r <= '0;
      verdict_head <= '0;
      verdict_tail <= '0;
      outstanding <= '0;
    end else begin
      if (msg_take) begin
        in_message_r <= !i_msg_tlast;
      end
      if (first_beat) begin
        message_conn_r <= first_conn;
      end
      if (first_beat && i_msg_tuser[MSG_USER_SPEC_BIT]) begin
        bound_conn[verdict_head] <= first_conn;
        bound_time[verdict_head] <= time_count;
        verdict_head <= verdict_head + 1'b1;
      end
      if (verdict_take) begin
        verdict_tail <= verdict_tail + 1'b1;
      end
      outstanding <= outstanding + OUTSTANDING_W'(first_beat && i_msg_tuser[MSG_USER_SPEC_BIT])
          - OUTSTANDING_W'(verdict_take);
    end
  end

  // FRAMES IN FLIGHT
  // Granted frames of each connection that have not reported their end
  logic [3:0] in_flight_r[CONNECTIONS];

  always_ff @(posedge i_clk) begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      if (!i_rst_n) begin
        in_flight_r[conn] <= '0;
      end else begin
        in_flight_r[conn] <= in_flight_r[conn]
            + 4'(grant_valid && grant_ready && grant.kind != FRAME_HOST && grant.conn == CONN_W'(conn))
            - 4'(frame_done_valid && frame_done.kind != FRAME_HOST && frame_done.conn == CONN_W'(conn));
      end
    end
  end

  // REGISTER WRITES
  logic [CSR_ADDR_W-1:0] write_addr_r;
  logic [CSR_DATA_W-1:0] write_data_r;
  logic                  response_seen_r;

  always_ff @(posedge i_clk) begin
    if (i_csr_awvalid && o_csr_awready) begin
      write_addr_r <= i_csr_awaddr;
    end
    if (i_csr_wvalid && o_csr_wready) begin
      write_data_r <= i_csr_wdata;
    end
    response_seen_r <= i_rst_n && o_csr_bvalid && !i_csr_bready;
  end

  // TIMER TICKS
  // Connection c has its tick when the time's low TICK_W bits equal c, and its timer expires at a
  // tick with one tick left.
  conn_mask_t tick;

  assign tick = time_count[TICK_W-1:CONN_BITS] == '0 ? CONNECTIONS'(1) << time_count[CONN_BITS-1:0] : '0;

  // STATE ONE CYCLE BACK
  // A field that differs from its copy here was written in the previous cycle, so every other
  // event is delayed by one cycle to meet it.
  logic         [      SEQ_W-1:0] snd_una_r           [CONNECTIONS];
  logic         [      SEQ_W-1:0] rcv_nxt_r           [CONNECTIONS];
  logic         [DUP_COUNT_W-1:0] dup_count_r         [CONNECTIONS];
  logic         [    TIMER_W-1:0] timer_ticks_r       [CONNECTIONS];
  logic                           timer_running_r     [CONNECTIONS];
  logic                           go_back_r           [CONNECTIONS];
  retx_head_t                     retx_head_r         [CONNECTIONS];
  logic                           grant_event_valid_r;
  grant_event_t                   grant_event_r;
  logic                           frame_done_valid_r;
  frame_done_t                    frame_done_r;
  logic                           cancel_r;
  logic         [     CONN_W-1:0] cancel_conn_r;
  conn_mask_t                     tick_r;

  always_ff @(posedge i_clk) begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      snd_una_r[conn]       <= conn_view[conn].snd_una;
      rcv_nxt_r[conn]       <= conn_view[conn].rcv_nxt;
      dup_count_r[conn]     <= conn_view[conn].dup_count;
      timer_ticks_r[conn]   <= conn_view[conn].timer_ticks;
      timer_running_r[conn] <= conn_view[conn].timer_running;
      go_back_r[conn]       <= conn_view[conn].go_back;
      retx_head_r[conn]     <= retx_head[conn];
    end
    grant_event_valid_r <= i_rst_n && grant_event_valid;
    grant_event_r       <= grant_event;
    frame_done_valid_r  <= i_rst_n && frame_done_valid;
    frame_done_r        <= frame_done;
    cancel_r            <= i_rst_n && verdict_take && !i_verdict_pass;
    cancel_conn_r       <= bound_conn[verdict_tail];
    tick_r              <= tick;
  end

  conn_mask_t expiry_due_r;

  always_comb begin
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      expiry_due_r[conn] = tick_r[conn] && timer_running_r[conn] && timer_ticks_r[conn] == TIMER_W'(1);
    end
  end

  // POINTS
  logic grant_meets_ack;
  logic grant_meets_accepted_segment;
  logic frame_end_meets_grant;
  logic frame_end_meets_ack;
  logic frame_end_meets_pending_set;
  logic open_meets_first_beat;
  logic open_of_live_connection;
  logic first_beat_meets_verdict;
  logic expiry_meets_ack;
  logic third_duplicate_in_go_back;
  logic ack_passes_resend;
  logic cancel_meets_ack;
  logic close_meets_frame;
  logic close_meets_message;
  logic command_meets_segment;
  logic command_meets_tick;
  logic verdict_during_last_beat;
  logic send_buffer_full;
  logic recovery_across_wrap;
  logic reopen;
  logic close_for_abort;

  always_comb begin
    grant_meets_ack = 1'b0;
    grant_meets_accepted_segment = 1'b0;
    frame_end_meets_grant = 1'b0;
    frame_end_meets_ack = 1'b0;
    frame_end_meets_pending_set = 1'b0;
    expiry_meets_ack = 1'b0;
    third_duplicate_in_go_back = 1'b0;
    ack_passes_resend = 1'b0;
    cancel_meets_ack = 1'b0;
    close_meets_frame = 1'b0;
    close_meets_message = 1'b0;
    send_buffer_full = 1'b0;
    recovery_across_wrap = 1'b0;
    close_for_abort = 1'b0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      logic ack_moved;
      logic segment_moved;
      logic grant_here;
      logic done_here;
      logic [SEQ_W-1:0] passed;

      ack_moved = conn_view[conn].snd_una != snd_una_r[conn];
      segment_moved = conn_view[conn].rcv_nxt != rcv_nxt_r[conn];
      grant_here = grant_event_valid_r && grant_event_r.kind != FRAME_HOST
          && grant_event_r.conn == CONN_W'(conn);
      done_here = frame_done_valid_r && frame_done_r.kind != FRAME_HOST && !frame_done_r.stale
          && frame_done_r.conn == CONN_W'(conn);
      passed = conn_view[conn].snd_una - retx_head_r[conn].seq;

      grant_meets_ack |= grant_here && ack_moved;
      grant_meets_accepted_segment |= grant_here && segment_moved;
      frame_end_meets_ack |= done_here && ack_moved;
      frame_end_meets_pending_set |= done_here && frame_done_r.good
          && frame_done_r.ack == rcv_nxt_r[conn] && conn_view[conn].pending_ack;
      expiry_meets_ack |= expiry_due_r[conn] && ack_moved;
      third_duplicate_in_go_back |= go_back_r[conn] && dup_count_r[conn] == DUP_COUNT_W'(2)
          && conn_view[conn].dup_count == DUP_COUNT_W'(3);
      ack_passes_resend |= retx_head_r[conn].valid && ack_moved
          && passed >= SEQ_W'(retx_head_r[conn].length) && !passed[SEQ_W-1];
      cancel_meets_ack |= cancel_r && cancel_conn_r == CONN_W'(conn) && ack_moved;
      close_meets_frame |= close[conn] && in_flight_r[conn] != '0;
      close_meets_message |= close[conn] && in_message_r && message_conn_r == CONN_W'(conn);
      send_buffer_full |= conn_established[conn] && !conn_room[conn];
      close_for_abort |= close[conn] && close_reason[conn] == CLOSE_ABORT;
      recovery_across_wrap |= conn_view[conn].go_back
          && conn_view[conn].recover < conn_view[conn].snd_una;
    end

    frame_end_meets_grant = frame_done_valid && frame_done.kind != FRAME_HOST && !frame_done.stale
        && grant_event_valid && grant_event.kind != FRAME_HOST && grant_event.conn == frame_done.conn;
    open_meets_first_beat = command_valid && command.kind == CONN_COMMAND_OPEN && first_beat
        && first_conn == command.conn;
    open_of_live_connection = o_csr_bvalid && !response_seen_r && o_csr_bresp == RESP_SLVERR
        && write_addr_r == REG_COMMAND && write_data_r[3:0] == OPCODE_OPEN
        && write_data_r[8+:CONN_W] < CONN_W'(CONNECTIONS)
        && conn_live[CONN_BITS'(write_data_r[8+:CONN_W])];
    first_beat_meets_verdict = verdict_take && bound_time[verdict_tail] == time_count - 1'b1;
    command_meets_segment = command_valid && summary_valid && summary.conn == command.conn;
    command_meets_tick = command_valid && command.conn < CONN_W'(CONNECTIONS)
        && tick[CONN_BITS'(command.conn)] && conn_view[CONN_BITS'(command.conn)].timer_running;
    verdict_during_last_beat = frame_done_valid && frame_done.spec && frame_done.late
        && verdict_state[frame_done.vidx] inside {VERDICT_PASS, VERDICT_CANCEL};
    reopen = command_valid && command.kind == CONN_COMMAND_OPEN
        && conn_view[CONN_BITS'(command.conn)].generation != '0;
  end

  // Where requests meet
  cover_grant_meets_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_meets_ack);
  cover_grant_meets_accepted_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_meets_accepted_segment);
  cover_verdict_during_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) verdict_during_last_beat);
  cover_frame_end_meets_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end_meets_grant);
  cover_frame_end_meets_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end_meets_ack);
  cover_frame_end_meets_pending_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end_meets_pending_set);
  cover_open_meets_first_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_meets_first_beat);
  cover_open_of_live_connection :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_of_live_connection);
  cover_first_beat_meets_verdict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_beat_meets_verdict);
  cover_expiry_meets_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expiry_meets_ack);
  cover_third_duplicate_in_go_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) third_duplicate_in_go_back);
  cover_ack_passes_resend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ack_passes_resend);
  cover_cancel_meets_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cancel_meets_ack);
  cover_close_meets_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_meets_frame);
  cover_close_meets_message :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_meets_message);
  cover_command_meets_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) command_meets_segment);
  cover_command_meets_tick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) command_meets_tick);

  // Corner cases
  cover_verdict_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) outstanding == OUTSTANDING_W'(VERDICTS));
  cover_send_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) send_buffer_full);
  cover_app_room_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rxparse_events.drop_app_room);
  cover_host_room_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rxparse_events.drop_host_room);
  cover_message_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txin_events.drop_gap);
  cover_fast_retransmission :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) conn_events.fast_retransmit);
  cover_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) conn_events.timeout);
  cover_window_probe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_event_valid && grant_event.kind == FRAME_PROBE);
  cover_recovery_across_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) recovery_across_wrap);
  cover_close_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_for_abort);
  cover_peer_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) conn_events.peer_reset);
  cover_drain_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) conn_events.drained);
  cover_retry_failure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) conn_events.failed);
  cover_reopen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reopen);
  cover_reset_with_frame_on_wire :
  cover property (@(posedge i_clk) $fell(i_rst_n) && $past(o_mac_tx_tvalid));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind prg_oe_top prg_oe_cover #(.CONNECTIONS(CONNECTIONS)) u_cover (.*);
