// Position ledger with the final verdict closed around it, as prg_check would drive it.
module prg_ledger_tb
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS    = 4,
    parameter int unsigned INSTRUMENTS = 256
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_advance,
    output logic                                   o_init_done,
    input  event_t                                 i_event_s4,
    input  event_t                                 i_event_s5,
    input  event_t                                 i_event_s6,
    input  event_t                                 i_event_s7,
    input  report_key_t                            i_s5_report_key,
    input  logic signed   [          LEDGER_W+1:0] i_s7_long_room,
    input  logic signed   [          LEDGER_W+1:0] i_s7_short_room,
    input  logic                                   i_s7_report_hit,
    input  logic          [        QUANTITY_W-1:0] i_s7_report_leaves,
    // OTHER CHECKS, FROM THE TESTBENCH
    input  logic                                   i_other_fail,
    input  logic                                   i_idle_pass,
    output logic                                   o_s7_pass,
    output logic                                   o_s7_saturated,
    output logic                                   o_s7_long_fail,
    output logic                                   o_s7_short_fail,
    output logic                                   o_saturation_event,
    input  logic                                   i_debug_read,
    input  logic          [   ACCOUNT_FIELD_W-1:0] i_debug_account,
    input  logic          [INSTRUMENT_FIELD_W-1:0] i_debug_instrument,
    output logic                                   o_debug_done,
    output ledger_entry_t                          o_debug_entry,
    input  logic                                   i_restore,
    input  ledger_entry_t                          i_restore_entry,
    output logic                                   o_restore_ready
);

  // FINAL VERDICT
  always_comb begin
    if (i_event_s7.kind == EVENT_ORDER) begin
      o_s7_pass = !o_s7_saturated && !o_s7_long_fail && !o_s7_short_fail && !i_other_fail;
    end else begin
      o_s7_pass = i_idle_pass;
    end
  end

  // UNIT UNDER TEST
  prg_ledger #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_ledger (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (i_advance),
      .o_init_done       (o_init_done),
      .i_event_s4        (i_event_s4),
      .i_event_s5        (i_event_s5),
      .i_event_s6        (i_event_s6),
      .i_event_s7        (i_event_s7),
      .i_s5_report_key   (i_s5_report_key),
      .i_s7_long_room    (i_s7_long_room),
      .i_s7_short_room   (i_s7_short_room),
      .i_s7_pass         (o_s7_pass),
      .i_s7_report_hit   (i_s7_report_hit),
      .i_s7_report_leaves(i_s7_report_leaves),
      .o_s7_saturated    (o_s7_saturated),
      .o_s7_long_fail    (o_s7_long_fail),
      .o_s7_short_fail   (o_s7_short_fail),
      .o_saturation_event(o_saturation_event),
      .i_debug_read      (i_debug_read),
      .i_debug_account   (i_debug_account),
      .i_debug_instrument(i_debug_instrument),
      .o_debug_done      (o_debug_done),
      .o_debug_entry     (o_debug_entry),
      .i_restore         (i_restore),
      .i_restore_entry   (i_restore_entry),
      .o_restore_ready   (o_restore_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stimulus legality, as the ingress and the register block guarantee it
  orders_four_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_s4.kind == EVENT_ORDER |->
      i_event_s5.kind != EVENT_ORDER && i_event_s6.kind != EVENT_ORDER &&
      i_event_s7.kind != EVENT_ORDER);

  events_hold_in_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
      {i_event_s4, i_event_s5, i_event_s6, i_event_s7}
  ));

  restore_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore |-> $past(o_restore_ready));
`endif

endmodule
