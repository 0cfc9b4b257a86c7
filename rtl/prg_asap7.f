+define+PRG_ASAP7_MACROS
rtl/prg_pkg.sv
rtl/asap7/prg_asap7_sram_model.sv
rtl/asap7/prg_asap7_regfile_model.sv
rtl/asap7/fakeram7_64x21.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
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
