// Random traffic through the FIFO harness so that its properties also run in Verilator.
module prg_fifo_formal_tb #(
    parameter int unsigned DEPTH  = 3,
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned WIDTH = 4;
  localparam int unsigned RESET_ODDS = 2000;  // one reset in this many cycles
  localparam int unsigned MIN_DELIVERED = 1000;

  logic                    clk;
  logic                    rst_n;
  logic                    push;
  logic        [WIDTH-1:0] data;
  logic                    pop;
  logic                    track;
  logic                    empty;
  logic                    full;
  int unsigned             delivered;

  prg_fifo_formal #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data),
      .i_pop  (pop),
      .i_track(track),
      .o_empty(empty),
      .o_full (full)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Inputs change on the falling edge, after the flags of the cycle have settled.
  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    data = '0;
    pop = 1'b0;
    track = 1'b0;
    delivered = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      pop   = !empty && ($urandom_range(2) != 0);
      push  = (!full || pop) && ($urandom_range(2) != 0);
      data  = WIDTH'($urandom);
      track = $urandom_range(3) == 0;
      @(negedge clk);
    end

    $display("prg_fifo_formal_tb: depth %0d, %0d cycles, %0d tracked entries delivered", DEPTH,
             CYCLES, delivered);
    if (delivered < MIN_DELIVERED) begin
      $fatal(1, "too few tracked entries were delivered");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && u_harness.tracked_pop) begin
      delivered <= delivered + 1;
    end
  end

endmodule
