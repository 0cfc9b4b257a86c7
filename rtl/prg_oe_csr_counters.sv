// Event counters and interrupt status of the order-entry registers.
module prg_oe_csr_counters
  import prg_oe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // COUNTED EVENTS
    input txin_events_t i_txin_events,
    input txbuf_events_t i_txbuf_events,
    input sched_events_t i_sched_events,
    input txframe_events_t i_txframe_events,
    input rxparse_events_t i_rxparse_events,
    input conn_events_t i_conn_events,
    // COUNTERS
    input logic i_counter_clear,
    output logic [CSR_DATA_W-1:0] o_counters[COUNTERS],
    // INTERRUPT
    input logic [IRQ_BITS-1:0] i_irq_clear,
    input logic [IRQ_BITS-1:0] i_irq_enable,
    output logic [IRQ_BITS-1:0] o_irq_status,
    output logic o_irq
);

  localparam int unsigned COUNT_STEP_W = DESC_INDEX_W + 1;  // largest count of one event

  typedef logic [CSR_DATA_W-1:0] word_t;
  typedef logic [COUNT_STEP_W-1:0] step_t;

  // INTERRUPTS
  logic [IRQ_BITS-1:0] irq_event;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic irq_r;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_MSG_DROP]     = i_txin_events.drop_length || i_txin_events.drop_connection
        || i_txin_events.drop_room || i_txin_events.drop_gap || i_txin_events.drop_short
        || i_txin_events.drop_long;
    irq_event[IRQ_LATE_VERDICT] = i_sched_events.late_verdict;
    irq_event[IRQ_RX_DROP] = i_rxparse_events.drop_app_room || i_rxparse_events.drop_host_room;
    irq_event[IRQ_RX_ERROR] = i_rxparse_events.bad_checksum || i_rxparse_events.bad_fcs
        || i_rxparse_events.truncated || i_rxparse_events.oversize;
    irq_event[IRQ_DRAINED] = i_conn_events.drained;
    irq_event[IRQ_PEER_RESET] = i_conn_events.peer_reset;
    irq_event[IRQ_FAILED] = i_conn_events.failed;
    irq_event[IRQ_PEER_FIN] = i_conn_events.fin;
  end

  // An event in the cycle of a clearing write sets its bit again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~i_irq_clear) | irq_event;
      irq_r        <= |(irq_status_r & i_irq_enable);
    end
  end

  assign o_irq_status = irq_status_r;
  assign o_irq = irq_r;

  // EVENT COUNTERS
  word_t counter_r[COUNTERS];
  logic [COUNTERS-1:0] counter_event;
  step_t counter_step[COUNTERS];
  step_t discarded;

  always_comb begin
    counter_event                                = '0;
    counter_event[int'(COUNT_MSG_ACCEPTED)]      = i_txin_events.accepted;
    counter_event[int'(COUNT_MSG_DROP_LENGTH)]   = i_txin_events.drop_length;
    counter_event[int'(COUNT_MSG_DROP_CONN)]     = i_txin_events.drop_connection;
    counter_event[int'(COUNT_MSG_DROP_ROOM)]     = i_txin_events.drop_room;
    counter_event[int'(COUNT_MSG_DROP_GAP)]      = i_txin_events.drop_gap;
    counter_event[int'(COUNT_MSG_DROP_SHORT)]    = i_txin_events.drop_short;
    counter_event[int'(COUNT_MSG_DROP_LONG)]     = i_txin_events.drop_long;
    counter_event[int'(COUNT_VERDICT_PASS)]      = i_txin_events.verdict_pass;
    counter_event[int'(COUNT_VERDICT_CANCEL)]    = i_txin_events.verdict_cancel;
    counter_event[int'(COUNT_MSG_CANCELLED)]     = i_sched_events.cancelled;
    counter_event[int'(COUNT_MSG_DROPPED_HEAD)]  = i_sched_events.dropped_head;
    counter_event[int'(COUNT_LATE_VERDICT)]      = i_sched_events.late_verdict;
    counter_event[int'(COUNT_TX_MESSAGE_FRAMES)] = i_txframe_events.message_frame;
    counter_event[int'(COUNT_TX_ACK_FRAMES)]     = i_txframe_events.ack_frame;
    counter_event[int'(COUNT_TX_HOST_FRAMES)]    = i_txframe_events.host_frame;
    counter_event[int'(COUNT_TX_ABORTED_FRAMES)] = i_txframe_events.aborted_frame;
    counter_event[int'(COUNT_RX_FRAMES)]         = i_rxparse_events.frame;
    counter_event[int'(COUNT_RX_APP_SEGMENTS)]   = i_rxparse_events.app_segment;
    counter_event[int'(COUNT_RX_HOST_FRAMES)]    = i_rxparse_events.host_frame;
    counter_event[int'(COUNT_RX_DROP_APP_ROOM)]  = i_rxparse_events.drop_app_room;
    counter_event[int'(COUNT_RX_DROP_HOST_ROOM)] = i_rxparse_events.drop_host_room;
    counter_event[int'(COUNT_RX_BAD_CHECKSUM)]   = i_rxparse_events.bad_checksum;
    counter_event[int'(COUNT_RX_BAD_FCS)]        = i_rxparse_events.bad_fcs;
    counter_event[int'(COUNT_RX_DELIVERED)]      = i_conn_events.delivered;
    counter_event[int'(COUNT_RX_TRIMMED)]        = i_conn_events.trimmed;
    counter_event[int'(COUNT_RX_OUT_OF_ORDER)]   = i_conn_events.out_of_order;
    counter_event[int'(COUNT_RX_OLD)]            = i_conn_events.old_segment;
    counter_event[int'(COUNT_ACKS)]              = i_conn_events.acked;
    counter_event[int'(COUNT_LATE_PASS)]         = i_sched_events.late_pass;
    counter_event[int'(COUNT_LATE_CANCEL)]       = i_sched_events.late_cancel;
    counter_event[int'(COUNT_TX_RETRANSMIT)]     = i_txframe_events.retransmit_frame;
    counter_event[int'(COUNT_TX_PROBE)]          = i_txframe_events.probe_frame;
    counter_event[int'(COUNT_DUP_ACKS)]          = i_conn_events.dup_ack;
    counter_event[int'(COUNT_FAST_RETRANSMITS)]  = i_conn_events.fast_retransmit;
    counter_event[int'(COUNT_TIMEOUTS)]          = i_conn_events.timeout;
    counter_event[int'(COUNT_RX_RESETS)]         = i_conn_events.peer_reset;
    counter_event[int'(COUNT_RX_CHALLENGES)]     = i_conn_events.challenge;
    counter_event[int'(COUNT_RX_FINS)]           = i_conn_events.fin;
    counter_event[int'(COUNT_RX_TRUNCATED)]      = i_rxparse_events.truncated;
    counter_event[int'(COUNT_RX_OVERSIZE)]       = i_rxparse_events.oversize;
    counter_event[int'(COUNT_TX_HOST_DISCARDS)]  = i_txframe_events.host_discard;
  end

  // The send buffer reports released and discarded messages as counts
  assign discarded = step_t'(i_txbuf_events.discarded);

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_step[counter] = step_t'(counter_event[counter]);
    end
    counter_step[int'(COUNT_MSG_ACKED)] = step_t'(i_txbuf_events.acked);
    counter_step[int'(COUNT_DISCARDED_ABORT)] =
        (i_txbuf_events.discard_reason == CLOSE_ABORT) ? discarded : '0;
    counter_step[int'(COUNT_DISCARDED_RESET)] =
        (i_txbuf_events.discard_reason == CLOSE_RESET) ? discarded : '0;
    counter_step[int'(COUNT_DISCARDED_FAILED)] =
        (i_txbuf_events.discard_reason == CLOSE_FAILED) ? discarded : '0;
  end

  // Saturating add, the carry out selects all ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_counter_clear) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counter_r[counter] <= '0;
      end
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        logic [CSR_DATA_W:0] sum;
        sum = {1'b0, counter_r[counter]} + (CSR_DATA_W + 1)'(counter_step[counter]);
        counter_r[counter] <= sum[CSR_DATA_W] ? '1 : sum[CSR_DATA_W-1:0];
      end
    end
  end

  assign o_counters = counter_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == $past(
      |(irq_status_r & i_irq_enable)
  ));

  irq_event_sets_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_event != '0 |=> (irq_status_r & $past(
      irq_event
  )) == $past(
      irq_event
  ));

  // The checks read packed copies, because Verilator rejects $past of an unpacked array
  // element and samples it wrongly through a net assigned from one.
  word_t [COUNTERS-1:0] count_view;
  step_t [COUNTERS-1:0] step_view;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_view[counter] = counter_r[counter];
      step_view[counter]  = counter_step[counter];
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter_checks
    counter_steps_by_its_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_counter_clear |=> 33'(count_view[counter]) == ($past(
        33'(count_view[counter]) + 33'(step_view[counter])
    ) > 33'(32'hFFFF_FFFF) ? 33'(32'hFFFF_FFFF) : $past(
        33'(count_view[counter]) + 33'(step_view[counter])
    )));

    counter_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_counter_clear |=> count_view[counter] == '0);
  end
`endif

endmodule
