// Simulation model shared by the ASAP7 register-file macros, one read and one write port.
module prg_asap7_regfile_model #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_read_clk,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_write_clk,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read_r;
  logic collision_r;

  // WRITE PORT
  always_ff @(posedge i_write_clk) begin
    if (i_write) begin
      memory[i_write_address] <= (memory[i_write_address] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // READ PORT
  // A read of the word being written returns X, because the macro does not define that case.
  always_ff @(posedge i_read_clk) begin
    if (i_read) begin
      rdata_r <= memory[i_read_address];
    end
    read_r <= i_read;
    collision_r <= i_read && i_write && (i_read_address == i_write_address);
  end

  assign o_rdata = (read_r && !collision_r) ? rdata_r : 'x;

endmodule
