# PROOFS
# One SymbiYosys task per entry, as unit/task. Any status other than PASS fails the target,
# so a failed, undecided or timed-out proof stops make.
FORMAL_BUILD ?= $(abspath $(BUILD)/formal)
# The longest come first so that the parallel jobs finish close together.
FORMAL_PROOFS := prg_ingress/orders prg_oe_txin/bounded prg_oe_conn/prove prg_oot/wide \
	prg_ledger/wide prg_oot/prove prg_ingress/reports prg_egress/prove prg_oe_rxfifo/prove \
	prg_ledger/prove prg_oe_sched/prove prg_oot/cover prg_oe_txin/cover prg_ingress/slots \
	prg_oe_sched/cover prg_egress/cover prg_ledger/cover prg_ingress/cover \
	prg_oe_txframe_out/prove prg_oe_conn/cover prg_oe_txframe_out/cover prg_oe_rxfifo/cover \
	prg_fifo/depth3 prg_fifo/depth4 prg_fifo/cover

# Recipe variables are escaped so that they are read when the recipe runs.
define formal_proof_rule
formal-proof-$(subst /,-,$(1)):
	@mkdir -p $$(FORMAL_BUILD)/sby
	@cd formal && sby -f -d $$(abspath $$(FORMAL_BUILD))/sby/$(subst /,-,$(1)) \
	  $(patsubst %/,%,$(dir $(1))).sby $(notdir $(1)) > $$(FORMAL_BUILD)/sby/$(subst /,-,$(1)).log 2>&1 \
	  || { tail -n 40 $$(FORMAL_BUILD)/sby/$(subst /,-,$(1)).log; exit 1; }
	@echo "$(1): $$$$(cat $$(FORMAL_BUILD)/sby/$(subst /,-,$(1))/status)"
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_proof_rule,$(proof))))

# VERILATOR RUNS
# Each harness runs its concurrent assertions under random traffic on a fixed seed. The RAM
# wrapper is the RTL one here, so its undefined read data is randomised.
FORMAL_SIMS := prg_fifo3 prg_fifo4 prg_egress prg_ingress prg_oot prg_ledger prg_oe_rxfifo \
	prg_oe_sched prg_oe_txframe_out prg_oe_txin prg_oe_conn
FORMAL_VERILATOR := verilator --binary --assert --timing -Wall --x-assign unique --x-initial unique \
	-j 1 formal/waivers.vlt
FORMAL_RUN_FLAGS := +verilator+seed+1 +verilator+rand+reset+2

formal_sim_unit_prg_fifo3 := prg_fifo
formal_sim_unit_prg_fifo4 := prg_fifo
formal_sim_unit_prg_egress := prg_egress
formal_sim_unit_prg_ingress := prg_ingress
formal_sim_unit_prg_oot := prg_oot
formal_sim_unit_prg_ledger := prg_ledger
formal_sim_unit_prg_oe_rxfifo := prg_oe_rxfifo
formal_sim_unit_prg_oe_sched := prg_oe_sched
formal_sim_unit_prg_oe_txframe_out := prg_oe_txframe_out
formal_sim_unit_prg_oe_txin := prg_oe_txin
formal_sim_unit_prg_oe_conn := prg_oe_conn

formal_sim_flags_prg_fifo3 := -GDEPTH=3
formal_sim_flags_prg_fifo4 := -GDEPTH=4

formal_sim_rtl_prg_fifo3 := rtl/prg_fifo.sv
formal_sim_rtl_prg_fifo4 := rtl/prg_fifo.sv
formal_sim_rtl_prg_egress := rtl/prg_pkg.sv rtl/prg_egress.sv
formal_sim_rtl_prg_ingress := rtl/prg_pkg.sv rtl/prg_fifo.sv rtl/prg_ingress.sv
formal_sim_rtl_prg_oot := rtl/prg_pkg.sv rtl/prg_ram_1r1w.sv rtl/prg_oot.sv
formal_sim_rtl_prg_ledger := rtl/prg_pkg.sv rtl/prg_ram_1r1w.sv rtl/prg_ledger.sv
formal_sim_rtl_prg_oe_rxfifo := rtl/prg_ram_1r1w.sv rtl/prg_fifo.sv rtl/prg_oe_rxfifo.sv
formal_sim_rtl_prg_oe_sched := rtl/prg_oe_pkg.sv rtl/prg_oe_sched.sv
formal_sim_rtl_prg_oe_txframe_out := rtl/prg_oe_pkg.sv rtl/prg_oe_txframe_out.sv
formal_sim_rtl_prg_oe_txin := rtl/prg_oe_pkg.sv rtl/prg_fifo.sv rtl/prg_oe_txin.sv
formal_sim_rtl_prg_oe_conn := rtl/prg_oe_pkg.sv rtl/prg_oe_conn_timer.sv rtl/prg_oe_conn.sv

define formal_sim_rule
formal-sim-$(1):
	@mkdir -p $$(FORMAL_BUILD)
	@$$(FORMAL_VERILATOR) -Mdir $$(FORMAL_BUILD)/sim_$(1) --top-module $(formal_sim_unit_$(1))_formal_tb \
	  $(formal_sim_flags_$(1)) $(formal_sim_rtl_$(1)) formal/$(formal_sim_unit_$(1))_formal.sv \
	  formal/$(formal_sim_unit_$(1))_formal_tb.sv > $$(FORMAL_BUILD)/sim_$(1).log 2>&1 \
	  || { tail -n 40 $$(FORMAL_BUILD)/sim_$(1).log; exit 1; }
	@$$(FORMAL_BUILD)/sim_$(1)/V$(formal_sim_unit_$(1))_formal_tb $$(FORMAL_RUN_FLAGS) \
	  > $$(FORMAL_BUILD)/sim_$(1).run.log 2>&1 || { tail -n 40 $$(FORMAL_BUILD)/sim_$(1).run.log; exit 1; }
	@grep -e '_formal_tb:' -e '^  ' $$(FORMAL_BUILD)/sim_$(1).run.log
endef

$(foreach sim,$(FORMAL_SIMS),$(eval $(call formal_sim_rule,$(sim))))

# TARGET
# Every proof engine and Verilator run is single-threaded, so the pieces run FORMAL_JOBS at a time.
FORMAL_JOBS ?= 4
FORMAL_PIECES := $(addprefix formal-proof-,$(subst /,-,$(FORMAL_PROOFS))) \
	$(addprefix formal-sim-,$(FORMAL_SIMS))

.PHONY: formal formal-pieces $(FORMAL_PIECES)

formal:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-pieces

formal-pieces: $(FORMAL_PIECES)
