// Pre-trade risk gate: order path, commit sequence and register port.
module prg_top
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS    = 16,
    parameter int unsigned INSTRUMENTS = 1024,
    parameter int unsigned OPEN_ORDERS = 4096
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // ORDER IN
    input  logic                  i_order_tvalid,
    output logic                  o_order_tready,
    input  logic [    DATA_W-1:0] i_order_tdata,
    input  logic                  i_order_tlast,
    // REPORT IN
    input  logic                  i_report_tvalid,
    output logic                  o_report_tready,
    input  logic [    DATA_W-1:0] i_report_tdata,
    input  logic                  i_report_tlast,
    // FORWARD OUT
    output logic                  o_fwd_tvalid,
    input  logic                  i_fwd_tready,
    output logic [    DATA_W-1:0] o_fwd_tdata,
    output logic                  o_fwd_tlast,
    // REJECT OUT
    output logic                  o_rej_tvalid,
    input  logic                  i_rej_tready,
    output logic [    DATA_W-1:0] o_rej_tdata,
    output logic                  o_rej_tlast,
    // REFERENCE PRICE SIDE PORT
    input  logic                  i_refp_valid,
    output logic                  o_refp_ready,
    input  logic [          15:0] i_refp_instrument,
    input  logic [   PRICE_W-1:0] i_refp_price,
    input  logic                  i_refp_price_valid,
    input  logic                  i_refp_halt,
    // KILL
    input  logic                  i_kill,
    // CSR
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp
);

  localparam int unsigned SETS = OPEN_ORDERS / OOT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);

  // PARAMETER CHECKS
  function automatic bit size_allowed(input int unsigned value, input int unsigned low,
                                      input int unsigned high);
    return value >= low && value <= high && (value & (value - 1)) == 0;
  endfunction

  if (!size_allowed(ACCOUNTS, 4, MAX_ACCOUNTS)) begin : gen_bad_accounts
    $fatal(1, "ACCOUNTS is %0d but must be a power of two from 4 to 64", ACCOUNTS);
  end
  if (!size_allowed(INSTRUMENTS, 256, 4096)) begin : gen_bad_instruments
    $fatal(1, "INSTRUMENTS is %0d but must be a power of two from 256 to 4096", INSTRUMENTS);
  end
  if (!size_allowed(OPEN_ORDERS, 512, 8192)) begin : gen_bad_open_orders
    $fatal(1, "OPEN_ORDERS is %0d but must be a power of two from 512 to 8192", OPEN_ORDERS);
  end

  // PIPELINE CONTROL
  logic advance;
  logic init_done;
  logic ref_init_done;
  logic ledger_init_done;
  logic oot_init_done;

  // ORDER PATH
  beat_t s0_beat;
  logic s1_lookup;
  order_beat_t s1_order;
  logic s4_first;
  reason_e s4_reason;
  inst_limit_t s2_inst_limit;
  acct_limit_t s2_acct_limit;
  reference_t s2_reference;
  logic s7_pass;
  reason_e s7_reason;
  logic signed [LEDGER_W+1:0] s7_long_room;
  logic signed [LEDGER_W+1:0] s7_short_room;

  // COMMIT SEQUENCE
  event_t event_s4;
  event_t event_s5;
  event_t event_s6;
  event_t event_s7;
  report_key_t s5_report_key;
  logic s7_duplicate;
  logic s7_full;
  logic s7_saturated;
  logic s7_long_fail;
  logic s7_short_fail;
  logic s7_account_empty;
  logic s7_global_empty;
  logic s7_report_hit;
  logic [QUANTITY_W-1:0] s7_report_leaves;
  logic report_malformed;
  logic report_committed;
  logic report_unknown;
  logic report_overfill;
  logic report_mismatch;
  logic saturation_event;

  // OUTPUT EVENTS
  logic out_valid;
  logic out_pass;
  reason_e out_reason;

  // REGISTERS TO UNITS
  logic kill_bit;
  logic [ACCOUNTS-1:0] account_kill;
  logic [CSR_DATA_W-1:0] window_length;
  logic [BUCKET_W-1:0] global_depth;
  logic [BUCKET_W-1:0] global_refill;
  logic inst_write;
  logic [INSTRUMENT_FIELD_W-1:0] inst_index;
  inst_limit_t inst_data;
  logic acct_write;
  logic [ACCOUNT_FIELD_W-1:0] acct_index;
  acct_limit_t acct_data;
  logic ref_write;
  logic [INSTRUMENT_FIELD_W-1:0] ref_index;
  reference_t ref_data;
  logic commit;
  logic commit_busy;
  logic active_bank;
  logic [TIME_W-1:0] time_count;
  logic [WINDOW_W-1:0] window_count;

  // DEBUG ACCESS
  logic ledger_debug_read;
  logic [ACCOUNT_FIELD_W-1:0] ledger_debug_account;
  logic [INSTRUMENT_FIELD_W-1:0] ledger_debug_instrument;
  logic ledger_debug_done;
  ledger_entry_t ledger_debug_entry;
  logic ledger_restore;
  ledger_entry_t ledger_restore_entry;
  logic ledger_restore_ready;
  logic oot_debug_read;
  logic [SET_W-1:0] oot_debug_set;
  logic oot_debug_done;
  oot_way_view_t [OOT_WAYS-1:0] oot_debug_row;

  assign init_done = ref_init_done & ledger_init_done & oot_init_done;

  // INGRESS
  prg_ingress #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .i_init_done       (init_done),
      .i_order_tvalid    (i_order_tvalid),
      .o_order_tready    (o_order_tready),
      .i_order_tdata     (i_order_tdata),
      .i_order_tlast     (i_order_tlast),
      .i_report_tvalid   (i_report_tvalid),
      .o_report_tready   (o_report_tready),
      .i_report_tdata    (i_report_tdata),
      .i_report_tlast    (i_report_tlast),
      .o_beat            (s0_beat),
      .o_s1_lookup       (s1_lookup),
      .o_s1_order        (s1_order),
      .o_s4_first        (s4_first),
      .o_s4_reason       (s4_reason),
      .o_event_s4        (event_s4),
      .o_event_s5        (event_s5),
      .o_event_s6        (event_s6),
      .o_event_s7        (event_s7),
      .o_report_malformed(report_malformed)
  );

  // LIMIT AND REFERENCE TABLES
  prg_ref #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ref (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .i_init_done       (init_done),
      .o_init_done       (ref_init_done),
      .i_beat            (s0_beat),
      .i_s1_lookup       (s1_lookup),
      .i_s1_order        (s1_order),
      .o_s2_inst_limit   (s2_inst_limit),
      .o_s2_acct_limit   (s2_acct_limit),
      .o_s2_reference    (s2_reference),
      .i_refp_valid      (i_refp_valid),
      .o_refp_ready      (o_refp_ready),
      .i_refp_instrument (i_refp_instrument),
      .i_refp_price      (i_refp_price),
      .i_refp_price_valid(i_refp_price_valid),
      .i_refp_halt       (i_refp_halt),
      .i_inst_write      (inst_write),
      .i_inst_index      (inst_index),
      .i_inst_data       (inst_data),
      .i_acct_write      (acct_write),
      .i_acct_index      (acct_index),
      .i_acct_data       (acct_data),
      .i_ref_write       (ref_write),
      .i_ref_index       (ref_index),
      .i_ref_data        (ref_data),
      .i_commit          (commit),
      .o_busy            (commit_busy),
      .o_active_bank     (active_bank)
  );

  // STATELESS CHECKS AND FINAL VERDICT
  prg_check #(
      .ACCOUNTS(ACCOUNTS)
  ) u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .i_s1_order        (s1_order),
      .i_s2_inst_limit   (s2_inst_limit),
      .i_s2_acct_limit   (s2_acct_limit),
      .i_s2_reference    (s2_reference),
      .i_s4_first        (s4_first),
      .i_s4_reason       (s4_reason),
      .i_kill            (i_kill),
      .i_kill_bit        (kill_bit),
      .i_account_kill    (account_kill),
      .i_s7_duplicate    (s7_duplicate),
      .i_s7_full         (s7_full),
      .i_s7_saturated    (s7_saturated),
      .i_s7_long_fail    (s7_long_fail),
      .i_s7_short_fail   (s7_short_fail),
      .i_s7_account_empty(s7_account_empty),
      .i_s7_global_empty (s7_global_empty),
      .o_s7_long_room    (s7_long_room),
      .o_s7_short_room   (s7_short_room),
      .o_s7_pass         (s7_pass),
      .o_s7_reason       (s7_reason)
  );

  // OPEN-ORDER TABLE
  prg_oot #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS)
  ) u_oot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .o_init_done       (oot_init_done),
      .i_event_s4        (event_s4),
      .i_event_s5        (event_s5),
      .i_event_s6        (event_s6),
      .i_event_s7        (event_s7),
      .i_s7_pass         (s7_pass),
      .o_s5_report_key   (s5_report_key),
      .o_s7_duplicate    (s7_duplicate),
      .o_s7_full         (s7_full),
      .o_s7_report_hit   (s7_report_hit),
      .o_s7_report_leaves(s7_report_leaves),
      .o_report_committed(report_committed),
      .o_report_unknown  (report_unknown),
      .o_report_overfill (report_overfill),
      .o_report_mismatch (report_mismatch),
      .i_debug_read      (oot_debug_read),
      .i_debug_set       (oot_debug_set),
      .o_debug_done      (oot_debug_done),
      .o_debug_row       (oot_debug_row)
  );

  // POSITION LEDGER
  prg_ledger #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ledger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .o_init_done       (ledger_init_done),
      .i_event_s4        (event_s4),
      .i_event_s5        (event_s5),
      .i_event_s6        (event_s6),
      .i_event_s7        (event_s7),
      .i_s5_report_key   (s5_report_key),
      .i_s7_long_room    (s7_long_room),
      .i_s7_short_room   (s7_short_room),
      .i_s7_pass         (s7_pass),
      .i_s7_report_hit   (s7_report_hit),
      .i_s7_report_leaves(s7_report_leaves),
      .o_s7_saturated    (s7_saturated),
      .o_s7_long_fail    (s7_long_fail),
      .o_s7_short_fail   (s7_short_fail),
      .o_saturation_event(saturation_event),
      .i_debug_read      (ledger_debug_read),
      .i_debug_account   (ledger_debug_account),
      .i_debug_instrument(ledger_debug_instrument),
      .o_debug_done      (ledger_debug_done),
      .o_debug_entry     (ledger_debug_entry),
      .i_restore         (ledger_restore),
      .i_restore_entry   (ledger_restore_entry),
      .o_restore_ready   (ledger_restore_ready)
  );

  // RATE LIMITS AND TIME BASE
  prg_rate #(
      .ACCOUNTS(ACCOUNTS)
  ) u_rate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (advance),
      .i_s2_acct_limit   (s2_acct_limit),
      .i_event_s4        (event_s4),
      .i_event_s7        (event_s7),
      .i_s7_pass         (s7_pass),
      .i_window_length   (window_length),
      .i_global_depth    (global_depth),
      .i_global_refill   (global_refill),
      .o_s7_account_empty(s7_account_empty),
      .o_s7_global_empty (s7_global_empty),
      .o_time            (time_count),
      .o_window          (window_count)
  );

  // DELAY LINE AND OUTPUTS
  prg_egress u_egress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat      (s0_beat),
      .i_s7_pass   (s7_pass),
      .i_s7_reason (s7_reason),
      .o_advance   (advance),
      .o_fwd_tvalid(o_fwd_tvalid),
      .i_fwd_tready(i_fwd_tready),
      .o_fwd_tdata (o_fwd_tdata),
      .o_fwd_tlast (o_fwd_tlast),
      .o_rej_tvalid(o_rej_tvalid),
      .i_rej_tready(i_rej_tready),
      .o_rej_tdata (o_rej_tdata),
      .o_rej_tlast (o_rej_tlast),
      .o_out_valid (out_valid),
      .o_out_pass  (out_pass),
      .o_out_reason(out_reason)
  );

  // REGISTERS
  prg_csr #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS)
  ) u_csr (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_csr_awvalid            (i_csr_awvalid),
      .o_csr_awready            (o_csr_awready),
      .i_csr_awaddr             (i_csr_awaddr),
      .i_csr_wvalid             (i_csr_wvalid),
      .o_csr_wready             (o_csr_wready),
      .i_csr_wdata              (i_csr_wdata),
      .i_csr_wstrb              (i_csr_wstrb),
      .o_csr_bvalid             (o_csr_bvalid),
      .i_csr_bready             (i_csr_bready),
      .o_csr_bresp              (o_csr_bresp),
      .i_csr_arvalid            (i_csr_arvalid),
      .o_csr_arready            (o_csr_arready),
      .i_csr_araddr             (i_csr_araddr),
      .o_csr_rvalid             (o_csr_rvalid),
      .i_csr_rready             (i_csr_rready),
      .o_csr_rdata              (o_csr_rdata),
      .o_csr_rresp              (o_csr_rresp),
      .i_init_done              (init_done),
      .i_commit_busy            (commit_busy),
      .i_active_bank            (active_bank),
      .i_kill                   (i_kill),
      .o_kill                   (kill_bit),
      .o_account_kill           (account_kill),
      .o_window_length          (window_length),
      .o_global_depth           (global_depth),
      .o_global_refill          (global_refill),
      .o_inst_write             (inst_write),
      .o_inst_index             (inst_index),
      .o_inst_data              (inst_data),
      .o_acct_write             (acct_write),
      .o_acct_index             (acct_index),
      .o_acct_data              (acct_data),
      .o_ref_write              (ref_write),
      .o_ref_index              (ref_index),
      .o_ref_data               (ref_data),
      .o_commit                 (commit),
      .i_time                   (time_count),
      .i_window                 (window_count),
      .i_out_valid              (out_valid),
      .i_out_pass               (out_pass),
      .i_out_reason             (out_reason),
      .i_report_malformed       (report_malformed),
      .i_report_committed       (report_committed),
      .i_report_type            (event_s7.report_type),
      .i_report_unknown         (report_unknown),
      .i_report_overfill        (report_overfill),
      .i_report_mismatch        (report_mismatch),
      .i_saturation_event       (saturation_event),
      .o_ledger_debug_read      (ledger_debug_read),
      .o_ledger_debug_account   (ledger_debug_account),
      .o_ledger_debug_instrument(ledger_debug_instrument),
      .i_ledger_debug_done      (ledger_debug_done),
      .i_ledger_debug_entry     (ledger_debug_entry),
      .o_ledger_restore         (ledger_restore),
      .o_ledger_restore_entry   (ledger_restore_entry),
      .i_ledger_restore_ready   (ledger_restore_ready),
      .o_oot_debug_read         (oot_debug_read),
      .o_oot_debug_set          (oot_debug_set),
      .i_oot_debug_done         (oot_debug_done),
      .i_oot_debug_row          (oot_debug_row)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  order_ready_only_in_ready_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_order_tready |-> advance);

  single_output_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fwd_tvalid && o_rej_tvalid));

  no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !o_order_tready && !o_report_tready && !o_refp_ready);
`endif

endmodule
