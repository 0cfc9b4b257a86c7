// Two-port RAM wrapper, one read and one write port, registered read.
module prg_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_wdata
);

`ifdef PRG_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;  // larger arrays are macros
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // FLOP ARRAY
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic read_r;
    logic collision_r;

    always_ff @(posedge i_clk) begin
      if (i_write) begin
        memory[i_write_address] <= i_wdata;
      end
      if (i_read) begin
        rdata_r <= memory[i_read_address];
      end
      read_r <= i_read;
      collision_r <= i_read && i_write && (i_read_address == i_write_address);
    end

    // A read that meets a write to its own address returns X, so nothing may rely on it.
`ifdef SYNTHESIS
    assign o_rdata = rdata_r;
`else
    assign o_rdata = (read_r && !collision_r) ? rdata_r : 'x;
`endif
  end

`ifdef PRG_ASAP7_MACROS
  // MACRO TILES
  // Depth tiles are picked by the high address bits and width tiles sit side by side. The write
  // mask is tied high because every write replaces the whole word.
  if (USE_MACROS) begin : g_macros
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [TILE_ADDR_W-1:0] tile_read_address;
    logic [TILE_ADDR_W-1:0] tile_write_address;
    logic [PADDED_W-1:0] padded_wdata;
    logic [TILE_WIDTH-1:0] write_mask;
    // Padding bits of the last column are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROWS-1:0][WIDTH-1:0] row_word;

    if (ROWS > 1) begin : g_row_select
      assign read_row  = i_read_address[ADDR_W-1:TILE_ADDR_W];
      assign write_row = i_write_address[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    assign tile_read_address = TILE_ADDR_W'(i_read_address);
    assign tile_write_address = TILE_ADDR_W'(i_write_address);
    assign padded_wdata = PADDED_W'(i_wdata);
    assign write_mask = '1;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_read;
      logic tile_write;

      assign tile_read = i_read && (read_row == ROW_W'(row));
      assign tile_write = i_write && (write_row == ROW_W'(row));
      assign row_word[row] = row_rdata[row][WIDTH-1:0];

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_read_address),
              .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_write_address),
              .wdata_in (padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask)
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_read_address),
              .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_write_address),
              .wdata_in (padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_read),
              .raddr_in (tile_read_address),
              .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_write),
              .waddr_in (tile_write_address),
              .wdata_in (padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask)
          );
        end
      end
    end

    // READ SELECT
    prg_ram_read_select #(
        .ROWS (ROWS),
        .WIDTH(WIDTH)
    ) u_read_select (
        .i_clk      (i_clk),
        .i_read     (i_read),
        .i_row      (read_row),
        .i_row_rdata(row_word),
        .o_rdata    (o_rdata)
    );
  end
`endif

endmodule
