// MAC transmit output register, abort mark and frame-end report of the frame builder.
module prg_oe_txframe_out
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    // NEXT BEAT
    input logic i_beat_valid,
    input logic [BEAT_W-1:0] i_beat_data,
    input logic [BEAT_BYTES-1:0] i_beat_keep,
    input logic i_beat_last,
    input logic i_mark_forced,  // dropped message or killed frame
    input logic i_mark_verdict,  // speculative message
    input logic [CONNECTIONS-1:0] i_kill_select,  // the frame's connection, none for host frames
    input logic [CONNECTIONS-1:0] i_close,
    input logic [CONNECTIONS-1:0] i_close_now,  // close of this cycle, of any kind
    input frame_done_t i_frame,  // report fields, good and late ignored
    output logic o_advance,
    // VERDICTS
    input verdict_state_e i_verdict_state[VERDICTS],
    // MAC TRANSMIT OUT
    output logic o_mac_tx_tvalid,
    input logic i_mac_tx_tready,
    output logic [BEAT_W-1:0] o_mac_tx_tdata,
    output logic [BEAT_BYTES-1:0] o_mac_tx_tkeep,
    output logic o_mac_tx_tlast,
    output logic o_mac_tx_tuser,
    // FRAME END
    output logic o_frame_done_valid,
    output frame_done_t o_frame_done,
    output txframe_events_t o_events
);

  logic                          load;
  logic                          mac_valid_r;
  logic        [     BEAT_W-1:0] mac_data_r;
  logic        [ BEAT_BYTES-1:0] mac_keep_r;
  logic                          mac_last_r;
  logic                          mark_forced_r;
  logic        [   VERDICTS-1:0] mark_select_r;
  logic        [CONNECTIONS-1:0] kill_select_r;
  frame_done_t                   tail_r;
  logic        [CONNECTIONS-1:0] tail_select_r;
  logic                          tail_closed;

  // The MAC handshake reaches the builder only as this load enable
  assign load = !mac_valid_r || i_mac_tx_tready;
  assign o_advance = load && i_beat_valid;

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r <= 1'b0;
    end else if (load) begin
      mac_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_advance) begin
      mac_data_r <= i_beat_data;
      mac_keep_r <= i_beat_keep;
      mac_last_r <= i_beat_last;
    end
  end

  assign o_mac_tx_tvalid = mac_valid_r && i_rst_n;
  assign o_mac_tx_tdata  = mac_data_r;
  assign o_mac_tx_tkeep  = mac_keep_r;
  assign o_mac_tx_tlast  = mac_last_r;

  // ABORT MARK
  // The mark is formed from the verdict table in the cycle the last beat is first valid,
  // through one AND-OR level selected by the frame's verdict index, and held from the next
  // cycle while the MAC stalls. Taking it from a register instead would make a verdict at the
  // deadline one cycle late.
  logic [VERDICTS-1:0] not_pass;
  logic [VERDICTS-1:0] waiting;
  logic                late_r;
  logic                late;
  logic                kill_now;
  logic                mark_early;

  always_comb begin
    for (int index = 0; index < VERDICTS; index++) begin
      not_pass[index] = i_verdict_state[index] != VERDICT_PASS;
      waiting[index]  = i_verdict_state[index] == VERDICT_WAITING;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_forced_r <= 1'b0;
      mark_select_r <= '0;
      kill_select_r <= '0;
    end else if (load) begin
      mark_forced_r <= o_advance && i_beat_last && i_mark_forced;
      mark_select_r <= (o_advance && i_beat_last && i_mark_verdict && !i_mark_forced)
          ? VERDICTS'(1) << i_frame.vidx : '0;
      kill_select_r <= (o_advance && i_beat_last && !i_mark_forced) ? i_kill_select : '0;
    end else begin
      mark_forced_r <= o_mac_tx_tuser;
      mark_select_r <= '0;
      kill_select_r <= '0;
    end
  end

  // A close in the cycle of the first offer still kills the frame, also a close taking effect
  // in that cycle, whose pulse comes one cycle later. Its term comes from flops through a few
  // gates and joins the forced mark, so the verdict term keeps its single gate to the port.
  logic [CONNECTIONS-1:0] closing;

  assign closing = i_close | i_close_now;
  assign kill_now = |(kill_select_r & closing);
  assign mark_early = mark_forced_r || kill_now;
  assign o_mac_tx_tuser = mark_early || |(mark_select_r & not_pass);

  // A verdict still unknown when the mark was decided makes the frame late, even if it
  // arrives while the MAC stalls the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= 1'b0;
    end else begin
      late_r <= !load && late;
    end
  end

  assign late = (late_r || |(mark_select_r & waiting)) && !kill_now;

  // FRAME END REPORT
  logic transfer_last;

  assign transfer_last = o_mac_tx_tvalid && i_mac_tx_tready && mac_last_r;

  // A close after the last beat is loaded no longer kills the frame, but its end is still
  // reported stale up to the transfer
  assign tail_closed   = (tail_select_r & closing) != '0;

  always_ff @(posedge i_clk) begin
    if (o_advance && i_beat_last) begin
      tail_r <= i_frame;
    end else if (tail_closed) begin
      tail_r.stale <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_select_r <= '0;
    end else if (o_advance && i_beat_last) begin
      tail_select_r <= i_kill_select;
    end
  end

  always_ff @(posedge i_clk) begin
    if (transfer_last) begin
      o_frame_done       <= tail_r;
      o_frame_done.good  <= !o_mac_tx_tuser;
      o_frame_done.late  <= late;
      o_frame_done.stale <= tail_r.stale || tail_closed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_frame_done_valid <= 1'b0;
      o_events <= '0;
    end else begin
      o_frame_done_valid <= transfer_last;
      o_events.message_frame <= transfer_last && tail_r.kind == FRAME_MESSAGE;
      o_events.ack_frame <= transfer_last && tail_r.kind == FRAME_ACK;
      o_events.retransmit_frame <= transfer_last && tail_r.kind == FRAME_RETRANSMIT;
      o_events.probe_frame <= transfer_last && tail_r.kind == FRAME_PROBE;
      o_events.host_frame <= transfer_last && tail_r.kind == FRAME_HOST;
      o_events.aborted_frame <= transfer_last && o_mac_tx_tuser;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  mac_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && !i_mac_tx_tready |=> o_mac_tx_tvalid && $stable(
      {o_mac_tx_tdata, o_mac_tx_tkeep, o_mac_tx_tlast, o_mac_tx_tuser}
  ));

  no_gap_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && i_mac_tx_tready && !o_mac_tx_tlast |=> o_mac_tx_tvalid);

  mark_only_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && o_mac_tx_tuser |-> o_mac_tx_tlast);

  // The kill select is held for the first offer only, and never for a frame already marked
  kill_select_only_at_first_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kill_select_r != '0 |-> o_mac_tx_tvalid && o_mac_tx_tlast && !mark_forced_r
      && $onehot(
      kill_select_r
  ));

  killed_frame_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer_last && kill_now |-> o_mac_tx_tuser && !late);

  killed_frame_reported_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer_last && kill_now |=> o_frame_done_valid && o_frame_done.stale);

  killed_frame_reported_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer_last && o_mac_tx_tuser |=> o_frame_done_valid && !o_frame_done.good);

  keep_from_byte_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid |-> o_mac_tx_tkeep[0] && ((o_mac_tx_tkeep & (o_mac_tx_tkeep + 1'b1)) == '0)
      && (o_mac_tx_tlast || &o_mac_tx_tkeep));
`endif

endmodule
