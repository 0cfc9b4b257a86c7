// Frame builder with its array inputs flattened for the testbench.
module prg_oe_txframe_tb
  import prg_oe_pkg::*;
#(
    parameter  int unsigned CONNECTIONS = 8,
    parameter  int unsigned SEND_BUFFER = 4096,
    localparam int unsigned SETUP_W     = $bits(conn_setup_t)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // GRANT
    input  logic                                      i_grant_valid,
    input  grant_t                                    i_grant,
    output logic                                      o_grant_ready,
    // MESSAGE END AND VERDICTS
    input  logic                                      i_end_valid,
    input  msg_end_t                                  i_end,
    input  logic            [         2*VERDICTS-1:0] i_verdict_state,
    input  logic            [        CONNECTIONS-1:0] i_close,
    // SEND BUFFER READ
    output logic                                      o_read_valid,
    output logic            [             CONN_W-1:0] o_read_conn,
    output logic            [      WORD_OFFSET_W-1:0] o_read_word,
    input  logic            [             BEAT_W-1:0] i_read_data,
    // HEADER FIELDS
    input  logic            [                   47:0] i_local_mac,
    input  logic            [                   31:0] i_local_ip,
    input  logic            [                    7:0] i_ip_ttl,
    input  logic            [                    7:0] i_ip_tos,
    input  logic            [CONNECTIONS*SETUP_W-1:0] i_conn_setup,
    // HOST TRANSMIT IN
    input  logic                                      i_host_tx_tvalid,
    output logic                                      o_host_tx_tready,
    input  logic            [             BEAT_W-1:0] i_host_tx_tdata,
    input  logic            [         BEAT_BYTES-1:0] i_host_tx_tkeep,
    input  logic                                      i_host_tx_tlast,
    output logic                                      o_host_pending,
    // MAC TRANSMIT OUT
    output logic                                      o_mac_tx_tvalid,
    input  logic                                      i_mac_tx_tready,
    output logic            [             BEAT_W-1:0] o_mac_tx_tdata,
    output logic            [         BEAT_BYTES-1:0] o_mac_tx_tkeep,
    output logic                                      o_mac_tx_tlast,
    output logic                                      o_mac_tx_tuser,
    // FRAME END
    output logic                                      o_frame_done_valid,
    output frame_done_t                               o_frame_done,
    output txframe_events_t                           o_events
);

  // Arrays arrive flat, entry 0 in the low bits
  conn_setup_t    conn_setup   [CONNECTIONS];
  verdict_state_e verdict_state[   VERDICTS];

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_setup
    assign conn_setup[conn] = i_conn_setup[conn*SETUP_W+:SETUP_W];
  end

  for (genvar index = 0; index < VERDICTS; index++) begin : gen_verdict
    assign verdict_state[index] = verdict_state_e'(i_verdict_state[2*index+:2]);
  end

  // UNIT UNDER TEST
  prg_oe_txframe #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) u_txframe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_grant_valid     (i_grant_valid),
      .i_grant           (i_grant),
      .o_grant_ready     (o_grant_ready),
      .i_end_valid       (i_end_valid),
      .i_end             (i_end),
      .i_verdict_state   (verdict_state),
      .i_close           (i_close),
      .i_close_now       ('0),
      .o_read_valid      (o_read_valid),
      .o_read_conn       (o_read_conn),
      .o_read_word       (o_read_word),
      .i_read_data       (i_read_data),
      .i_local_mac       (i_local_mac),
      .i_local_ip        (i_local_ip),
      .i_ip_ttl          (i_ip_ttl),
      .i_ip_tos          (i_ip_tos),
      .i_conn_setup      (conn_setup),
      .i_host_tx_tvalid  (i_host_tx_tvalid),
      .o_host_tx_tready  (o_host_tx_tready),
      .i_host_tx_tdata   (i_host_tx_tdata),
      .i_host_tx_tkeep   (i_host_tx_tkeep),
      .i_host_tx_tlast   (i_host_tx_tlast),
      .o_host_pending    (o_host_pending),
      .o_mac_tx_tvalid   (o_mac_tx_tvalid),
      .i_mac_tx_tready   (i_mac_tx_tready),
      .o_mac_tx_tdata    (o_mac_tx_tdata),
      .o_mac_tx_tkeep    (o_mac_tx_tkeep),
      .o_mac_tx_tlast    (o_mac_tx_tlast),
      .o_mac_tx_tuser    (o_mac_tx_tuser),
      .o_frame_done_valid(o_frame_done_valid),
      .o_frame_done      (o_frame_done),
      .o_events          (o_events)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every ready and valid output is low in reset
  quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mac_tx_tvalid && !o_host_tx_tready);
`endif

endmodule
