// Order-entry TCP engine: speculative message transmit, retransmission, receive and registers.
module prg_oe_top
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // MESSAGE IN
    input  logic                      i_msg_tvalid,
    output logic                      o_msg_tready,
    input  logic [        BEAT_W-1:0] i_msg_tdata,
    input  logic [    BEAT_BYTES-1:0] i_msg_tkeep,
    input  logic                      i_msg_tlast,
    input  logic [    MSG_USER_W-1:0] i_msg_tuser,
    // VERDICT IN
    input  logic                      i_verdict_valid,
    output logic                      o_verdict_ready,
    input  logic                      i_verdict_pass,
    // CONNECTION READY
    output logic [   CONNECTIONS-1:0] o_conn_ready,
    // APP RECEIVE OUT
    output logic                      o_app_tvalid,
    input  logic                      i_app_tready,
    output logic [        BEAT_W-1:0] o_app_tdata,
    output logic [    BEAT_BYTES-1:0] o_app_tkeep,
    output logic                      o_app_tlast,
    output logic [    APP_USER_W-1:0] o_app_tuser,
    // MAC TRANSMIT OUT
    output logic                      o_mac_tx_tvalid,
    input  logic                      i_mac_tx_tready,
    output logic [        BEAT_W-1:0] o_mac_tx_tdata,
    output logic [    BEAT_BYTES-1:0] o_mac_tx_tkeep,
    output logic                      o_mac_tx_tlast,
    output logic                      o_mac_tx_tuser,
    // MAC RECEIVE IN
    input  logic                      i_mac_rx_tvalid,
    input  logic [        BEAT_W-1:0] i_mac_rx_tdata,
    input  logic [    BEAT_BYTES-1:0] i_mac_rx_tkeep,
    input  logic                      i_mac_rx_tlast,
    input  logic                      i_mac_rx_tuser,
    // HOST TRANSMIT IN
    input  logic                      i_host_tx_tvalid,
    output logic                      o_host_tx_tready,
    input  logic [        BEAT_W-1:0] i_host_tx_tdata,
    input  logic [    BEAT_BYTES-1:0] i_host_tx_tkeep,
    input  logic                      i_host_tx_tlast,
    // HOST RECEIVE OUT
    output logic                      o_host_rx_tvalid,
    input  logic                      i_host_rx_tready,
    output logic [        BEAT_W-1:0] o_host_rx_tdata,
    output logic [    BEAT_BYTES-1:0] o_host_rx_tkeep,
    output logic                      o_host_rx_tlast,
    output logic [HOST_RX_USER_W-1:0] o_host_rx_tuser,
    // CSR
    input  logic                      i_csr_awvalid,
    output logic                      o_csr_awready,
    input  logic [    CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                      i_csr_wvalid,
    output logic                      o_csr_wready,
    input  logic [    CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [               3:0] i_csr_wstrb,
    output logic                      o_csr_bvalid,
    input  logic                      i_csr_bready,
    output logic [               1:0] o_csr_bresp,
    input  logic                      i_csr_arvalid,
    output logic                      o_csr_arready,
    input  logic [    CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                      o_csr_rvalid,
    input  logic                      i_csr_rready,
    output logic [    CSR_DATA_W-1:0] o_csr_rdata,
    output logic [               1:0] o_csr_rresp,
    // INTERRUPT
    output logic                      o_irq
);

  // PARAMETER CHECKS
  function automatic bit size_allowed(input int unsigned value, input int unsigned low,
                                      input int unsigned high);
    return value >= low && value <= high && (value & (value - 1)) == 0;
  endfunction

  if (!size_allowed(CONNECTIONS, 4, MAX_CONNECTIONS)) begin : gen_bad_connections
    $fatal(1, "CONNECTIONS is %0d but must be a power of two from 4 to 32", CONNECTIONS);
  end
  if (!size_allowed(SEND_BUFFER, 2048, MAX_SEND_BUFFER)) begin : gen_bad_send_buffer
    $fatal(1, "SEND_BUFFER is %0d but must be a power of two from 2048 to 16384", SEND_BUFFER);
  end

  // SHARED SIGNALS
  logic            [       TIME_W-1:0] time_count;
  logic            [             47:0] local_mac;
  logic            [             31:0] local_ip;
  logic            [              7:0] ip_ttl;
  logic            [              7:0] ip_tos;
  logic            [              7:0] verdict_latency;
  conn_setup_t                         conn_setup                                     [CONNECTIONS];
  conn_view_t                          conn_view                                      [CONNECTIONS];
  logic            [  CONNECTIONS-1:0] conn_room;
  logic            [  CONNECTIONS-1:0] conn_established;
  logic            [  CONNECTIONS-1:0] conn_live;
  logic                                command_valid;
  conn_command_t                       command;
  logic                                open_valid;
  timer_config_t                       timer_config;

  // Connection closes and retransmission
  logic            [  CONNECTIONS-1:0] close;
  logic            [  CONNECTIONS-1:0] abort_select;
  logic            [  CONNECTIONS-1:0] reset_select;
  logic            [  CONNECTIONS-1:0] tick_close;
  logic            [  CONNECTIONS-1:0] close_now;  // close of this cycle, of any kind
  close_reason_e                       close_reason                                   [CONNECTIONS];
  logic            [  CONNECTIONS-1:0] retransmit_start;
  logic            [  CONNECTIONS-1:0] retransmit_single;
  retx_head_t                          retx_head                                      [CONNECTIONS];
  logic            [  CONNECTIONS-1:0] resend_owed;
  logic            [  CONNECTIONS-1:0] conn_empty;

  // Message path
  logic                                start_valid;
  msg_start_t                          start;
  logic                                write_valid;
  logic            [       BEAT_W-1:0] write_data;
  logic                                end_valid;
  msg_end_t                            msg_end;
  verdict_state_e                      verdict_state                                  [   VERDICTS];
  msg_head_t                           head                                           [CONNECTIONS];

  // Grant path
  logic                                grant_valid;
  grant_t                              grant;
  logic                                grant_ready;
  logic                                grant_event_valid;
  grant_event_t                        grant_event;
  logic                                discard_valid;
  discard_t                            discard;
  logic                                rollback_valid;
  rollback_t                           rollback;
  logic                                host_pending;
  logic                                frame_done_valid;
  frame_done_t                         frame_done;
  logic                                release_valid;
  ack_release_t                        release_bytes;

  // Send-buffer reads for frames
  logic                                read_valid;
  logic            [       CONN_W-1:0] read_conn;
  logic            [WORD_OFFSET_W-1:0] read_word;
  logic            [       BEAT_W-1:0] read_data;

  // Receive path
  logic                                summary_valid;
  seg_summary_t                        summary;
  logic                                decision_valid;
  rx_decision_t                        decision;
  logic                                app_fifo_valid;
  logic            [       BEAT_W-1:0] app_fifo_data;
  logic            [   BEAT_BYTES_W:0] app_fifo_bytes;
  logic                                app_fifo_last;
  logic                                app_fifo_pop;
  logic            [              1:0] segments_retired;
  logic                                host_fifo_valid;
  logic            [       BEAT_W-1:0] host_fifo_data;
  logic            [   BEAT_BYTES-1:0] host_fifo_keep;
  logic                                host_fifo_last;
  host_rx_user_t                       host_fifo_user;
  logic                                host_fifo_pop;

  // Event counts
  txin_events_t                        txin_events;
  txbuf_events_t                       txbuf_events;
  sched_events_t                       sched_events;
  txframe_events_t                     txframe_events;
  rxparse_events_t                     rxparse_events;
  conn_events_t                        conn_events;

  // The message input ignores tkeep: the length in tuser decides the bytes of the last beat
  logic                                unused_msg_tkeep;
  assign unused_msg_tkeep = ^i_msg_tkeep;

  // CONNECTION READY
  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_ready
    assign conn_established[conn] = conn_view[conn].state == CONN_ESTABLISHED;
    assign conn_live[conn] = conn_established[conn] || conn_view[conn].state == CONN_DRAINING;
  end

  assign o_conn_ready = conn_established & conn_room;
  assign open_valid   = command_valid && command.kind == CONN_COMMAND_OPEN;
  assign close_now    = abort_select | reset_select | tick_close;

  // TRANSMIT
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
      .i_conn_ready      (o_conn_ready),
      .i_conn_established(conn_established),
      .i_conn_view       (conn_view),
      .i_close           (close),
      .i_time            (time_count),
      .i_verdict_latency (verdict_latency),
      .o_start_valid     (start_valid),
      .o_start           (start),
      .o_write_valid     (write_valid),
      .o_write_data      (write_data),
      .o_end_valid       (end_valid),
      .o_end             (msg_end),
      .o_verdict_state   (verdict_state),
      .i_frame_done_valid(frame_done_valid),
      .i_frame_done      (frame_done),
      .i_discard_valid   (discard_valid),
      .i_discard         (discard),
      .o_events          (txin_events)
  );

  prg_oe_txbuf #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) u_txbuf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (time_count),
      .i_start_valid      (start_valid),
      .i_start            (start),
      .i_write_valid      (write_valid),
      .i_write_data       (write_data),
      .i_end_valid        (end_valid),
      .i_end              (msg_end),
      .o_room             (conn_room),
      .o_head             (head),
      .i_grant_event_valid(grant_event_valid),
      .i_grant_event      (grant_event),
      .i_discard_valid    (discard_valid),
      .i_discard          (discard),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .i_release_valid    (release_valid),
      .i_release          (release_bytes),
      .i_open_valid       (open_valid),
      .i_open_conn        (command.conn),
      .i_open_seq         (command.snd_nxt),
      .i_conn_view        (conn_view),
      .i_close            (close),
      .i_close_reason     (close_reason),
      .i_retransmit_start (retransmit_start),
      .i_retransmit_single(retransmit_single),
      .o_retx_head        (retx_head),
      .o_resend_owed      (resend_owed),
      .o_empty            (conn_empty),
      .o_events           (txbuf_events),
      .i_read_valid       (read_valid),
      .i_read_conn        (read_conn),
      .i_read_word        (read_word),
      .o_read_data        (read_data)
  );

  prg_oe_sched #(
      .CONNECTIONS(CONNECTIONS)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_head             (head),
      .i_retx_head        (retx_head),
      .i_resend_owed      (resend_owed),
      .i_verdict_state    (verdict_state),
      .i_conn_view        (conn_view),
      .i_close            (close),
      .i_close_now        (close_now),
      .i_end_valid        (end_valid),
      .i_end              (msg_end),
      .i_host_pending     (host_pending),
      .o_grant_valid      (grant_valid),
      .o_grant            (grant),
      .i_grant_ready      (grant_ready),
      .o_grant_event_valid(grant_event_valid),
      .o_grant_event      (grant_event),
      .o_discard_valid    (discard_valid),
      .o_discard          (discard),
      .o_rollback_valid   (rollback_valid),
      .o_rollback         (rollback),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .o_events           (sched_events)
  );

  prg_oe_txframe #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) u_txframe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_grant_valid     (grant_valid),
      .i_grant           (grant),
      .o_grant_ready     (grant_ready),
      .i_end_valid       (end_valid),
      .i_end             (msg_end),
      .i_verdict_state   (verdict_state),
      .i_close           (close),
      .i_close_now       (close_now),
      .o_read_valid      (read_valid),
      .o_read_conn       (read_conn),
      .o_read_word       (read_word),
      .i_read_data       (read_data),
      .i_local_mac       (local_mac),
      .i_local_ip        (local_ip),
      .i_ip_ttl          (ip_ttl),
      .i_ip_tos          (ip_tos),
      .i_conn_setup      (conn_setup),
      .i_host_tx_tvalid  (i_host_tx_tvalid),
      .o_host_tx_tready  (o_host_tx_tready),
      .i_host_tx_tdata   (i_host_tx_tdata),
      .i_host_tx_tkeep   (i_host_tx_tkeep),
      .i_host_tx_tlast   (i_host_tx_tlast),
      .o_host_pending    (host_pending),
      .o_mac_tx_tvalid   (o_mac_tx_tvalid),
      .i_mac_tx_tready   (i_mac_tx_tready),
      .o_mac_tx_tdata    (o_mac_tx_tdata),
      .o_mac_tx_tkeep    (o_mac_tx_tkeep),
      .o_mac_tx_tlast    (o_mac_tx_tlast),
      .o_mac_tx_tuser    (o_mac_tx_tuser),
      .o_frame_done_valid(frame_done_valid),
      .o_frame_done      (frame_done),
      .o_events          (txframe_events)
  );

  // RECEIVE
  prg_oe_rxparse #(
      .CONNECTIONS(CONNECTIONS)
  ) u_rxparse (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_mac_rx_tvalid   (i_mac_rx_tvalid),
      .i_mac_rx_tdata    (i_mac_rx_tdata),
      .i_mac_rx_tkeep    (i_mac_rx_tkeep),
      .i_mac_rx_tlast    (i_mac_rx_tlast),
      .i_mac_rx_tuser    (i_mac_rx_tuser),
      .i_local_mac       (local_mac),
      .i_local_ip        (local_ip),
      .i_conn_setup      (conn_setup),
      .i_conn_open       (conn_live),
      .i_close           (close),
      .o_summary_valid   (summary_valid),
      .o_summary         (summary),
      .o_app_fifo_valid  (app_fifo_valid),
      .o_app_fifo_data   (app_fifo_data),
      .o_app_fifo_bytes  (app_fifo_bytes),
      .o_app_fifo_last   (app_fifo_last),
      .i_app_fifo_pop    (app_fifo_pop),
      .i_segments_retired(segments_retired),
      .o_host_fifo_valid (host_fifo_valid),
      .o_host_fifo_data  (host_fifo_data),
      .o_host_fifo_keep  (host_fifo_keep),
      .o_host_fifo_last  (host_fifo_last),
      .o_host_fifo_user  (host_fifo_user),
      .i_host_fifo_pop   (host_fifo_pop),
      .o_events          (rxparse_events)
  );

  prg_oe_rxout #(
      .CONNECTIONS(CONNECTIONS)
  ) u_rxout (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_decision_valid  (decision_valid),
      .i_decision        (decision),
      .i_app_fifo_valid  (app_fifo_valid),
      .i_app_fifo_data   (app_fifo_data),
      .i_app_fifo_bytes  (app_fifo_bytes),
      .i_app_fifo_last   (app_fifo_last),
      .o_app_fifo_pop    (app_fifo_pop),
      .o_segments_retired(segments_retired),
      .i_host_fifo_valid (host_fifo_valid),
      .i_host_fifo_data  (host_fifo_data),
      .i_host_fifo_keep  (host_fifo_keep),
      .i_host_fifo_last  (host_fifo_last),
      .i_host_fifo_user  (host_fifo_user),
      .o_host_fifo_pop   (host_fifo_pop),
      .o_app_tvalid      (o_app_tvalid),
      .i_app_tready      (i_app_tready),
      .o_app_tdata       (o_app_tdata),
      .o_app_tkeep       (o_app_tkeep),
      .o_app_tlast       (o_app_tlast),
      .o_app_tuser       (o_app_tuser),
      .o_host_rx_tvalid  (o_host_rx_tvalid),
      .i_host_rx_tready  (i_host_rx_tready),
      .o_host_rx_tdata   (o_host_rx_tdata),
      .o_host_rx_tkeep   (o_host_rx_tkeep),
      .o_host_rx_tlast   (o_host_rx_tlast),
      .o_host_rx_tuser   (o_host_rx_tuser)
  );

  // CONNECTION STATE
  prg_oe_conn #(
      .CONNECTIONS(CONNECTIONS)
  ) u_conn (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_command_valid    (command_valid),
      .i_command          (command),
      .i_timer_config     (timer_config),
      .i_time             (time_count),
      .i_conn_setup       (conn_setup),
      .i_txbuf_empty      (conn_empty),
      .i_head             (head),
      .i_grant_event_valid(grant_event_valid),
      .i_grant_event      (grant_event),
      .i_rollback_valid   (rollback_valid),
      .i_rollback         (rollback),
      .i_frame_done_valid (frame_done_valid),
      .i_frame_done       (frame_done),
      .i_summary_valid    (summary_valid),
      .i_summary          (summary),
      .o_conn_view        (conn_view),
      .o_retransmit_start (retransmit_start),
      .o_retransmit_single(retransmit_single),
      .o_close            (close),
      .o_close_reason     (close_reason),
      .o_reset_select     (reset_select),
      .o_tick_close       (tick_close),
      .o_release_valid    (release_valid),
      .o_release          (release_bytes),
      .o_decision_valid   (decision_valid),
      .o_decision         (decision),
      .o_events           (conn_events)
  );

  // REGISTERS
  prg_oe_csr #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (o_csr_awready),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (o_csr_wready),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .o_csr_bvalid     (o_csr_bvalid),
      .i_csr_bready     (i_csr_bready),
      .o_csr_bresp      (o_csr_bresp),
      .i_csr_arvalid    (i_csr_arvalid),
      .o_csr_arready    (o_csr_arready),
      .i_csr_araddr     (i_csr_araddr),
      .o_csr_rvalid     (o_csr_rvalid),
      .i_csr_rready     (i_csr_rready),
      .o_csr_rdata      (o_csr_rdata),
      .o_csr_rresp      (o_csr_rresp),
      .o_time           (time_count),
      .o_local_mac      (local_mac),
      .o_local_ip       (local_ip),
      .o_ip_ttl         (ip_ttl),
      .o_ip_tos         (ip_tos),
      .o_verdict_latency(verdict_latency),
      .o_conn_setup     (conn_setup),
      .o_command_valid  (command_valid),
      .o_command        (command),
      .o_abort_select   (abort_select),
      .o_timer_config   (timer_config),
      .i_conn_view      (conn_view),
      .i_txin_events    (txin_events),
      .i_txbuf_events   (txbuf_events),
      .i_sched_events   (sched_events),
      .i_txframe_events (txframe_events),
      .i_rxparse_events (rxparse_events),
      .i_conn_events    (conn_events),
      .o_irq            (o_irq)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  mac_tx_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && !i_mac_tx_tready |=> o_mac_tx_tvalid && $stable(
      {o_mac_tx_tdata, o_mac_tx_tkeep, o_mac_tx_tlast, o_mac_tx_tuser}
  ));

  app_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_app_tvalid && !i_app_tready |=> o_app_tvalid && $stable(
      {o_app_tdata, o_app_tkeep, o_app_tlast, o_app_tuser}
  ));

  host_rx_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_rx_tvalid && !i_host_rx_tready |=> o_host_rx_tvalid && $stable(
      {o_host_rx_tdata, o_host_rx_tkeep, o_host_rx_tlast, o_host_rx_tuser}
  ));

  // Every close is known in its own cycle, so the scheduler and the abort mark can act on it
  logic [CONNECTIONS-1:0] close_now_before;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_now_before <= '0;
    end else begin
      close_now_before <= close_now;
    end
  end

  close_known_in_its_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (close & ~close_now_before) == '0);

  no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_msg_tready && !o_verdict_ready
      && !o_host_tx_tready && !o_csr_awready && !o_csr_wready && !o_csr_arready);
`endif

endmodule
