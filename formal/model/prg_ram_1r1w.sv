// Formal model of the two-port RAM whose read data is arbitrary wherever the macro gives none.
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

  // ARRAY
  // The block name matches the RTL wrapper, so a harness reaches the array by the same path in
  // the proof and in Verilator.
  if (1) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic read_r;
    logic collision_r;
    // The formal tools give this a new free value in every cycle.
    /* verilator lint_off UNDRIVEN */
    (* anyseq *) logic [WIDTH-1:0] undefined;
    /* verilator lint_on UNDRIVEN */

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

    assign o_rdata = (read_r && !collision_r) ? rdata_r : undefined;
  end

endmodule
