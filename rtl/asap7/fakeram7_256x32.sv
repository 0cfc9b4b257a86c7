// Simulation model of the fakeram7_256x32 macro, pins as in its LEF.
module fakeram7_256x32 #(
    localparam int unsigned WORDS  = 256,
    localparam int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    output logic [  BITS-1:0] rd_out,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic              we_in,
    input  logic [  BITS-1:0] wd_in,
    input  logic              clk,
    input  logic              ce_in
);

  prg_asap7_sram_model #(
      .DEPTH(WORDS),
      .WIDTH(BITS)
  ) u_model (
      .i_clk    (clk),
      .i_enable (ce_in),
      .i_write  (we_in),
      .i_address(addr_in),
      .i_wdata  (wd_in),
      .o_rdata  (rd_out)
  );

endmodule
