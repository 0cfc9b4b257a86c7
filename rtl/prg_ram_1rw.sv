// One-port RAM wrapper with a registered read.
module prg_ram_1rw #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_address,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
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

    always_ff @(posedge i_clk) begin
      if (i_enable && i_write) begin
        memory[i_address] <= i_wdata;
      end
      if (i_enable && !i_write) begin
        rdata_r <= memory[i_address];
      end
      read_r <= i_enable && !i_write;
    end

    // Read data is defined only in the cycle after a read, as on the macro.
`ifdef SYNTHESIS
    assign o_rdata = rdata_r;
`else
    assign o_rdata = read_r ? rdata_r : 'x;
`endif
  end

`ifdef PRG_ASAP7_MACROS
  // MACRO TILES
  // Depth tiles are picked by the high address bits and width tiles sit side by side. Arrays of
  // 64 words or less use the small macro so that a shallow array does not waste a deep one.
  if (USE_MACROS) begin : g_macros
    localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned TILE_WIDTH = (DEPTH <= 64) ? 21 : 32;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [ROW_W-1:0] address_row;
    logic [TILE_ADDR_W-1:0] tile_address;
    logic [PADDED_W-1:0] padded_wdata;
    // Padding bits of the last column are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROWS-1:0][WIDTH-1:0] row_word;

    if (ROWS > 1) begin : g_row_select
      assign address_row = i_address[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign address_row = '0;
    end

    assign tile_address = TILE_ADDR_W'(i_address);
    assign padded_wdata = PADDED_W'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_enable;

      assign tile_enable   = i_enable && (address_row == ROW_W'(row));
      assign row_word[row] = row_rdata[row][WIDTH-1:0];

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (TILE_DEPTH == 64) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_write),
              .addr_in(tile_address),
              .wd_in  (padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_enable),
              .we_in  (i_write),
              .addr_in(tile_address),
              .wd_in  (padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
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
        .i_read     (i_enable && !i_write),
        .i_row      (address_row),
        .i_row_rdata(row_word),
        .o_rdata    (o_rdata)
    );
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge i_clk) i_enable |-> 32'(i_address) < DEPTH);
`endif

endmodule
