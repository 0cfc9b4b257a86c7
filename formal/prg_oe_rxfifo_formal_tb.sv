// Random segments with commits and rewinds through the receive FIFO harness in Verilator.
module prg_oe_rxfifo_formal_tb #(
    parameter int unsigned WORDS  = 4,
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned WIDTH = 4;
  localparam int unsigned COUNT_W = $clog2(WORDS) + 1;
  localparam int unsigned RESET_ODDS = 3000;  // one reset in this many cycles
  localparam int unsigned MIN_DELIVERED = 1000;
  localparam int unsigned MIN_REWOUND = 1000;

  logic                      clk;
  logic                      rst_n;
  logic                      write;
  logic        [  WIDTH-1:0] write_data;
  logic                      commit;
  logic                      rewind;
  logic                      pop;
  logic                      track;
  logic        [COUNT_W-1:0] used;
  logic                      valid;
  int unsigned               pop_odds;
  int unsigned               delivered;
  int unsigned               rewound;

  prg_oe_rxfifo_formal #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_write     (write),
      .i_write_data(write_data),
      .i_commit    (commit),
      .i_rewind    (rewind),
      .i_pop       (pop),
      .i_track     (track),
      .o_used      (used),
      .o_valid     (valid)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // The reader runs in phases of fast and slow popping so that the FIFO fills and drains.
  initial begin
    rst_n = 1'b0;
    write = 1'b0;
    write_data = '0;
    commit = 1'b0;
    rewind = 1'b0;
    pop = 1'b0;
    track = 1'b0;
    pop_odds = 1;
    delivered = 0;
    rewound = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 256 == 0) begin
        pop_odds = $urandom_range(4);
      end
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      rewind = $urandom_range(15) == 0;
      write = !rewind && 32'(used) < WORDS && ($urandom_range(3) != 0);
      write_data = WIDTH'($urandom);
      commit = !rewind && ($urandom_range(3) == 0);
      pop = valid && ($urandom_range(pop_odds) == 0);
      track = $urandom_range(3) == 0;
      @(negedge clk);
    end

    $display("prg_oe_rxfifo_formal_tb: %0d words, %0d cycles, %0d tracked words delivered,", WORDS,
             CYCLES, delivered);
    $display("  %0d tracked words rewound", rewound);
    if (delivered < MIN_DELIVERED || rewound < MIN_REWOUND) begin
      $fatal(1, "too few tracked words were delivered or rewound");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && u_harness.tracked_pop) begin
      delivered <= delivered + 1;
    end
    if (rst_n && u_harness.tracked_rewound) begin
      rewound <= rewound + 1;
    end
  end

endmodule
