// Receive parse and receive output joined by their FIFO ports, as prg_oe_top connects them.
module prg_oe_rxpath_tb
  import prg_oe_pkg::*;
#(
    parameter  int unsigned CONNECTIONS = 8,
    localparam int unsigned SETUP_W     = $bits(conn_setup_t)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // MAC RECEIVE IN
    input  logic                                      i_mac_rx_tvalid,
    input  logic            [             BEAT_W-1:0] i_mac_rx_tdata,
    input  logic            [         BEAT_BYTES-1:0] i_mac_rx_tkeep,
    input  logic                                      i_mac_rx_tlast,
    input  logic                                      i_mac_rx_tuser,
    // ADDRESSES AND CONNECTIONS
    input  logic            [                   47:0] i_local_mac,
    input  logic            [                   31:0] i_local_ip,
    input  logic            [CONNECTIONS*SETUP_W-1:0] i_conn_setup,
    input  logic            [        CONNECTIONS-1:0] i_conn_open,
    // SUMMARY AND DECISION
    output logic                                      o_summary_valid,
    output seg_summary_t                              o_summary,
    input  logic                                      i_decision_valid,
    input  rx_decision_t                              i_decision,
    // APP RECEIVE OUT
    output logic                                      o_app_tvalid,
    input  logic                                      i_app_tready,
    output logic            [             BEAT_W-1:0] o_app_tdata,
    output logic            [         BEAT_BYTES-1:0] o_app_tkeep,
    output logic                                      o_app_tlast,
    output logic            [         APP_USER_W-1:0] o_app_tuser,
    // HOST RECEIVE OUT
    output logic                                      o_host_rx_tvalid,
    input  logic                                      i_host_rx_tready,
    output logic            [             BEAT_W-1:0] o_host_rx_tdata,
    output logic            [         BEAT_BYTES-1:0] o_host_rx_tkeep,
    output logic                                      o_host_rx_tlast,
    output host_rx_user_t                             o_host_rx_tuser,
    output rxparse_events_t                           o_events
);

  // Connection setup arrives flat, connection 0 in the low bits
  conn_setup_t conn_setup[CONNECTIONS];

  for (genvar conn = 0; conn < CONNECTIONS; conn++) begin : gen_setup
    assign conn_setup[conn] = i_conn_setup[conn*SETUP_W+:SETUP_W];
  end

  logic                           app_fifo_valid;
  logic          [    BEAT_W-1:0] app_fifo_data;
  logic          [BEAT_BYTES_W:0] app_fifo_bytes;
  logic                           app_fifo_last;
  logic                           app_fifo_pop;
  logic          [           1:0] segments_retired;
  logic                           host_fifo_valid;
  logic          [    BEAT_W-1:0] host_fifo_data;
  logic          [BEAT_BYTES-1:0] host_fifo_keep;
  logic                           host_fifo_last;
  host_rx_user_t                  host_fifo_user;
  logic                           host_fifo_pop;

  // UNITS UNDER TEST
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
      .i_local_mac       (i_local_mac),
      .i_local_ip        (i_local_ip),
      .i_conn_setup      (conn_setup),
      .i_conn_open       (i_conn_open),
      .i_close           ('0),
      .o_summary_valid   (o_summary_valid),
      .o_summary         (o_summary),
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
      .o_events          (o_events)
  );

  prg_oe_rxout #(
      .CONNECTIONS(CONNECTIONS)
  ) u_rxout (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_decision_valid  (i_decision_valid),
      .i_decision        (i_decision),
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

  // ASSERTIONS
`ifndef SYNTHESIS
  valids_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_app_tvalid && !o_host_rx_tvalid);
`endif

endmodule
