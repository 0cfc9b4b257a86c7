// Simulation model of the fakeregfile_128x64 macro, pins as in its LEF.
module fakeregfile_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    output logic [  BITS-1:0] rdata_out,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic              ren_in,
    input  logic              rclk,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in,
    input  logic              wen_in,
    input  logic              wclk
);

  prg_asap7_regfile_model #(
      .DEPTH(WORDS),
      .WIDTH(BITS)
  ) u_model (
      .i_read_clk     (rclk),
      .i_read         (ren_in),
      .i_read_address (raddr_in),
      .o_rdata        (rdata_out),
      .i_write_clk    (wclk),
      .i_write        (wen_in),
      .i_write_address(waddr_in),
      .i_wdata        (wdata_in),
      .i_wmask        (wmask_in)
  );

endmodule
