// Fixed-latency delay line, output register and the pipeline enable.
module prg_egress
  import prg_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  beat_t                i_beat,
    input  logic                 i_s7_pass,
    input  reason_e              i_s7_reason,
    output logic                 o_advance,
    output logic                 o_fwd_tvalid,
    input  logic                 i_fwd_tready,
    output logic    [DATA_W-1:0] o_fwd_tdata,
    output logic                 o_fwd_tlast,
    output logic                 o_rej_tvalid,
    input  logic                 i_rej_tready,
    output logic    [DATA_W-1:0] o_rej_tdata,
    output logic                 o_rej_tlast,
    output logic                 o_out_valid,
    output logic                 o_out_pass,
    output reason_e              o_out_reason
);

  localparam int unsigned VERDICT_STAGE = STAGE_COMMIT + 1;

  logic [STAGE_OUTPUT:1] valid_r;
  logic [STAGE_OUTPUT:1] first_r;
  logic [STAGE_OUTPUT:1] last_r;
  logic [DATA_W-1:0] data_r[STAGE_OUTPUT:1];
  logic [STAGE_OUTPUT:VERDICT_STAGE] pass_r;  // verdict of the order each beat belongs to
  logic order_pass_r;  // verdict of the latest order past commit

  // Length byte of a record, which carries the reason in a reject record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] record_length(input order_beat_t record);
    return record.length;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTPUT HEAD
  logic forward_head;
  logic reject_head;

  always_comb begin
    forward_head = valid_r[STAGE_OUTPUT] && pass_r[STAGE_OUTPUT];
    reject_head  = valid_r[STAGE_OUTPUT] && first_r[STAGE_OUTPUT] && !pass_r[STAGE_OUTPUT];
  end

  // Only the stream that holds the head can stall the pipeline. The enable
  // drives every pipeline flop, so the treadys pass through a single gate here.
  assign o_advance = !((forward_head && !i_fwd_tready) || (reject_head && !i_rej_tready));

  // COMMIT TO STAGE 8
  logic commit_first;
  logic pass_commit_nxt;
  logic [DATA_W-1:0] data_commit_nxt;
  order_beat_t reject_record;

  always_comb begin
    commit_first = valid_r[STAGE_COMMIT] && first_r[STAGE_COMMIT];
    pass_commit_nxt = commit_first ? i_s7_pass : order_pass_r;

    reject_record = order_beat_t'(data_r[STAGE_COMMIT]);
    reject_record.length = 8'(i_s7_reason);

    data_commit_nxt = (commit_first && !i_s7_pass) ? reject_record : data_r[STAGE_COMMIT];
  end

  // DELAY LINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      order_pass_r <= 1'b0;
    end else if (o_advance) begin
      valid_r      <= {valid_r[STAGE_OUTPUT-1:1], i_beat.valid};
      order_pass_r <= pass_commit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_advance) begin
      first_r   <= {first_r[STAGE_OUTPUT-1:1], i_beat.first};
      last_r    <= {last_r[STAGE_OUTPUT-1:1], i_beat.last};
      data_r[1] <= i_beat.data;
      for (int stage = 2; stage <= STAGE_OUTPUT; stage++) begin
        data_r[stage] <= (stage == VERDICT_STAGE) ? data_commit_nxt : data_r[stage-1];
      end
      pass_r <= {pass_r[STAGE_OUTPUT-1:VERDICT_STAGE], pass_commit_nxt};
    end
  end

  // OUTPUT STREAMS
  always_comb begin
    o_fwd_tvalid = forward_head && i_rst_n;
    o_fwd_tdata  = data_r[STAGE_OUTPUT];
    o_fwd_tlast  = last_r[STAGE_OUTPUT];

    o_rej_tvalid = reject_head && i_rst_n;
    o_rej_tdata  = data_r[STAGE_OUTPUT];
    o_rej_tlast  = 1'b1;
  end

  // OUTPUT EVENTS
  // The reason is not kept in the delay line because the reject record holds it.
  always_comb begin
    o_out_valid = (o_fwd_tvalid && i_fwd_tready && first_r[STAGE_OUTPUT])
        || (o_rej_tvalid && i_rej_tready);
    o_out_pass = forward_head;
    if (forward_head) begin
      o_out_reason = REASON_NONE;
    end else begin
      o_out_reason = reason_e'(REASON_W'(record_length(o_rej_tdata)));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic forward_stall;
  logic reject_stall;
  logic [DATA_W:0] forward_out;
  logic [7:0] forward_length;
  logic [7:0] reject_length;

  assign forward_stall  = o_fwd_tvalid && !i_fwd_tready;
  assign reject_stall   = o_rej_tvalid && !i_rej_tready;
  assign forward_out    = {o_fwd_tlast, o_fwd_tdata};
  assign forward_length = record_length(o_fwd_tdata);
  assign reject_length  = record_length(o_rej_tdata);

  one_stream_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fwd_tvalid && o_rej_tvalid));

  forward_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_stall |=> o_fwd_tvalid);

  forward_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_stall |=> $stable(forward_out));

  reject_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reject_stall |=> o_rej_tvalid);

  reject_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reject_stall |=> $stable(o_rej_tdata));

  reject_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rej_tvalid |-> reject_length != 8'(REASON_NONE) && reject_length < 8'(REASON_COUNT));

  // A passed order has a valid length byte, which a reject record would have overwritten
  forward_not_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_tvalid && first_r[STAGE_OUTPUT] |-> forward_length == ORDER_LENGTH);

  pass_on_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s7_pass |-> commit_first);

  reject_with_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_first && !i_s7_pass |-> i_s7_reason != REASON_NONE);
`endif

endmodule
