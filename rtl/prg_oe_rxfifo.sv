// Receive FIFO in RAM with commit and rewind, read out first-word-fall-through.
module prg_oe_rxfifo #(
    parameter  int unsigned WORDS   = 256,
    parameter  int unsigned WIDTH   = 134,
    localparam int unsigned ADDR_W  = $clog2(WORDS),
    localparam int unsigned COUNT_W = ADDR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    // WRITE SIDE
    input logic i_write,
    input logic [WIDTH-1:0] i_write_data,
    input logic i_commit,  // every word written so far, this one included, may be read
    input logic i_rewind,  // forget the words written since the last commit
    output logic [COUNT_W-1:0] o_used,  // words held in the RAM and not yet fetched
    // READ SIDE
    output logic o_valid,
    output logic [WIDTH-1:0] o_data,
    input logic i_pop
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  if (WORDS != (1 << ADDR_W)) begin : gen_bad_words
    $fatal(1, "WORDS is %0d but must be a power of two", WORDS);
  end

  // POINTERS
  logic [      COUNT_W-1:0] write_ptr_r;
  logic [      COUNT_W-1:0] commit_ptr_r;
  logic [      COUNT_W-1:0] read_ptr_r;
  logic [      COUNT_W-1:0] pop_ptr_r;
  logic [      COUNT_W-1:0] write_ptr_nxt;
  logic [      COUNT_W-1:0] commit_ptr_nxt;
  logic [      COUNT_W-1:0] read_ptr_nxt;
  logic                     fetch;
  logic                     bypass;
  logic                     in_flight_r;

  logic                     queue_empty;
  logic                     unused_queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     queue_push;
  logic [        WIDTH-1:0] queue_data;
  logic [        WIDTH-1:0] ram_rdata;

  always_comb begin
    write_ptr_nxt  = write_ptr_r;
    commit_ptr_nxt = commit_ptr_r;
    if (i_rewind) begin
      write_ptr_nxt = commit_ptr_r;
    end else if (i_write) begin
      write_ptr_nxt = write_ptr_r + 1'b1;
    end
    if (i_commit) begin
      commit_ptr_nxt = write_ptr_nxt;
    end
  end

  // The queue count is taken before this cycle's pop, so a pop never reaches the RAM read
  // enable. Three entries keep one word per cycle flowing with one read in flight.
  assign fetch = (commit_ptr_r != read_ptr_r)
              && (32'(queue_count) + 32'(in_flight_r) <= QUEUE_DEPTH - 1);

  // A committed write to an empty RAM goes straight to the queue, one cycle sooner than
  // a fetch would bring it
  assign bypass = i_write && i_commit && !i_rewind && (read_ptr_r == write_ptr_r) && !in_flight_r
               && (32'(queue_count) <= QUEUE_DEPTH - 1);

  assign read_ptr_nxt = (fetch || bypass) ? read_ptr_r + 1'b1 : read_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      commit_ptr_r <= '0;
      read_ptr_r   <= '0;
      pop_ptr_r    <= '0;
      in_flight_r  <= 1'b0;
    end else begin
      write_ptr_r  <= write_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      read_ptr_r   <= read_ptr_nxt;
      pop_ptr_r    <= pop_ptr_r + COUNT_W'(i_pop);
      in_flight_r  <= fetch;
    end
  end

  // Words in the output queue still count, so the FIFO never holds more than WORDS
  assign o_used = write_ptr_r - pop_ptr_r;

  // STORAGE
  prg_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk          (i_clk),
      .i_read         (fetch),
      .i_read_address (read_ptr_r[ADDR_W-1:0]),
      .o_rdata        (ram_rdata),
      .i_write        (i_write && !i_rewind),
      .i_write_address(write_ptr_r[ADDR_W-1:0]),
      .i_wdata        (i_write_data)
  );

  // OUTPUT QUEUE
  assign queue_push = in_flight_r || bypass;
  assign queue_data = in_flight_r ? ram_rdata : i_write_data;

  prg_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(WIDTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_data),
      .i_pop  (i_pop),
      .o_data (o_data),
      .o_empty(queue_empty),
      .o_full (unused_queue_full),
      .o_count(queue_count)
  );

  assign o_valid = !queue_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] committed_unread;
  logic [COUNT_W-1:0] written_uncommitted;
  logic [COUNT_W-1:0] fetched_unpopped;

  assign committed_unread    = commit_ptr_r - read_ptr_r;
  assign written_uncommitted = write_ptr_r - commit_ptr_r;
  assign fetched_unpopped    = read_ptr_r - pop_ptr_r;

  no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> 32'(o_used) < WORDS);

  no_rewind_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind |-> !i_write && !i_commit);

  pointers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(committed_unread) + 32'(written_uncommitted) + 32'(fetched_unpopped) == 32'(o_used));

  fetched_words_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fetched_unpopped) == 32'(queue_count) + 32'(in_flight_r));

  queue_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_count) + 32'(in_flight_r) <= QUEUE_DEPTH);

  pop_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
