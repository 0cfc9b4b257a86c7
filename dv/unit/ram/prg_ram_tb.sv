// Every RAM wrapper shape under test side by side, each with its own checker.
module prg_ram_tb
  import prg_ram_tb_pkg::*;
#(
    localparam int unsigned TWO_PORT_DEPTHS = 6,
    localparam int unsigned TWO_PORT_WIDTHS = 4,
    localparam int unsigned ONE_PORT_DEPTHS = 4,
    localparam int unsigned ONE_PORT_WIDTHS = 4,
    localparam int unsigned TWO_PORT_RAMS   = TWO_PORT_DEPTHS * TWO_PORT_WIDTHS,
    localparam int unsigned RAMS            = TWO_PORT_RAMS + ONE_PORT_DEPTHS * ONE_PORT_WIDTHS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_random,
    input  logic          [COUNT_W-1:0] i_random_cycles,
    output logic                        o_done,
    output check_result_t [   RAMS-1:0] o_results
);

  // SHAPES
  // Depth 64 by width 64 sits exactly at the macro threshold and stays in flops. Depths 1200 and
  // 2400 are not multiples of any tile depth and give more than one group of eight tile rows in
  // the read select.
  localparam int unsigned TWO_PORT_DEPTH[TWO_PORT_DEPTHS] = '{32, 64, 128, 256, 1024, 1200};
  localparam int unsigned TWO_PORT_WIDTH[TWO_PORT_WIDTHS] = '{46, 64, 100, 180};
  localparam int unsigned ONE_PORT_DEPTH[ONE_PORT_DEPTHS] = '{64, 256, 1024, 2400};
  localparam int unsigned ONE_PORT_WIDTH[ONE_PORT_WIDTHS] = '{21, 32, 64, 70};

  logic [RAMS-1:0] done;

  // TWO-PORT RAMS
  for (genvar index = 0; index < TWO_PORT_RAMS; index++) begin : g_two_port
    prg_ram_check #(
        .TWO_PORT(1'b1),
        .DEPTH   (TWO_PORT_DEPTH[index/TWO_PORT_WIDTHS]),
        .WIDTH   (TWO_PORT_WIDTH[index%TWO_PORT_WIDTHS])
    ) u_check (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_random       (i_random),
        .i_random_cycles(i_random_cycles),
        .o_result       (o_results[index])
    );
  end

  // ONE-PORT RAMS
  for (genvar index = TWO_PORT_RAMS; index < RAMS; index++) begin : g_one_port
    prg_ram_check #(
        .TWO_PORT(1'b0),
        .DEPTH   (ONE_PORT_DEPTH[(index-TWO_PORT_RAMS)/ONE_PORT_WIDTHS]),
        .WIDTH   (ONE_PORT_WIDTH[(index-TWO_PORT_RAMS)%ONE_PORT_WIDTHS])
    ) u_check (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_random       (i_random),
        .i_random_cycles(i_random_cycles),
        .o_result       (o_results[index])
    );
  end

  always_comb begin
    for (int index = 0; index < RAMS; index++) begin
      done[index] = o_results[index].done;
    end
  end

  assign o_done = &done;

endmodule
