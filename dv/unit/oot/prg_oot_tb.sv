// Open-order table with the final verdict closed around it, as prg_check would drive it.
module prg_oot_tb
  import prg_pkg::*;
#(
    parameter  int unsigned ACCOUNTS    = 4,
    parameter  int unsigned INSTRUMENTS = 256,
    parameter  int unsigned OPEN_ORDERS = 512,
    localparam int unsigned SETS        = OPEN_ORDERS / OOT_WAYS,
    localparam int unsigned SET_W       = $clog2(SETS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_advance,
    output logic                           o_init_done,
    input  event_t                         i_event_s4,
    input  event_t                         i_event_s5,
    input  event_t                         i_event_s6,
    input  event_t                         i_event_s7,
    // OTHER CHECKS, FROM THE TESTBENCH
    input  logic                           i_other_fail,
    input  logic                           i_idle_pass,
    output logic                           o_s7_pass,
    output report_key_t                    o_s5_report_key,
    output logic                           o_s7_duplicate,
    output logic                           o_s7_full,
    output logic                           o_s7_report_hit,
    output logic          [QUANTITY_W-1:0] o_s7_report_leaves,
    output logic                           o_report_committed,
    output logic                           o_report_unknown,
    output logic                           o_report_overfill,
    output logic                           o_report_mismatch,
    input  logic                           i_debug_read,
    input  logic          [     SET_W-1:0] i_debug_set,
    output logic                           o_debug_done,
    output oot_way_view_t [  OOT_WAYS-1:0] o_debug_row
);

  // FINAL VERDICT
  always_comb begin
    if (i_event_s7.kind == EVENT_ORDER) begin
      o_s7_pass = !o_s7_duplicate && !o_s7_full && !i_other_fail;
    end else begin
      o_s7_pass = i_idle_pass;
    end
  end

  // UNIT UNDER TEST
  prg_oot #(
      .ACCOUNTS   (ACCOUNTS),
      .INSTRUMENTS(INSTRUMENTS),
      .OPEN_ORDERS(OPEN_ORDERS)
  ) u_oot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_advance         (i_advance),
      .o_init_done       (o_init_done),
      .i_event_s4        (i_event_s4),
      .i_event_s5        (i_event_s5),
      .i_event_s6        (i_event_s6),
      .i_event_s7        (i_event_s7),
      .i_s7_pass         (o_s7_pass),
      .o_s5_report_key   (o_s5_report_key),
      .o_s7_duplicate    (o_s7_duplicate),
      .o_s7_full         (o_s7_full),
      .o_s7_report_hit   (o_s7_report_hit),
      .o_s7_report_leaves(o_s7_report_leaves),
      .o_report_committed(o_report_committed),
      .o_report_unknown  (o_report_unknown),
      .o_report_overfill (o_report_overfill),
      .o_report_mismatch (o_report_mismatch),
      .i_debug_read      (i_debug_read),
      .i_debug_set       (i_debug_set),
      .o_debug_done      (o_debug_done),
      .o_debug_row       (o_debug_row)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stimulus legality, as the ingress guarantees it
  orders_four_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_s4.kind == EVENT_ORDER |->
      i_event_s5.kind != EVENT_ORDER && i_event_s6.kind != EVENT_ORDER &&
      i_event_s7.kind != EVENT_ORDER);

  events_hold_in_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
      {i_event_s4, i_event_s5, i_event_s6, i_event_s7}
  ));
`endif

endmodule
