// Limit banks with commit and background refresh, and the reference price table.
module prg_ref
  import prg_pkg::*;
#(
    parameter int unsigned ACCOUNTS    = 16,
    parameter int unsigned INSTRUMENTS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,
    input logic i_init_done,
    output logic o_init_done,
    // ORDER PATH
    input logic i_s1_lookup,
    // Waived because only the marks of the beat and the account and
    // instrument of the order are read, and tables use the low index bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_t i_beat,
    input order_beat_t i_s1_order,
    /* verilator lint_on UNUSEDSIGNAL */
    output inst_limit_t o_s2_inst_limit,
    output acct_limit_t o_s2_acct_limit,
    output reference_t o_s2_reference,
    // REFERENCE PRICE SIDE PORT
    input logic i_refp_valid,
    output logic o_refp_ready,
    input logic [INSTRUMENT_FIELD_W-1:0] i_refp_instrument,
    input logic [PRICE_W-1:0] i_refp_price,
    input logic i_refp_price_valid,
    input logic i_refp_halt,
    // TABLE COMMANDS
    input logic i_inst_write,
    input inst_limit_t i_inst_data,
    input logic i_acct_write,
    input acct_limit_t i_acct_data,
    input logic i_ref_write,
    input reference_t i_ref_data,
    // Waived because the register block range-checks every index, so only
    // the low bits address a table.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [INSTRUMENT_FIELD_W-1:0] i_inst_index,
    input logic [ACCOUNT_FIELD_W-1:0] i_acct_index,
    input logic [INSTRUMENT_FIELD_W-1:0] i_ref_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_commit,
    output logic o_busy,
    output logic o_active_bank
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned INST_ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned ACCT_ADDR_W = $clog2(ACCOUNTS);
  localparam logic [INST_ADDR_W-1:0] LAST_INSTRUMENT = INST_ADDR_W'(INSTRUMENTS - 1);
  localparam logic [INST_ADDR_W-1:0] ACCOUNT_END = INST_ADDR_W'(ACCOUNTS);

  // INITIALISATION
  logic init_done_r;
  logic [INST_ADDR_W-1:0] init_index_r;
  logic init_sweep;
  logic init_acct_sweep;

  // BANK SELECTION AND REFRESH
  logic active_bank_r;
  logic s1_bank_r;  // bank sampled by the first beat now at stage 1
  logic s2_bank_r;  // bank read by the last lookup
  logic busy_r;
  logic [INST_ADDR_W-1:0] copy_index_r;
  logic copy_reads_done_r;
  logic copy_data_r;  // a copy read returns its data in this cycle
  logic copy_acct_data_r;
  logic copy_last_data_r;
  logic copy_write_r;
  logic copy_acct_write_r;
  logic copy_last_write_r;
  logic [INST_ADDR_W-1:0] copy_read_index_r;
  logic [INST_ADDR_W-1:0] copy_write_index_r;
  inst_limit_t inst_copy_r;
  acct_limit_t acct_copy_r;
  logic lookup;
  logic old_bank_waiting;
  logic active_port_taken;
  logic copy_read;
  logic copy_acct_read;

  // LIMIT BANK PORTS
  logic [BANKS-1:0] lookup_bank;
  logic [BANKS-1:0] copy_read_bank;
  logic [BANKS-1:0] copy_write_bank;
  logic [BANKS-1:0] copy_acct_read_bank;
  logic [BANKS-1:0] copy_acct_write_bank;
  logic [BANKS-1:0] inst_command_bank;
  logic [BANKS-1:0] acct_command_bank;
  logic [BANKS-1:0] inst_enable;
  logic [BANKS-1:0] inst_write_enable;
  logic [INST_ADDR_W-1:0] inst_address[BANKS];
  inst_limit_t inst_wdata[BANKS];
  inst_limit_t inst_rdata[BANKS];
  logic [BANKS-1:0] acct_enable;
  logic [BANKS-1:0] acct_write_enable;
  logic [ACCT_ADDR_W-1:0] acct_address[BANKS];
  acct_limit_t acct_wdata[BANKS];
  acct_limit_t acct_rdata[BANKS];

  // REFERENCE UPDATES
  logic refp_accept;
  logic refp_in_range;
  logic update_nxt;
  logic update_valid_r;
  logic [INST_ADDR_W-1:0] update_address_r;
  reference_t update_data_r;
  logic reference_write;
  logic [INST_ADDR_W-1:0] reference_write_address;
  reference_t reference_wdata;
  reference_t reference_rdata;

  // STAGE 2 DATA
  logic lookup_read_r;
  logic limit_hold_load;
  logic limit_hold_valid_r;
  inst_limit_t inst_hold_r;
  acct_limit_t acct_hold_r;
  inst_limit_t inst_lookup_data;
  acct_limit_t acct_lookup_data;
  logic reference_bypass;
  logic reference_hold_load;
  logic reference_hold_valid_r;
  reference_t reference_hold_r;

  // INITIALISATION SWEEP
  assign init_sweep      = !init_done_r;
  assign init_acct_sweep = init_sweep && (init_index_r < ACCOUNT_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_done_r  <= (init_index_r == LAST_INSTRUMENT);
      init_index_r <= init_index_r + 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // PORT USE
  // A refresh read takes the active bank only when no lookup reads it, and
  // never starts while an order that sampled the old bank still waits at
  // stage 1, because that order must read the old bank before it is rewritten.
  assign lookup = i_s1_lookup && i_advance;
  assign old_bank_waiting = i_s1_lookup && (s1_bank_r != active_bank_r);
  assign active_port_taken = lookup && (s1_bank_r == active_bank_r);
  assign copy_read = busy_r && !copy_reads_done_r && !old_bank_waiting && !active_port_taken;
  assign copy_acct_read = copy_read && (copy_index_r < ACCOUNT_END);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_use
    assign lookup_bank[bank]          = lookup && (s1_bank_r == 1'(bank));
    assign copy_read_bank[bank]       = copy_read && (active_bank_r == 1'(bank));
    assign copy_acct_read_bank[bank]  = copy_acct_read && (active_bank_r == 1'(bank));
    assign copy_write_bank[bank]      = copy_write_r && (active_bank_r != 1'(bank));
    assign copy_acct_write_bank[bank] = copy_acct_write_r && (active_bank_r != 1'(bank));
    assign inst_command_bank[bank]    = i_inst_write && (active_bank_r != 1'(bank));
    assign acct_command_bank[bank]    = i_acct_write && (active_bank_r != 1'(bank));
  end

  // BANK SAMPLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_bank_r <= 1'b0;
    end else if (i_advance && i_beat.valid && i_beat.first) begin
      s1_bank_r <= active_bank_r;
    end
  end

  // COMMIT AND REFRESH
  // Copy data is registered between the read of the active bank and the write of the shadow
  // bank, so no path runs from one bank's macros to the other's. The copy therefore writes each
  // word two cycles after its read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_bank_r     <= 1'b0;
      busy_r            <= 1'b0;
      copy_index_r      <= '0;
      copy_reads_done_r <= 1'b0;
      copy_data_r       <= 1'b0;
      copy_acct_data_r  <= 1'b0;
      copy_last_data_r  <= 1'b0;
      copy_write_r      <= 1'b0;
      copy_acct_write_r <= 1'b0;
      copy_last_write_r <= 1'b0;
    end else begin
      copy_data_r       <= copy_read;
      copy_acct_data_r  <= copy_acct_read;
      copy_last_data_r  <= copy_read && (copy_index_r == LAST_INSTRUMENT);
      copy_write_r      <= copy_data_r;
      copy_acct_write_r <= copy_acct_data_r;
      copy_last_write_r <= copy_last_data_r;
      if (i_commit) begin
        active_bank_r     <= !active_bank_r;
        busy_r            <= 1'b1;
        copy_index_r      <= '0;
        copy_reads_done_r <= 1'b0;
      end else begin
        if (copy_read) begin
          copy_index_r      <= copy_index_r + 1'b1;
          copy_reads_done_r <= (copy_index_r == LAST_INSTRUMENT);
        end
        if (copy_last_write_r) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_read) begin
      copy_read_index_r <= copy_index_r;
    end
    if (copy_data_r) begin
      copy_write_index_r <= copy_read_index_r;
      inst_copy_r        <= inst_rdata[active_bank_r];
      acct_copy_r        <= acct_rdata[active_bank_r];
    end
  end

  assign o_busy        = busy_r;
  assign o_active_bank = active_bank_r;

  // INSTRUMENT LIMIT BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_inst_bank
    always_comb begin
      inst_enable[bank] = init_sweep || lookup_bank[bank] || copy_read_bank[bank] ||
          copy_write_bank[bank] || inst_command_bank[bank];
      inst_write_enable[bank] = init_sweep || copy_write_bank[bank] || inst_command_bank[bank];

      if (init_sweep) begin
        inst_address[bank] = init_index_r;
      end else if (lookup_bank[bank]) begin
        inst_address[bank] = i_s1_order.instrument[INST_ADDR_W-1:0];
      end else if (copy_read_bank[bank]) begin
        inst_address[bank] = copy_index_r;
      end else if (copy_write_bank[bank]) begin
        inst_address[bank] = copy_write_index_r;
      end else begin
        inst_address[bank] = i_inst_index[INST_ADDR_W-1:0];
      end

      if (init_sweep) begin
        inst_wdata[bank] = '0;
      end else if (copy_write_bank[bank]) begin
        inst_wdata[bank] = inst_copy_r;
      end else begin
        inst_wdata[bank] = i_inst_data;
      end
    end

    prg_ram_1rw #(
        .DEPTH(INSTRUMENTS),
        .WIDTH(INST_LIMIT_W)
    ) u_inst_ram (
        .i_clk    (i_clk),
        .i_enable (inst_enable[bank]),
        .i_write  (inst_write_enable[bank]),
        .i_address(inst_address[bank]),
        .i_wdata  (inst_wdata[bank]),
        .o_rdata  (inst_rdata[bank])
    );
  end

  // ACCOUNT LIMIT BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_acct_bank
    always_comb begin
      acct_enable[bank] = init_acct_sweep || lookup_bank[bank] || copy_acct_read_bank[bank] ||
          copy_acct_write_bank[bank] || acct_command_bank[bank];
      acct_write_enable[bank] = init_acct_sweep || copy_acct_write_bank[bank] ||
          acct_command_bank[bank];

      if (init_sweep) begin
        acct_address[bank] = init_index_r[ACCT_ADDR_W-1:0];
      end else if (lookup_bank[bank]) begin
        acct_address[bank] = i_s1_order.account[ACCT_ADDR_W-1:0];
      end else if (copy_acct_read_bank[bank]) begin
        acct_address[bank] = copy_index_r[ACCT_ADDR_W-1:0];
      end else if (copy_acct_write_bank[bank]) begin
        acct_address[bank] = copy_write_index_r[ACCT_ADDR_W-1:0];
      end else begin
        acct_address[bank] = i_acct_index[ACCT_ADDR_W-1:0];
      end

      if (init_sweep) begin
        acct_wdata[bank] = '0;
      end else if (copy_acct_write_bank[bank]) begin
        acct_wdata[bank] = acct_copy_r;
      end else begin
        acct_wdata[bank] = i_acct_data;
      end
    end

    prg_ram_1rw #(
        .DEPTH(ACCOUNTS),
        .WIDTH(ACCT_LIMIT_W)
    ) u_acct_ram (
        .i_clk    (i_clk),
        .i_enable (acct_enable[bank]),
        .i_write  (acct_write_enable[bank]),
        .i_address(acct_address[bank]),
        .i_wdata  (acct_wdata[bank]),
        .o_rdata  (acct_rdata[bank])
    );
  end

  // REFERENCE UPDATES
  // An accepted update is written one cycle later, so a lookup in that cycle
  // takes the update data instead of the colliding RAM read.
  assign o_refp_ready = i_rst_n && i_init_done && !i_ref_write;
  assign refp_accept = i_refp_valid && o_refp_ready;
  assign refp_in_range = 32'(i_refp_instrument) < INSTRUMENTS;
  assign update_nxt = i_ref_write || (refp_accept && refp_in_range);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
    end else begin
      update_valid_r <= update_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_write) begin
      update_address_r <= i_ref_index[INST_ADDR_W-1:0];
      update_data_r    <= i_ref_data;
    end else if (update_nxt) begin
      update_address_r    <= i_refp_instrument[INST_ADDR_W-1:0];
      update_data_r.halt  <= i_refp_halt;
      update_data_r.valid <= i_refp_price_valid;
      update_data_r.price <= i_refp_price;
    end
  end

  // REFERENCE TABLE
  assign reference_write = init_sweep || update_valid_r;
  assign reference_write_address = init_sweep ? init_index_r : update_address_r;
  assign reference_wdata = init_sweep ? '0 : update_data_r;

  prg_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(REFERENCE_W)
  ) u_reference_ram (
      .i_clk          (i_clk),
      .i_read         (lookup),
      .i_read_address (i_s1_order.instrument[INST_ADDR_W-1:0]),
      .o_rdata        (reference_rdata),
      .i_write        (reference_write),
      .i_write_address(reference_write_address),
      .i_wdata        (reference_wdata)
  );

  // STAGE 2 LIMITS
  // Data read in a ready cycle is held if the next cycle stalls, because a
  // refresh read may take the port while the order waits at stage 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_read_r <= 1'b0;
      s2_bank_r     <= 1'b0;
    end else begin
      lookup_read_r <= lookup;
      if (lookup) begin
        s2_bank_r <= s1_bank_r;
      end
    end
  end

  assign inst_lookup_data = inst_rdata[s2_bank_r];
  assign acct_lookup_data = acct_rdata[s2_bank_r];
  assign limit_hold_load  = lookup_read_r && !i_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_hold_valid_r <= 1'b0;
    end else if (i_advance) begin
      limit_hold_valid_r <= 1'b0;
    end else if (limit_hold_load) begin
      limit_hold_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (limit_hold_load) begin
      inst_hold_r <= inst_lookup_data;
      acct_hold_r <= acct_lookup_data;
    end
  end

  assign o_s2_inst_limit = limit_hold_valid_r ? inst_hold_r : inst_lookup_data;
  assign o_s2_acct_limit = limit_hold_valid_r ? acct_hold_r : acct_lookup_data;

  // STAGE 2 REFERENCE
  assign reference_bypass = lookup && update_valid_r &&
      (update_address_r == i_s1_order.instrument[INST_ADDR_W-1:0]);
  assign reference_hold_load = lookup_read_r && !i_advance && !reference_hold_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference_hold_valid_r <= 1'b0;
    end else if (reference_bypass) begin
      reference_hold_valid_r <= 1'b1;
    end else if (i_advance) begin
      reference_hold_valid_r <= 1'b0;
    end else if (reference_hold_load) begin
      reference_hold_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reference_bypass) begin
      reference_hold_r <= update_data_r;
    end else if (reference_hold_load) begin
      reference_hold_r <= reference_rdata;
    end
  end

  assign o_s2_reference = reference_hold_valid_r ? reference_hold_r : reference_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    bank_port_single_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          init_sweep,
          lookup_bank[bank],
          copy_read_bank[bank],
          copy_write_bank[bank],
          inst_command_bank[bank],
          acct_command_bank[bank]
        }
    ));

    no_write_under_lookup :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lookup_bank[bank] |-> !inst_write_enable[bank] && !acct_write_enable[bank]);

    bank_read_is_lookup_or_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inst_enable[bank] && !inst_write_enable[bank] && !copy_read_bank[bank]
        |-> i_s1_lookup && i_advance);

    refresh_waits_for_old_bank_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        copy_write_bank[bank] |-> !(i_s1_lookup && s1_bank_r == 1'(bank)));
  end

  commands_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_write || i_acct_write || i_commit |-> i_init_done && !busy_r);

  single_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_inst_write, i_acct_write, i_ref_write, i_commit}
  ));

  inst_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_write |-> 32'(i_inst_index) < INSTRUMENTS);

  acct_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acct_write |-> 32'(i_acct_index) < ACCOUNTS);

  reference_command_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ref_write |-> i_init_done && 32'(i_ref_index) < INSTRUMENTS);

  no_refp_ready_before_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_refp_ready);

  lookup_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup |-> init_done_r);

  first_beat_in_ready_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat.valid |-> i_advance);

  limit_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      limit_hold_valid_r && !i_advance |-> !limit_hold_load);

  reference_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reference_hold_valid_r && !i_advance |-> !reference_hold_load && !reference_bypass);

`endif

endmodule
