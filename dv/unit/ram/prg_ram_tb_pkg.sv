// Result record shared by the RAM wrapper checkers and their testbench.
package prg_ram_tb_pkg;

  localparam int unsigned COUNT_W = 32;

  typedef enum logic [2:0] {
    PHASE_START,
    PHASE_WRITE_ALL,
    PHASE_READ_ALL,
    PHASE_RANDOM,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  typedef struct packed {
    logic               two_port;
    logic [COUNT_W-1:0] depth;
    logic [COUNT_W-1:0] width;
    logic               done;
    logic [COUNT_W-1:0] compares;
    logic [COUNT_W-1:0] mismatches;
    logic [COUNT_W-1:0] collisions;       // reads excluded for a write to the same word
    logic [COUNT_W-1:0] write_then_read;  // compared reads of the word written one cycle before
    logic [COUNT_W-1:0] sweep_words;      // written words when the closing read sweep began
    logic [COUNT_W-1:0] sweep_compares;
  } check_result_t;

endpackage
