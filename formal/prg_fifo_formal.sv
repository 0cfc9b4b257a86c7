// Formal harness of the flop FIFO with an occupancy model and one tracked entry.
module prg_fifo_formal #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    input  logic             i_track,  // follow the entry pushed in this cycle
    output logic             o_empty,
    output logic             o_full
);

  logic [  WIDTH-1:0] head;
  logic [COUNT_W-1:0] count;

  prg_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(o_empty),
      .o_full (o_full),
      .o_count(count)
  );

  // OCCUPANCY MODEL
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // TRACKED ENTRY
  logic               tracking_r;
  logic [  WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;  // entries that leave before the tracked one
  logic               track_start;
  logic               tracked_pop;

  assign track_start = i_track && i_push && !tracking_r;
  assign tracked_pop = tracking_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      ahead_r    <= count_r - COUNT_W'(i_pop);
    end else if (tracked_pop) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_r <= i_data;
    end
  end

  // PROPERTIES
  logic occupancy_ok;

  assign occupancy_ok = (count == count_r) && (o_empty == (count_r == '0))
      && (o_full == (count_r == COUNT_W'(DEPTH)));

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
    if (i_rst_n && o_full) begin
      push_only_with_room : assume (!i_push || i_pop);
    end
    if (i_rst_n && o_empty) begin
      pop_only_when_filled : assume (!i_pop);
    end
  end

  // CHECKS
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      occupancy_matches_model : assert (occupancy_ok);
      if (tracking_r) begin
        tracked_entry_inside : assert (ahead_r < count_r);
      end
      if (tracked_pop) begin
        tracked_entry_in_order : assert (head == tracked_r);
      end
    end
  end

  // REACHED STATES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover_tracked_from_full : cover (tracked_pop && o_full && i_push);
    end
  end
`else
  push_only_with_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push || i_pop);

  pop_only_when_filled :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);

  occupancy_matches_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_ok);

  tracked_entry_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < count_r);

  tracked_entry_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_pop |-> head == tracked_r);
`endif

endmodule
