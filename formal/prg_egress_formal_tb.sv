// Random orders and backpressure through the egress harness so its properties run in Verilator.
module prg_egress_formal_tb
  import prg_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam int unsigned RESET_ODDS = 5000;  // one reset in this many cycles
  localparam int unsigned ORDER_BEATS = 4;
  localparam int unsigned MIN_OUTPUTS = 1000;

  order_beat_t              record;
  logic                     clk;
  logic                     rst_n;
  logic                     beat_valid;
  logic                     beat_last;
  logic        [DATA_W-1:0] beat_data;
  logic                     s7_pass;
  reason_e                  s7_reason;
  logic                     fwd_tready;
  logic                     rej_tready;
  logic                     advance;
  int unsigned              beat_index;
  int unsigned              forwarded;
  int unsigned              rejected;

  prg_egress_formal u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .i_beat_last (beat_last),
      .i_beat_data (beat_data),
      .i_s7_pass   (s7_pass),
      .i_s7_reason (s7_reason),
      .i_fwd_tready(fwd_tready),
      .i_rej_tready(rej_tready),
      .o_advance   (advance)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Most orders are four beats long. Now and then tlast comes early or late.
  initial begin
    rst_n      = 1'b0;
    beat_valid = 1'b0;
    beat_last  = 1'b0;
    beat_data  = '0;
    s7_pass    = 1'b0;
    s7_reason  = REASON_NONE;
    fwd_tready = 1'b0;
    rej_tready = 1'b0;
    beat_index = 0;
    forwarded  = 0;
    rejected   = 0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = $urandom_range(RESET_ODDS - 1) != 0;
      beat_valid = $urandom_range(7) != 0;
      beat_last = (beat_index == ORDER_BEATS - 1) ?
          ($urandom_range(15) != 0) : ($urandom_range(15) == 0);
      record = order_beat_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(7) != 0) begin
        record.length = ORDER_LENGTH;
      end
      beat_data = record;
      s7_pass = $urandom_range(1) != 0;
      s7_reason = reason_e'($urandom_range(REASON_COUNT));
      fwd_tready = $urandom_range(3) != 0;
      rej_tready = $urandom_range(3) != 0;
      @(posedge clk);
      if (!rst_n) begin
        beat_index = 0;
      end else if (advance && beat_valid) begin
        beat_index = beat_last ? 0 : beat_index + 1;
      end
      @(negedge clk);
    end

    $display("prg_egress_formal_tb: %0d cycles, %0d orders forwarded, %0d rejected", CYCLES,
             forwarded, rejected);
    if (forwarded < MIN_OUTPUTS || rejected < MIN_OUTPUTS) begin
      $fatal(1, "too few orders reached the output");
    end
    $finish;
  end

  // COVERAGE
  always @(posedge clk) begin
    if (rst_n && u_harness.out_valid) begin
      if (u_harness.out_pass) begin
        forwarded <= forwarded + 1;
      end else begin
        rejected <= rejected + 1;
      end
    end
  end

endmodule
