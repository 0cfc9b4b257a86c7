// RAM wrapper driven with writes and reads and checked against an associative array.
module prg_ram_check
  import prg_ram_tb_pkg::*;
#(
    parameter  bit          TWO_PORT = 1'b1,           // prg_ram_1r1w, else prg_ram_1rw
    parameter  int unsigned DEPTH    = 32,
    parameter  int unsigned WIDTH    = 46,
    localparam int unsigned ADDR_W   = $clog2(DEPTH),
    localparam int unsigned HOT      = 4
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

  logic read_r;
  logic sweep_r;  // read of a sweep over every word
  logic [ADDR_W-1:0] read_address_r;
  logic write_r;
  logic [ADDR_W-1:0] write_address_r;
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

  // Half of the random addresses come from a few hot words, to place reads next to writes of the
  // same word.
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(1) == 0) begin
      return hot_r[$urandom_range(HOT-1)];
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  always @(posedge i_clk) begin
    logic access;
    logic access_write;
    logic [ADDR_W-1:0] address;
    if (!i_rst_n) begin
      reference.delete();
      phase_r <= PHASE_START;
      index_r <= '0;
      cycle_r <= '0;
      read_r <= 1'b0;
      sweep_r <= 1'b0;
      write_r <= 1'b0;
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
                "%s DEPTH %0d WIDTH %0d: read of address %0d in cycle %0d expected %h, seen %h",
                TWO_PORT ? "prg_ram_1r1w" : "prg_ram_1rw", DEPTH, WIDTH, pending_address_r,
                pending_cycle_r, expected_r, rdata);
          end
        end
      end

      // REFERENCE
      // A read that meets a write to its own word returns X by contract, so it is left out.
      pending_r <= 1'b0;
      pending_sweep_r <= sweep_r;
      pending_address_r <= read_address_r;
      pending_cycle_r <= cycle_r;
      if (read_r) begin
        if (write_r && write_address_r == read_address_r) begin
          result_r.collisions <= result_r.collisions + 1;
        end else if (reference.exists(32'(read_address_r))) begin
          pending_r  <= 1'b1;
          expected_r <= reference[32'(read_address_r)];
          if (last_write_r && last_write_address_r == read_address_r) begin
            result_r.write_then_read <= result_r.write_then_read + 1;
          end
        end
      end
      if (write_r) begin
        reference[32'(write_address_r)] = wdata_r;
      end
      last_write_r <= write_r;
      last_write_address_r <= write_address_r;

      // NEXT STIMULUS
      read_r <= 1'b0;
      sweep_r <= 1'b0;
      write_r <= 1'b0;
      read_address_r <= ADDR_W'($urandom_range(DEPTH - 1));
      write_address_r <= ADDR_W'($urandom_range(DEPTH - 1));
      wdata_r <= random_word();
      case (phase_r)
        PHASE_START: begin
          index_r <= '0;
          phase_r <= i_random ? PHASE_RANDOM : PHASE_WRITE_ALL;
        end
        PHASE_WRITE_ALL: begin
          write_r <= 1'b1;
          write_address_r <= ADDR_W'(index_r);
          index_r <= index_r + 1;
          if (index_r == DEPTH - 1) begin
            index_r <= '0;
            phase_r <= PHASE_READ_ALL;
          end
        end
        PHASE_READ_ALL: begin
          if (index_r == 0) begin
            result_r.sweep_words <= COUNT_W'(reference.num());
          end
          read_r <= 1'b1;
          sweep_r <= 1'b1;
          read_address_r <= ADDR_W'(index_r);
          index_r <= index_r + 1;
          if (index_r == DEPTH - 1) begin
            index_r <= '0;
            phase_r <= PHASE_DRAIN;
          end
        end
        PHASE_RANDOM: begin
          if (TWO_PORT) begin
            read_r <= $urandom_range(3) != 0;
            write_r <= $urandom_range(3) != 0;
            read_address_r <= random_address();
            write_address_r <= random_address();
          end else begin
            // One port takes one access per cycle, at one address
            access = $urandom_range(3) != 0;
            access_write = 1'($urandom_range(1));
            address = random_address();
            read_r <= access && !access_write;
            write_r <= access && access_write;
            read_address_r <= address;
            write_address_r <= address;
          end
          index_r <= index_r + 1;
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
  // The strobes are held low in reset because the stimulus flops start random, and a random read
  // address past the end of a short array would trip the wrapper's range assertion before the first
  // reset edge.
  if (TWO_PORT) begin : g_two_port
    prg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk          (i_clk),
        .i_read         (read_r && i_rst_n),
        .i_read_address (read_address_r),
        .o_rdata        (rdata),
        .i_write        (write_r && i_rst_n),
        .i_write_address(write_address_r),
        .i_wdata        (wdata_r)
    );
  end else begin : g_one_port
    prg_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_enable ((read_r || write_r) && i_rst_n),
        .i_write  (write_r),
        .i_address(write_r ? write_address_r : read_address_r),
        .i_wdata  (wdata_r),
        .o_rdata  (rdata)
    );
  end

  always_comb begin
    o_result = result_r;
    o_result.two_port = TWO_PORT;
    o_result.depth = COUNT_W'(DEPTH);
    o_result.width = COUNT_W'(WIDTH);
  end

endmodule
