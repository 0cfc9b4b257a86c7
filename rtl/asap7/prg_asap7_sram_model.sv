// Simulation model shared by the one-port ASAP7 SRAM macros.
module prg_asap7_sram_model #(
    parameter  int unsigned DEPTH  = 256,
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

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read_r;

  // ARRAY
  always_ff @(posedge i_clk) begin
    if (i_enable && i_write) begin
      memory[i_address] <= i_wdata;
    end
    if (i_enable && !i_write) begin
      rdata_r <= memory[i_address];
    end
    read_r <= i_enable && !i_write;
  end

  // The output is only defined in the cycle after a read, which is all the macro promises.
  assign o_rdata = read_r ? rdata_r : 'x;

endmodule
