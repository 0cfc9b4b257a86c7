// Read select of a RAM built from rows of macro tiles.
module prg_ram_read_select #(
    parameter  int unsigned ROWS       = 2,
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned GROUP_ROWS = 8,
    localparam int unsigned ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_read,
    input  logic [ROW_W-1:0]            i_row,
    input  logic [ ROWS-1:0][WIDTH-1:0] i_row_rdata,
    output logic [WIDTH-1:0]            o_rdata
);

  localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  if (ROWS == 1) begin : g_single_row
    logic unused_select;
    assign unused_select = ^{i_read, i_row};
    assign o_rdata = i_row_rdata[0];
  end else begin : g_rows
    logic [ROWS-1:0] selected_r;
    logic [GROUPS-1:0][WIDTH-1:0] group_rdata;

    // ROW SELECT
    // Each row keeps its own select flop, loaded with the decoded row of every read. A single
    // registered row number would drive the multiplexer select of every tile output across the
    // macro array, which placement could not buffer within the cycle at the default size.
    always_ff @(posedge i_clk) begin
      if (i_read) begin
        for (int row = 0; row < ROWS; row++) begin
          selected_r[row] <= (i_row == ROW_W'(row));
        end
      end
    end

    // AND-OR TREE
    // Rows are gathered in groups of neighbours first, so each group's result can be placed
    // beside its tiles. The unselected rows read as zero.
    always_comb begin
      group_rdata = '0;
      for (int row = 0; row < ROWS; row++) begin
        group_rdata[row/GROUP_ROWS] |= i_row_rdata[row] & {WIDTH{selected_r[row]}};
      end
    end

    always_comb begin
      o_rdata = '0;
      for (int group = 0; group < GROUPS; group++) begin
        o_rdata |= group_rdata[group];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  row_in_range :
  assert property (@(posedge i_clk) i_read |-> 32'(i_row) < ROWS);
`endif

endmodule
