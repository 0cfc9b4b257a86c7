rtl/prg_oe_pkg.sv
rtl/prg_ram_read_select.sv
rtl/prg_ram_1rw.sv
rtl/prg_ram_1r1w.sv
rtl/prg_fifo.sv
rtl/prg_oe_txin.sv
rtl/prg_oe_txbuf_walk.sv
rtl/prg_oe_txbuf.sv
rtl/prg_oe_sched.sv
rtl/prg_oe_txframe_csum.sv
rtl/prg_oe_txframe_host.sv
rtl/prg_oe_txframe_out.sv
rtl/prg_oe_txframe.sv
rtl/prg_oe_rxfifo.sv
rtl/prg_oe_rxparse.sv
rtl/prg_oe_rxout.sv
rtl/prg_oe_conn_timer.sv
rtl/prg_oe_conn.sv
rtl/prg_oe_csr_counters.sv
rtl/prg_oe_csr.sv
rtl/prg_oe_top.sv
