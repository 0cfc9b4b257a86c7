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

  // Read data is defined only in the cycle after a read, as on the macro.
`ifdef SYNTHESIS
  assign o_rdata = rdata_r;
`else
  assign o_rdata = read_r ? rdata_r : 'x;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge i_clk) i_enable |-> 32'(i_address) < DEPTH);
`endif

endmodule
