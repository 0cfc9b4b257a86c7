// Small first-in first-out queue in flops.
module prg_fifo #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] entries_r[DEPTH];
  logic [INDEX_W-1:0] read_index_r;
  logic [INDEX_W-1:0] read_index_nxt;
  logic [INDEX_W-1:0] write_index_r;
  logic [INDEX_W-1:0] write_index_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // POINTERS
  always_comb begin
    read_index_nxt  = i_pop ? next_index(read_index_r) : read_index_r;
    write_index_nxt = i_push ? next_index(write_index_r) : write_index_r;
    count_nxt       = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_index_r  <= '0;
      write_index_r <= '0;
      count_r       <= '0;
    end else begin
      read_index_r  <= read_index_nxt;
      write_index_r <= write_index_nxt;
      count_r       <= count_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entries_r[write_index_r] <= i_data;
    end
  end

  assign o_data  = entries_r[read_index_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push || i_pop);

  no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);
`endif

endmodule
