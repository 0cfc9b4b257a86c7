// Formal harness of the MAC output register, abort mark and frame-end report of the frame builder.
module prg_oe_txframe_out_formal
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_beat_valid,
    input  logic           [     BEAT_W-1:0] i_beat_data,
    input  logic           [ BEAT_BYTES-1:0] i_beat_keep,
    input  logic                             i_beat_last,
    input  logic                             i_mark_forced,
    input  logic                             i_mark_verdict,
    input  logic           [CONNECTIONS-1:0] i_kill_select,
    input  logic           [CONNECTIONS-1:0] i_close,
    input  logic           [CONNECTIONS-1:0] i_close_now,
    input  frame_done_t                      i_frame,
    input  verdict_state_e                   i_verdict_state[VERDICTS],
    input  logic                             i_mac_tx_tready,
    output logic                             o_mac_tx_tvalid,
    output logic                             o_mac_tx_tlast,
    output logic                             o_mac_tx_tuser
);

  // DUT
  logic                             advance;
  logic            [    BEAT_W-1:0] mac_data;
  logic            [BEAT_BYTES-1:0] mac_keep;
  logic                             done_valid;
  frame_done_t                      done;
  txframe_events_t                  unused_events;

  prg_oe_txframe_out #(
      .CONNECTIONS(CONNECTIONS)
  ) u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (i_beat_valid),
      .i_beat_data       (i_beat_data),
      .i_beat_keep       (i_beat_keep),
      .i_beat_last       (i_beat_last),
      .i_mark_forced     (i_mark_forced),
      .i_mark_verdict    (i_mark_verdict),
      .i_kill_select     (i_kill_select),
      .i_close           (i_close),
      .i_close_now       (i_close_now),
      .i_frame           (i_frame),
      .o_advance         (advance),
      .i_verdict_state   (i_verdict_state),
      .o_mac_tx_tvalid   (o_mac_tx_tvalid),
      .i_mac_tx_tready   (i_mac_tx_tready),
      .o_mac_tx_tdata    (mac_data),
      .o_mac_tx_tkeep    (mac_keep),
      .o_mac_tx_tlast    (o_mac_tx_tlast),
      .o_mac_tx_tuser    (o_mac_tx_tuser),
      .o_frame_done_valid(done_valid),
      .o_frame_done      (done),
      .o_events          (unused_events)
  );

  // BUILDER SIDE
  // A frame is open from its first beat taken to its last. The builder offers a beat in every
  // cycle of an open frame.
  logic builder_open_r;
  logic load_last;

  assign load_last = advance && i_beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      builder_open_r <= 1'b0;
    end else if (advance) begin
      builder_open_r <= !i_beat_last;
    end
  end

  // MAC SIDE
  logic                  transfer;
  logic                  transfer_last;
  logic                  first_offer;  // cycle in which the last beat is first valid
  logic [    BEAT_W-1:0] data_r;
  logic [BEAT_BYTES-1:0] keep_r;
  logic                  last_r;
  logic                  user_r;

  assign transfer      = o_mac_tx_tvalid && i_mac_tx_tready;
  assign transfer_last = transfer && o_mac_tx_tlast;

  always_ff @(posedge i_clk) begin
    data_r <= mac_data;
    keep_r <= mac_keep;
    last_r <= o_mac_tx_tlast;
    user_r <= o_mac_tx_tuser;
  end

  // EXPECTED MARK
  // The mark follows the verdict as it stands in the cycle the last beat is first valid, and
  // a close of the frame's connection in that cycle. From then on it is held.
  logic                              loaded_last_r;
  logic                              forced_r;
  logic                              verdict_r;
  logic        [VERDICT_INDEX_W-1:0] vidx_r;
  logic        [    CONNECTIONS-1:0] select_r;
  frame_done_t                       frame_r;
  logic                              closed_r;  // closed after its last beat was taken
  logic                              killed_now;
  logic                              expected_mark;
  logic                              expected_late;
  logic                              marked_r;
  logic                              late_r;

  assign first_offer = loaded_last_r;
  logic [CONNECTIONS-1:0] closing;

  assign closing = i_close | i_close_now;
  assign killed_now = first_offer && !forced_r && (select_r & closing) != '0;
  assign expected_mark = forced_r || killed_now
      || verdict_r && i_verdict_state[vidx_r] != VERDICT_PASS;
  assign expected_late = !killed_now && verdict_r && i_verdict_state[vidx_r] == VERDICT_WAITING;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_last_r <= 1'b0;
    end else begin
      loaded_last_r <= load_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_last) begin
      forced_r  <= i_mark_forced;
      verdict_r <= i_mark_verdict && !i_mark_forced;
      vidx_r    <= i_frame.vidx;
      select_r  <= i_kill_select;
      frame_r   <= i_frame;
      closed_r  <= 1'b0;
    end else if ((select_r & closing) != '0) begin
      closed_r <= 1'b1;
    end
    if (first_offer) begin
      marked_r <= expected_mark;
      late_r   <= expected_late;
    end
  end

  // EXPECTED REPORT
  frame_done_t report_r;

  always_ff @(posedge i_clk) begin
    if (transfer_last) begin
      report_r       <= frame_r;
      report_r.good  <= !o_mac_tx_tuser;
      report_r.late  <= first_offer ? expected_late : late_r;
      report_r.stale <= frame_r.stale || closed_r || (select_r & closing) != '0;
    end
  end

  // PROPERTIES
  logic beat_kept;
  logic mark_matches;
  logic report_matches;

  assign beat_kept = o_mac_tx_tvalid && mac_data == data_r && mac_keep == keep_r
      && o_mac_tx_tlast == last_r && o_mac_tx_tuser == user_r;
  assign mark_matches = o_mac_tx_tuser == (first_offer ? expected_mark : marked_r);
  assign report_matches = done == report_r;

`ifdef FORMAL
  logic first_cycle_r = 1'b1;
  logic report_due_r = 1'b0;
  logic transfer_r = 1'b0;
  logic stall_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    report_due_r  <= i_rst_n && transfer_last;
    transfer_r    <= i_rst_n && transfer && !o_mac_tx_tlast;
    stall_r       <= i_rst_n && o_mac_tx_tvalid && !i_mac_tx_tready;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
    kill_select_one_connection : assume ((i_kill_select & (i_kill_select - 1'b1)) == '0);
    if (i_rst_n && builder_open_r) begin
      builder_without_gaps : assume (i_beat_valid);
    end
  end

  // CHECKS
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_mac_tx_tvalid && o_mac_tx_tuser) begin
        mark_only_on_last_beat : assert (o_mac_tx_tlast);
      end
      if (transfer_r) begin
        no_gap_inside_frame : assert (o_mac_tx_tvalid);
      end
      if (stall_r) begin
        beat_held_while_stalled : assert (beat_kept);
      end
      if (o_mac_tx_tvalid && o_mac_tx_tlast) begin
        mark_follows_verdict_at_first_offer : assert (mark_matches);
      end
      one_report_per_frame : assert (done_valid == report_due_r);
      if (done_valid) begin
        report_matches_frame : assert (report_matches);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_pass_after_stall : cover (transfer_last && !o_mac_tx_tuser && verdict_r && stall_r);
      cover_cancel_at_first_offer :
      cover (first_offer && transfer_last && o_mac_tx_tuser && verdict_r);
    end
  end
`else
  kill_select_one_connection :
  assume property (@(posedge i_clk) (i_kill_select & (i_kill_select - 1'b1)) == '0);

  builder_without_gaps :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) builder_open_r |-> i_beat_valid);

  mark_only_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && o_mac_tx_tuser |-> o_mac_tx_tlast);

  no_gap_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && !o_mac_tx_tlast |=> o_mac_tx_tvalid);

  beat_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && !i_mac_tx_tready |=> beat_kept);

  mark_follows_verdict_at_first_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_tvalid && o_mac_tx_tlast |-> mark_matches);

  one_report_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) transfer_last |=> done_valid);

  no_report_without_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !transfer_last |=> !done_valid);

  report_matches_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> report_matches);
`endif

endmodule
