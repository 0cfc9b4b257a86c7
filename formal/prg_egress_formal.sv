// Formal harness of the delay line and output register against a model of the latency rule.
module prg_egress_formal
  import prg_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_beat_valid,
    input  logic                 i_beat_last,
    input  logic    [DATA_W-1:0] i_beat_data,
    input  logic                 i_s7_pass,
    input  reason_e              i_s7_reason,
    input  logic                 i_fwd_tready,
    input  logic                 i_rej_tready,
    output logic                 o_advance
);

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic              pass;
    logic [DATA_W-1:0] data;
  } slot_t;

  localparam int unsigned VERDICT_STAGE = STAGE_COMMIT + 1;

  // Length byte of a record, which carries the reason in a reject record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] record_length(input order_beat_t record);
    return record.length;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAMING MARKS
  // A beat is a first beat when it is the first accepted after reset or after a tlast.
  logic  open_r;
  logic  ready;
  beat_t beat;

  assign beat.valid = i_beat_valid;
  assign beat.first = i_beat_valid && !open_r;
  assign beat.last  = i_beat_last;
  assign beat.data  = i_beat_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (ready && i_beat_valid) begin
      open_r <= !i_beat_last;
    end
  end

  // VERDICT
  // The checks pass only a first beat with a valid length, and a reject always has a reason.
  slot_t   line_r       [1:STAGE_OUTPUT];
  logic    commit_first;
  logic    s7_pass;
  reason_e s7_reason;

  always_comb begin
    commit_first = line_r[STAGE_COMMIT].valid && line_r[STAGE_COMMIT].first;
    s7_pass = i_s7_pass && commit_first &&
        (record_length(line_r[STAGE_COMMIT].data) == ORDER_LENGTH);
    s7_reason = i_s7_reason;
    if (i_s7_reason == REASON_NONE || i_s7_reason >= REASON_W'(REASON_COUNT)) begin
      s7_reason = REASON_FRAMING;
    end
  end

  // DUT
  logic                 fwd_tvalid;
  logic    [DATA_W-1:0] fwd_tdata;
  logic                 fwd_tlast;
  logic                 rej_tvalid;
  logic    [DATA_W-1:0] rej_tdata;
  logic                 rej_tlast;
  logic                 out_valid;
  logic                 out_pass;
  reason_e              out_reason;

  prg_egress u_egress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat      (beat),
      .i_s7_pass   (s7_pass),
      .i_s7_reason (s7_reason),
      .o_advance   (o_advance),
      .o_fwd_tvalid(fwd_tvalid),
      .i_fwd_tready(i_fwd_tready),
      .o_fwd_tdata (fwd_tdata),
      .o_fwd_tlast (fwd_tlast),
      .o_rej_tvalid(rej_tvalid),
      .i_rej_tready(i_rej_tready),
      .o_rej_tdata (rej_tdata),
      .o_rej_tlast (rej_tlast),
      .o_out_valid (out_valid),
      .o_out_pass  (out_pass),
      .o_out_reason(out_reason)
  );

  // READY CYCLE
  // The output register is empty, or its own stream is ready. The idle stream does not count.
  assign ready = !(fwd_tvalid && !i_fwd_tready) && !(rej_tvalid && !i_rej_tready);

  // DELAY LINE MODEL
  logic        verdict_r;  // verdict of the latest order past commit
  logic        verdict;
  order_beat_t reject_record;
  slot_t       verdict_slot;

  always_comb begin
    verdict              = commit_first ? s7_pass : verdict_r;
    reject_record        = order_beat_t'(line_r[STAGE_COMMIT].data);
    reject_record.length = 8'(s7_reason);
    verdict_slot         = line_r[STAGE_COMMIT];
    verdict_slot.pass    = verdict;
    if (commit_first && !s7_pass) begin
      verdict_slot.data = reject_record;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_r <= 1'b0;
      for (int stage = 1; stage <= STAGE_OUTPUT; stage++) begin
        line_r[stage].valid <= 1'b0;
      end
    end else if (ready) begin
      verdict_r <= verdict;
      line_r[1] <= '{
          valid: beat.valid,
          first: beat.first,
          last: beat.last,
          pass: 1'b0,
          data: beat.data
      };
      for (int stage = 2; stage <= STAGE_OUTPUT; stage++) begin
        line_r[stage] <= (stage == VERDICT_STAGE) ? verdict_slot : line_r[stage-1];
      end
    end
  end

  // EXPECTED OUTPUT
  slot_t   head;
  logic    expect_forward;
  logic    expect_reject;
  logic    forward_ok;
  logic    reject_ok;
  reason_e head_reason;

  assign head           = line_r[STAGE_OUTPUT];
  assign head_reason    = head.pass ? REASON_NONE : reason_e'(REASON_W'(record_length(head.data)));
  assign expect_forward = head.valid && head.pass;
  assign expect_reject  = head.valid && head.first && !head.pass;
  assign forward_ok     = fwd_tdata == head.data && fwd_tlast == head.last;
  assign reject_ok      = rej_tdata == head.data && rej_tlast;

  // PROPERTIES
  logic            outputs_match;
  logic            event_matches;
  logic [DATA_W:0] fwd_out;
  logic            fwd_stall;
  logic            rej_stall;

  assign fwd_out       = {fwd_tlast, fwd_tdata};
  assign fwd_stall     = fwd_tvalid && !i_fwd_tready;
  assign rej_stall     = rej_tvalid && !i_rej_tready;
  assign outputs_match = fwd_tvalid == expect_forward && rej_tvalid == expect_reject;
  assign event_matches = out_valid == (ready && head.valid && head.first);

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // STREAM HISTORY
  logic              fwd_stall_r;
  logic              rej_stall_r;
  logic [  DATA_W:0] fwd_out_r;
  logic [DATA_W-1:0] rej_out_r;

  always_ff @(posedge i_clk) begin
    fwd_stall_r <= i_rst_n && fwd_stall;
    rej_stall_r <= i_rst_n && rej_stall;
    fwd_out_r   <= fwd_out;
    rej_out_r   <= rej_tdata;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // CHECKS
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_in_reset : assert (!fwd_tvalid && !rej_tvalid);
    end else begin
      advance_is_ready_cycle : assert (o_advance == ready);
      one_stream_valid : assert (!(fwd_tvalid && rej_tvalid));
      valid_after_twelve_ready_cycles : assert (outputs_match);
      if (expect_forward) begin
        forward_beat_matches : assert (forward_ok);
      end
      if (expect_reject) begin
        reject_record_matches : assert (reject_ok);
      end
      one_event_per_order : assert (event_matches);
      if (out_valid) begin
        event_outcome_matches : assert (out_pass == head.pass && out_reason == head_reason);
      end
      if (fwd_stall_r) begin
        forward_held : assert (fwd_tvalid);
        forward_stable : assert (fwd_out == fwd_out_r);
      end
      if (rej_stall_r) begin
        reject_held : assert (rej_tvalid);
        reject_stable : assert (rej_tdata == rej_out_r);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_forward : cover (out_valid && head.pass && fwd_stall_r);
      cover_reject : cover (out_valid && !head.pass && rej_stall_r);
      cover_idle_stream_low : cover (ready && fwd_tvalid && !i_rej_tready);
    end
  end
`else
  quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !fwd_tvalid && !rej_tvalid);

  advance_is_ready_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_advance == ready);

  one_stream_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fwd_tvalid && rej_tvalid));

  valid_after_twelve_ready_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outputs_match);

  forward_beat_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_forward |-> forward_ok);

  reject_record_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_reject |-> reject_ok);

  one_event_per_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_matches);

  event_outcome_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid |-> out_pass == head.pass && out_reason == head_reason);

  forward_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_stall |=> fwd_tvalid);

  forward_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_stall |=> $stable(fwd_out));

  reject_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rej_stall |=> rej_tvalid);

  reject_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rej_stall |=> $stable(rej_tdata));
`endif

endmodule
