// Formal harness of the receive FIFO with a count model, one tracked word and a delivery bound.
module prg_oe_rxfifo_formal #(
    parameter  int unsigned WORDS   = 4,
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned COUNT_W = $clog2(WORDS) + 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_write,
    input  logic [  WIDTH-1:0] i_write_data,
    input  logic               i_commit,
    input  logic               i_rewind,
    input  logic               i_pop,
    input  logic               i_track,       // follow the word written in this cycle
    output logic [COUNT_W-1:0] o_used,
    output logic               o_valid
);

  localparam int unsigned DELIVERY_BOUND = 2;  // cycles a committed word may wait unseen

  logic [WIDTH-1:0] head;

  prg_oe_rxfifo #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (i_write),
      .i_write_data(i_write_data),
      .i_commit    (i_commit),
      .i_rewind    (i_rewind),
      .o_used      (o_used),
      .o_valid     (o_valid),
      .o_data      (head),
      .i_pop       (i_pop)
  );

  // COUNT MODEL
  logic [COUNT_W-1:0] committed_r;  // committed words not yet popped
  logic [COUNT_W-1:0] pending_r;  // words written since the last commit
  logic [COUNT_W-1:0] pending_nxt;
  logic [COUNT_W-1:0] committed_nxt;

  always_comb begin
    pending_nxt   = pending_r + COUNT_W'(i_write);
    committed_nxt = committed_r - COUNT_W'(i_pop);
    if (i_rewind) begin
      pending_nxt = '0;
    end
    if (i_commit) begin
      committed_nxt = committed_nxt + pending_nxt;
      pending_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
      pending_r   <= '0;
    end else begin
      committed_r <= committed_nxt;
      pending_r   <= pending_nxt;
    end
  end

  // TRACKED WORD
  logic               tracking_r;
  logic               tracked_committed_r;
  logic [  WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;  // words that leave before the tracked one
  logic               track_start;
  logic               tracked_pop;
  logic               tracked_rewound;

  assign track_start = i_track && i_write && !tracking_r;
  assign tracked_pop = tracking_r && i_pop && ahead_r == '0;
  assign tracked_rewound = tracking_r && !tracked_committed_r && i_rewind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r          <= 1'b0;
      tracked_committed_r <= 1'b0;
      ahead_r             <= '0;
    end else if (track_start) begin
      tracking_r          <= 1'b1;
      tracked_committed_r <= i_commit;
      ahead_r             <= committed_r + pending_r - COUNT_W'(i_pop);
    end else if (tracked_pop || tracked_rewound) begin
      tracking_r <= 1'b0;
    end else if (tracking_r) begin
      tracked_committed_r <= tracked_committed_r || i_commit;
      ahead_r             <= ahead_r - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_r <= i_write_data;
    end
  end

  // DELIVERY BOUND
  logic [1:0] unseen_r;  // cycles with a committed word and no valid output

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_valid || committed_r == '0) begin
      unseen_r <= '0;
    end else if (unseen_r != '1) begin
      unseen_r <= unseen_r + 1'b1;
    end
  end

  // PROPERTIES
  logic counts_match;
  logic valid_only_when_committed;
  logic tracked_behind_committed;

  assign counts_match = o_used == committed_r + pending_r;
  assign valid_only_when_committed = !o_valid || committed_r != '0;
  assign tracked_behind_committed = tracked_committed_r ? ahead_r < committed_r
      : ahead_r >= committed_r && ahead_r < committed_r + pending_r;

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // ENVIRONMENT
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      write_only_with_room : assume (!i_write || 32'(o_used) < WORDS);
      rewind_alone : assume (!i_rewind || (!i_write && !i_commit));
      pop_only_when_valid : assume (!i_pop || o_valid);
    end
  end

  // CHECKS
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      used_matches_model : assert (counts_match);
      only_committed_words_leave : assert (valid_only_when_committed);
      committed_word_seen_in_time : assert (32'(unseen_r) <= DELIVERY_BOUND);
      if (tracking_r) begin
        tracked_word_in_place : assert (tracked_behind_committed);
      end
      if (tracked_pop) begin
        tracked_word_in_order : assert (tracked_committed_r && head == tracked_r);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_tracked_from_full : cover (tracked_pop && 32'(o_used) == WORDS);
      cover_tracked_after_rewind :
      cover (tracked_pop && committed_r == COUNT_W'(1) && $past(i_rewind));
    end
  end
`else
  write_only_with_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> 32'(o_used) < WORDS);

  rewind_alone :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind |-> !i_write && !i_commit);

  pop_only_when_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  used_matches_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_match);

  only_committed_words_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_only_when_committed);

  committed_word_seen_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(unseen_r) <= DELIVERY_BOUND);

  tracked_word_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> tracked_behind_committed);

  tracked_word_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_pop |-> tracked_committed_r && head == tracked_r);
`endif

endmodule
