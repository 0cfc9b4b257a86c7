// One-port RAM wrapper driven with writes and reads and checked against an associative array.
module prg_ram_1rw_check
  import prg_ram_tb_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 21,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned HOT    = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_random,  // random traffic, else write then read every word
    input logic [COUNT_W-1:0] i_random_cycles,
    output check_result_t o_result
);

  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  // STIMULUS AND REFERENCE
  logic [WIDTH-1:0] reference[int unsigned];
  phase_e phase_r;
  logic [COUNT_W-1:0] index_r;
  logic [COUNT_W-1:0] cycle_r;
  logic [ADDR_W-1:0] hot_r[HOT];

  logic enable_r;
  logic write_r;
  logic sweep_r;  // read of a sweep over every word
  logic [ADDR_W-1:0] address_r;
  logic [WIDTH-1:0] wdata_r;
  logic [WIDTH-1:0] rdata;

  logic last_write_r;
  logic [ADDR_W-1:0] last_write_address_r;
  logic pending_r;
  logic pending_sweep_r;
  logic [ADDR_W-1:0] pending_address_r;
  logic [COUNT_W-1:0] pending_cycle_r;
  logic [WIDTH-1:0] expected_r;
  check_result_t result_r;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] bits;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      bits[chunk*32+:32] = $urandom();
    end
    case ($urandom_range(
        15
    ))
      0: bits = '0;
      1: bits = '1;
      default: ;
    endcase
    return bits[WIDTH-1:0];
  endfunction

  // Half of the random addresses come from a few hot words, so reads follow writes of the same
  // word.
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(1) == 0) begin
      return hot_r[$urandom_range(HOT-1)];
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference.delete();
      phase_r <= PHASE_START;
      index_r <= '0;
      cycle_r <= '0;
      enable_r <= 1'b0;
      write_r <= 1'b0;
      sweep_r <= 1'b0;
      last_write_r <= 1'b0;
      pending_r <= 1'b0;
      pending_sweep_r <= 1'b0;
      result_r <= '0;
      for (int hot = 0; hot < HOT; hot++) begin
        hot_r[hot] <= ADDR_W'($urandom_range(DEPTH - 1));
      end
    end else begin
      cycle_r <= cycle_r + 1;

      // CHECK THE READ OF THE LAST CYCLE
      if (pending_r) begin
        result_r.compares <= result_r.compares + 1;
        result_r.sweep_compares <= result_r.sweep_compares + COUNT_W'(pending_sweep_r);
        if (rdata !== expected_r) begin
          result_r.mismatches <= result_r.mismatches + 1;
          if (result_r.mismatches < 4) begin
            $display(
                "prg_ram_1rw DEPTH %0d WIDTH %0d: read of address %0d in cycle %0d expected %h, seen %h",
                DEPTH, WIDTH, pending_address_r, pending_cycle_r, expected_r, rdata);
          end
        end
      end

      // REFERENCE
      pending_r <= 1'b0;
      pending_sweep_r <= sweep_r;
      pending_address_r <= address_r;
      pending_cycle_r <= cycle_r;
      if (enable_r && !write_r && reference.exists(32'(address_r))) begin
        pending_r  <= 1'b1;
        expected_r <= reference[32'(address_r)];
        if (last_write_r && last_write_address_r == address_r) begin
          result_r.write_then_read <= result_r.write_then_read + 1;
        end
      end
      if (enable_r && write_r) begin
        reference[32'(address_r)] = wdata_r;
      end
      last_write_r <= enable_r && write_r;
      last_write_address_r <= address_r;

      // NEXT STIMULUS
      enable_r <= 1'b0;
      write_r <= 1'($urandom_range(1));
      sweep_r <= 1'b0;
      address_r <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata_r <= random_word();
      case (phase_r)
        PHASE_START: begin
          index_r <= '0;
          phase_r <= i_random ? PHASE_RANDOM : PHASE_WRITE_ALL;
        end
        PHASE_WRITE_ALL: begin
          enable_r  <= 1'b1;
          write_r   <= 1'b1;
          address_r <= ADDR_W'(index_r);
          index_r   <= index_r + 1;
          if (index_r == DEPTH - 1) begin
            index_r <= '0;
            phase_r <= PHASE_READ_ALL;
          end
        end
        PHASE_READ_ALL: begin
          if (index_r == 0) begin
            result_r.sweep_words <= COUNT_W'(reference.num());
          end
          enable_r  <= 1'b1;
          write_r   <= 1'b0;
          sweep_r   <= 1'b1;
          address_r <= ADDR_W'(index_r);
          index_r   <= index_r + 1;
          if (index_r == DEPTH - 1) begin
            index_r <= '0;
            phase_r <= PHASE_DRAIN;
          end
        end
        PHASE_RANDOM: begin
          enable_r  <= $urandom_range(3) != 0;
          address_r <= random_address();
          index_r   <= index_r + 1;
          if (index_r + 1 >= i_random_cycles) begin
            index_r <= '0;
            phase_r <= PHASE_READ_ALL;
          end
        end
        PHASE_DRAIN: begin
          index_r <= index_r + 1;
          if (index_r == 2) begin
            phase_r <= PHASE_DONE;
          end
        end
        default: result_r.done <= 1'b1;
      endcase
    end
  end

  // UNIT UNDER TEST
  // The enable is held low in reset because the stimulus flops start random, and a random address
  // past the end of a short array would trip the wrapper's range assertion before the first reset
  // edge.
  prg_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_enable (enable_r && i_rst_n),
      .i_write  (write_r),
      .i_address(address_r),
      .i_wdata  (wdata_r),
      .o_rdata  (rdata)
  );

  always_comb begin
    o_result = result_r;
    o_result.two_port = 1'b0;
    o_result.depth = COUNT_W'(DEPTH);
    o_result.width = COUNT_W'(WIDTH);
  end

endmodule
