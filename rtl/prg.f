rtl/prg_pkg.sv
rtl/prg_ram_read_select.sv
rtl/prg_ram_1rw.sv
rtl/prg_ram_1r1w.sv
rtl/prg_fifo.sv
rtl/prg_ingress.sv
rtl/prg_ref.sv
rtl/prg_check.sv
rtl/prg_oot.sv
rtl/prg_ledger.sv
rtl/prg_rate.sv
rtl/prg_egress.sv
rtl/prg_csr.sv
rtl/prg_top.sv
