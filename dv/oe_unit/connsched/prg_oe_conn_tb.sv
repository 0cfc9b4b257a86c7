// Connection table with its array ports flattened, for the cocotb testbench.
module prg_oe_conn_tb
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_command_valid,
    input  logic [         $bits(conn_command_t)-1:0] i_command,
    input  logic [         $bits(timer_config_t)-1:0] i_timer_config,
    input  logic [                        TIME_W-1:0] i_time,
    input  logic [          CONNECTIONS*WINDOW_W-1:0] i_rcv_window,
    input  logic [                   CONNECTIONS-1:0] i_txbuf_empty,
    input  logic [ CONNECTIONS*$bits(msg_head_t)-1:0] i_head,
    input  logic                                      i_grant_event_valid,
    input  logic [          $bits(grant_event_t)-1:0] i_grant_event,
    input  logic                                      i_rollback_valid,
    input  logic [             $bits(rollback_t)-1:0] i_rollback,
    input  logic                                      i_frame_done_valid,
    input  logic [           $bits(frame_done_t)-1:0] i_frame_done,
    input  logic                                      i_summary_valid,
    input  logic [          $bits(seg_summary_t)-1:0] i_summary,
    output logic [CONNECTIONS*$bits(conn_view_t)-1:0] o_conn_view,
    output logic [                   CONNECTIONS-1:0] o_retransmit_start,
    output logic [                   CONNECTIONS-1:0] o_retransmit_single,
    output logic [                   CONNECTIONS-1:0] o_close,
    output logic [                 2*CONNECTIONS-1:0] o_close_reason,
    output logic                                      o_release_valid,
    output logic [          $bits(ack_release_t)-1:0] o_release,
    output logic                                      o_decision_valid,
    output logic [          $bits(rx_decision_t)-1:0] o_decision,
    output logic [          $bits(conn_events_t)-1:0] o_events
);

  conn_setup_t   setup       [CONNECTIONS];
  msg_head_t     head        [CONNECTIONS];
  conn_view_t    view        [CONNECTIONS];
  close_reason_e close_reason[CONNECTIONS];

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : g_flat
    assign setup[conn] = '{
            remote_mac: '0,
            remote_ip: '0,
            local_port: '0,
            remote_port: '0,
            rcv_window: i_rcv_window[conn*WINDOW_W+:WINDOW_W]
        };
    assign head[conn] = i_head[conn*$bits(msg_head_t)+:$bits(msg_head_t)];
    assign o_conn_view[conn*$bits(conn_view_t)+:$bits(conn_view_t)] = view[conn];
    assign o_close_reason[conn*2+:2] = close_reason[conn];
  end

  prg_oe_conn #(
      .CONNECTIONS(CONNECTIONS)
  ) u_conn (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_command_valid    (i_command_valid),
      .i_command          (i_command),
      .i_timer_config     (i_timer_config),
      .i_time             (i_time),
      .i_conn_setup       (setup),
      .i_txbuf_empty      (i_txbuf_empty),
      .i_head             (head),
      .i_grant_event_valid(i_grant_event_valid),
      .i_grant_event      (i_grant_event),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback         (i_rollback),
      .i_frame_done_valid (i_frame_done_valid),
      .i_frame_done       (i_frame_done),
      .i_summary_valid    (i_summary_valid),
      .i_summary          (i_summary),
      .o_conn_view        (view),
      .o_retransmit_start (o_retransmit_start),
      .o_retransmit_single(o_retransmit_single),
      .o_close            (o_close),
      .o_close_reason     (close_reason),
      .o_reset_select     (),
      .o_tick_close       (),
      .o_release_valid    (o_release_valid),
      .o_release          (o_release),
      .o_decision_valid   (o_decision_valid),
      .o_decision         (o_decision),
      .o_events           (o_events)
  );

endmodule
