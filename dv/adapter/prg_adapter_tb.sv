// Testbench top that joins the risk gate and the order-entry engine as the network adapter does.
module prg_adapter_tb #(
    parameter int unsigned ACCOUNTS = 16,
    parameter int unsigned INSTRUMENTS = 1024,
    parameter int unsigned OPEN_ORDERS = 4096,
    parameter int unsigned CONNECTIONS = 8,
    parameter int unsigned SEND_BUFFER = 4096,
    localparam int unsigned BEAT_W = 128,
    localparam int unsigned KEEP_W = BEAT_W / 8,
    localparam int unsigned PRICE_W = 32,
    localparam int unsigned CSR_ADDR_W = 12,
    localparam int unsigned CSR_DATA_W = 32,
    localparam int unsigned APP_USER_W = 8,
    localparam int unsigned HOST_RX_USER_W = 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_committed,         // engine fed from the forward stream
    // STRATEGY ORDER IN
    input  logic                      i_order_tvalid,
    output logic                      o_order_tready,
    input  logic [        BEAT_W-1:0] i_order_tdata,
    input  logic                      i_order_tlast,
    // REPORT IN
    input  logic                      i_report_tvalid,
    output logic                      o_report_tready,
    input  logic [        BEAT_W-1:0] i_report_tdata,
    input  logic                      i_report_tlast,
    // REFERENCE PRICE SIDE PORT
    input  logic                      i_refp_valid,
    output logic                      o_refp_ready,
    input  logic [              15:0] i_refp_instrument,
    input  logic [       PRICE_W-1:0] i_refp_price,
    input  logic                      i_refp_price_valid,
    input  logic                      i_refp_halt,
    input  logic                      i_kill,
    // GATE CSR
    input  logic                      i_gate_csr_awvalid,
    output logic                      o_gate_csr_awready,
    input  logic [    CSR_ADDR_W-1:0] i_gate_csr_awaddr,
    input  logic                      i_gate_csr_wvalid,
    output logic                      o_gate_csr_wready,
    input  logic [    CSR_DATA_W-1:0] i_gate_csr_wdata,
    input  logic [               3:0] i_gate_csr_wstrb,
    output logic                      o_gate_csr_bvalid,
    input  logic                      i_gate_csr_bready,
    output logic [               1:0] o_gate_csr_bresp,
    input  logic                      i_gate_csr_arvalid,
    output logic                      o_gate_csr_arready,
    input  logic [    CSR_ADDR_W-1:0] i_gate_csr_araddr,
    output logic                      o_gate_csr_rvalid,
    input  logic                      i_gate_csr_rready,
    output logic [    CSR_DATA_W-1:0] o_gate_csr_rdata,
    output logic [               1:0] o_gate_csr_rresp,
    // CONNECTION READY
    output logic [   CONNECTIONS-1:0] o_conn_ready,
    // APP RECEIVE OUT
    output logic                      o_app_tvalid,
    input  logic                      i_app_tready,
    output logic [        BEAT_W-1:0] o_app_tdata,
    output logic [        KEEP_W-1:0] o_app_tkeep,
    output logic                      o_app_tlast,
    output logic [    APP_USER_W-1:0] o_app_tuser,
    // MAC TRANSMIT OUT
    output logic                      o_mac_tx_tvalid,
    input  logic                      i_mac_tx_tready,
    output logic [        BEAT_W-1:0] o_mac_tx_tdata,
    output logic [        KEEP_W-1:0] o_mac_tx_tkeep,
    output logic                      o_mac_tx_tlast,
    output logic                      o_mac_tx_tuser,
    // MAC RECEIVE IN
    input  logic                      i_mac_rx_tvalid,
    input  logic [        BEAT_W-1:0] i_mac_rx_tdata,
    input  logic [        KEEP_W-1:0] i_mac_rx_tkeep,
    input  logic                      i_mac_rx_tlast,
    input  logic                      i_mac_rx_tuser,
    // HOST TRANSMIT IN
    input  logic                      i_host_tx_tvalid,
    output logic                      o_host_tx_tready,
    input  logic [        BEAT_W-1:0] i_host_tx_tdata,
    input  logic [        KEEP_W-1:0] i_host_tx_tkeep,
    input  logic                      i_host_tx_tlast,
    // HOST RECEIVE OUT
    output logic                      o_host_rx_tvalid,
    input  logic                      i_host_rx_tready,
    output logic [        BEAT_W-1:0] o_host_rx_tdata,
    output logic [        KEEP_W-1:0] o_host_rx_tkeep,
    output logic                      o_host_rx_tlast,
    output logic [HOST_RX_USER_W-1:0] o_host_rx_tuser,
    // ENGINE CSR
    input  logic                      i_oe_csr_awvalid,
    output logic                      o_oe_csr_awready,
    input  logic [    CSR_ADDR_W-1:0] i_oe_csr_awaddr,
    input  logic                      i_oe_csr_wvalid,
    output logic                      o_oe_csr_wready,
    input  logic [    CSR_DATA_W-1:0] i_oe_csr_wdata,
    input  logic [               3:0] i_oe_csr_wstrb,
    output logic                      o_oe_csr_bvalid,
    input  logic                      i_oe_csr_bready,
    output logic [               1:0] o_oe_csr_bresp,
    input  logic                      i_oe_csr_arvalid,
    output logic                      o_oe_csr_arready,
    input  logic [    CSR_ADDR_W-1:0] i_oe_csr_araddr,
    output logic                      o_oe_csr_rvalid,
    input  logic                      i_oe_csr_rready,
    output logic [    CSR_DATA_W-1:0] o_oe_csr_rdata,
    output logic [               1:0] o_oe_csr_rresp,
    output logic                      o_irq
);

  // MESSAGE TUSER FIELDS
  localparam int unsigned MSG_USER_W = 16;
  localparam int unsigned LENGTH_W = 9;
  localparam int unsigned CONNECTION_LSB = 9;
  localparam int unsigned CONNECTION_FIELD_W = 5;
  localparam int unsigned SPECULATIVE_BIT = 14;
  localparam int unsigned MESSAGE_BYTES = 64;
  localparam int unsigned ACCOUNT_LSB = 24;
  localparam int unsigned CONNECTION_W = $clog2(CONNECTIONS);

  // GATE STREAMS
  logic                  gate_order_tvalid;
  logic                  gate_order_tready;
  logic                  fwd_tvalid;
  logic                  fwd_tready;
  logic [    BEAT_W-1:0] fwd_tdata;
  logic                  fwd_tlast;
  logic                  rej_tvalid;
  // Reject records are for the strategy, and the testbench reads them at the gate's own ports.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    BEAT_W-1:0] rej_tdata;
  logic                  rej_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // ENGINE MESSAGE AND VERDICT PORTS
  logic                  msg_tvalid;
  logic                  msg_tready;
  logic [    BEAT_W-1:0] msg_tdata;
  logic                  msg_tlast;
  logic [MSG_USER_W-1:0] msg_tuser;
  logic                  verdict_valid;
  logic                  verdict_ready;
  logic                  verdict_pass;
  logic                  fwd_inside_r;  // a forwarded order's later beats are passing

  // ORDER FORK
  // Each block is offered a speculative beat only while the other is ready, so both take it in the same cycle.
  // A first beat that only one of them took would leave the other with a verdict or a message it cannot match.
  assign gate_order_tvalid = i_committed ? i_order_tvalid : i_order_tvalid && msg_tready;
  assign o_order_tready    = i_committed ? gate_order_tready : gate_order_tready && msg_tready;

  // MESSAGE SOURCE
  assign msg_tvalid        = i_committed ? fwd_tvalid : i_order_tvalid && gate_order_tready;
  assign msg_tdata         = i_committed ? fwd_tdata : i_order_tdata;
  assign msg_tlast         = i_committed ? fwd_tlast : i_order_tlast;
  assign fwd_tready        = i_committed ? msg_tready : 1'b1;

  // The engine reads tuser on first beats only, so it is formed from every beat alike.
  always_comb begin
    msg_tuser = '0;
    msg_tuser[LENGTH_W-1:0] = LENGTH_W'(MESSAGE_BYTES);
    msg_tuser[CONNECTION_LSB+:CONNECTION_FIELD_W] =
        CONNECTION_FIELD_W'(msg_tdata[ACCOUNT_LSB+:CONNECTION_W]);
    msg_tuser[SPECULATIVE_BIT] = !i_committed;
  end

  // VERDICTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_inside_r <= 1'b0;
    end else if (fwd_tvalid && fwd_tready) begin
      fwd_inside_r <= !fwd_tlast;
    end
  end

  assign verdict_valid = !i_committed && ((fwd_tvalid && !fwd_inside_r) || rej_tvalid);
  assign verdict_pass  = fwd_tvalid;

  // RISK GATE
  prg_top #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS)
  ) gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_order_tvalid    (gate_order_tvalid),
      .o_order_tready    (gate_order_tready),
      .i_order_tdata     (i_order_tdata),
      .i_order_tlast     (i_order_tlast),
      .i_report_tvalid   (i_report_tvalid),
      .o_report_tready   (o_report_tready),
      .i_report_tdata    (i_report_tdata),
      .i_report_tlast    (i_report_tlast),
      .o_fwd_tvalid      (fwd_tvalid),
      .i_fwd_tready      (fwd_tready),
      .o_fwd_tdata       (fwd_tdata),
      .o_fwd_tlast       (fwd_tlast),
      .o_rej_tvalid      (rej_tvalid),
      .i_rej_tready      (1'b1),
      .o_rej_tdata       (rej_tdata),
      .o_rej_tlast       (rej_tlast),
      .i_refp_valid      (i_refp_valid),
      .o_refp_ready      (o_refp_ready),
      .i_refp_instrument (i_refp_instrument),
      .i_refp_price      (i_refp_price),
      .i_refp_price_valid(i_refp_price_valid),
      .i_refp_halt       (i_refp_halt),
      .i_kill            (i_kill),
      .i_csr_awvalid     (i_gate_csr_awvalid),
      .o_csr_awready     (o_gate_csr_awready),
      .i_csr_awaddr      (i_gate_csr_awaddr),
      .i_csr_wvalid      (i_gate_csr_wvalid),
      .o_csr_wready      (o_gate_csr_wready),
      .i_csr_wdata       (i_gate_csr_wdata),
      .i_csr_wstrb       (i_gate_csr_wstrb),
      .o_csr_bvalid      (o_gate_csr_bvalid),
      .i_csr_bready      (i_gate_csr_bready),
      .o_csr_bresp       (o_gate_csr_bresp),
      .i_csr_arvalid     (i_gate_csr_arvalid),
      .o_csr_arready     (o_gate_csr_arready),
      .i_csr_araddr      (i_gate_csr_araddr),
      .o_csr_rvalid      (o_gate_csr_rvalid),
      .i_csr_rready      (i_gate_csr_rready),
      .o_csr_rdata       (o_gate_csr_rdata),
      .o_csr_rresp       (o_gate_csr_rresp)
  );

  // ORDER-ENTRY ENGINE
  prg_oe_top #(
      .CONNECTIONS(CONNECTIONS),
      .SEND_BUFFER(SEND_BUFFER)
  ) engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_msg_tvalid    (msg_tvalid),
      .o_msg_tready    (msg_tready),
      .i_msg_tdata     (msg_tdata),
      .i_msg_tkeep     ('1),
      .i_msg_tlast     (msg_tlast),
      .i_msg_tuser     (msg_tuser),
      .i_verdict_valid (verdict_valid),
      .o_verdict_ready (verdict_ready),
      .i_verdict_pass  (verdict_pass),
      .o_conn_ready    (o_conn_ready),
      .o_app_tvalid    (o_app_tvalid),
      .i_app_tready    (i_app_tready),
      .o_app_tdata     (o_app_tdata),
      .o_app_tkeep     (o_app_tkeep),
      .o_app_tlast     (o_app_tlast),
      .o_app_tuser     (o_app_tuser),
      .o_mac_tx_tvalid (o_mac_tx_tvalid),
      .i_mac_tx_tready (i_mac_tx_tready),
      .o_mac_tx_tdata  (o_mac_tx_tdata),
      .o_mac_tx_tkeep  (o_mac_tx_tkeep),
      .o_mac_tx_tlast  (o_mac_tx_tlast),
      .o_mac_tx_tuser  (o_mac_tx_tuser),
      .i_mac_rx_tvalid (i_mac_rx_tvalid),
      .i_mac_rx_tdata  (i_mac_rx_tdata),
      .i_mac_rx_tkeep  (i_mac_rx_tkeep),
      .i_mac_rx_tlast  (i_mac_rx_tlast),
      .i_mac_rx_tuser  (i_mac_rx_tuser),
      .i_host_tx_tvalid(i_host_tx_tvalid),
      .o_host_tx_tready(o_host_tx_tready),
      .i_host_tx_tdata (i_host_tx_tdata),
      .i_host_tx_tkeep (i_host_tx_tkeep),
      .i_host_tx_tlast (i_host_tx_tlast),
      .o_host_rx_tvalid(o_host_rx_tvalid),
      .i_host_rx_tready(i_host_rx_tready),
      .o_host_rx_tdata (o_host_rx_tdata),
      .o_host_rx_tkeep (o_host_rx_tkeep),
      .o_host_rx_tlast (o_host_rx_tlast),
      .o_host_rx_tuser (o_host_rx_tuser),
      .i_csr_awvalid   (i_oe_csr_awvalid),
      .o_csr_awready   (o_oe_csr_awready),
      .i_csr_awaddr    (i_oe_csr_awaddr),
      .i_csr_wvalid    (i_oe_csr_wvalid),
      .o_csr_wready    (o_oe_csr_wready),
      .i_csr_wdata     (i_oe_csr_wdata),
      .i_csr_wstrb     (i_oe_csr_wstrb),
      .o_csr_bvalid    (o_oe_csr_bvalid),
      .i_csr_bready    (i_oe_csr_bready),
      .o_csr_bresp     (o_oe_csr_bresp),
      .i_csr_arvalid   (i_oe_csr_arvalid),
      .o_csr_arready   (o_oe_csr_arready),
      .i_csr_araddr    (i_oe_csr_araddr),
      .o_csr_rvalid    (o_oe_csr_rvalid),
      .i_csr_rready    (i_oe_csr_rready),
      .o_csr_rdata     (o_oe_csr_rdata),
      .o_csr_rresp     (o_oe_csr_rresp),
      .o_irq           (o_irq)
  );

`ifndef SYNTHESIS
  // FORK AND VERDICT ASSERTIONS
  logic [BEAT_W:0] order_beat;
  logic [BEAT_W:0] message_beat;
  logic            gate_take;
  logic            message_take;

  assign order_beat   = {i_order_tlast, i_order_tdata};
  assign message_beat = {msg_tlast, msg_tdata};
  assign gate_take    = gate_order_tvalid && gate_order_tready;
  assign message_take = msg_tvalid && msg_tready;

  a_fork_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_committed |-> gate_take == message_take);
  a_gate_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gate_order_tvalid && !gate_order_tready |=> gate_order_tvalid && $stable(
      order_beat
  ));
  a_message_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      msg_tvalid && !msg_tready |=> msg_tvalid && $stable(
      message_beat
  ));
  a_strategy_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_order_tvalid && !o_order_tready |=> i_order_tvalid && $stable(
      order_beat
  ));
  a_forward_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_tvalid |-> fwd_tready);
  a_verdict_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_valid |-> verdict_ready);
  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_committed));
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fwd_tvalid && rej_tvalid));
`endif

endmodule
