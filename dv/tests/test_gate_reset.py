"""Gate-level check that the control outputs and the control nets between unit netlists are known after reset from X."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tb.env import CLOCK_NS

RESET_CYCLES = 4
CYCLES_AFTER_RESET = 64
CONTROL_OUTPUTS = (
    "o_order_tready",
    "o_report_tready",
    "o_fwd_tvalid",
    "o_rej_tvalid",
    "o_refp_ready",
    "o_csr_awready",
    "o_csr_wready",
    "o_csr_bvalid",
    "o_csr_arready",
    "o_csr_rvalid",
)
DATA_OUTPUTS = ("o_fwd_tdata", "o_rej_tdata", "o_csr_rdata")
IDLE_INPUTS = (
    "i_order_tvalid",
    "i_order_tdata",
    "i_order_tlast",
    "i_report_tvalid",
    "i_report_tdata",
    "i_report_tlast",
    "i_refp_valid",
    "i_refp_instrument",
    "i_refp_price",
    "i_refp_price_valid",
    "i_refp_halt",
    "i_kill",
    "i_csr_awvalid",
    "i_csr_awaddr",
    "i_csr_wvalid",
    "i_csr_wdata",
    "i_csr_wstrb",
    "i_csr_arvalid",
    "i_csr_araddr",
)

# Control nets between the units, by the unit that drives them, with the number of bits taken from the top
# of a record (the valid and framing bits of a beat, the kind of an event) or None for the whole net.
UNIT_CONTROLS = {
    "prg_ingress": (("s0_beat", 3), ("s1_lookup", None), ("s4_first", None), ("event_s4", 2), ("event_s5", 2),
                    ("event_s6", 2), ("event_s7", 2), ("report_malformed", None)),
    "prg_ref": (("ref_init_done", None), ("commit_busy", None), ("active_bank", None)),
    "prg_check": (("s7_pass", None),),
    "prg_oot": (("oot_init_done", None), ("report_committed", None), ("report_unknown", None),
                ("report_overfill", None), ("report_mismatch", None), ("oot_debug_done", None)),
    "prg_ledger": (("ledger_init_done", None), ("saturation_event", None), ("ledger_debug_done", None),
                   ("ledger_restore_ready", None)),
    "prg_rate": (("s7_account_empty", None), ("s7_global_empty", None), ("time_count", None)),
    "prg_egress": (("advance", None), ("out_valid", None)),
    "prg_csr": (("kill_bit", None), ("inst_write", None), ("acct_write", None), ("ref_write", None),
                ("commit", None), ("ledger_debug_read", None), ("ledger_restore", None), ("oot_debug_read", None)),
}


def unit_nets_visible():
    """prg_top is RTL around one netlist per unit, so the nets between the units exist."""
    return os.environ.get("PRG_GATE_UNITS", "") not in ("", "0")


def unknown_controls(dut):
    unknown = [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]
    if unit_nets_visible():
        for unit, nets in UNIT_CONTROLS.items():
            for name, top_bits in nets:
                if set(str(getattr(dut, name).value)[:top_bits]) - set("01"):
                    unknown.append(f"{unit}.{name}")
    return unknown


@cocotb.test()
async def control_outputs_known_after_reset(dut):
    # Every flop and macro output starts at X, and only the reset may make them known.
    dut.i_rst_n.value = 0
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.i_fwd_tready.value = 1
    dut.i_rej_tready.value = 1
    dut.i_csr_bready.value = 1
    dut.i_csr_rready.value = 1
    Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)

    # The check means nothing if the simulator cleared the flops, so some output must start at X.
    await FallingEdge(dut.i_clk)
    at_start = [name for name in CONTROL_OUTPUTS + DATA_OUTPUTS if not getattr(dut, name).value.is_resolvable]
    dut._log.info("outputs at X before the first edge: %s", ", ".join(at_start) or "none")
    assert at_start, "every output was known before the first clock edge, so the run did not start from X"

    await ClockCycles(dut.i_clk, RESET_CYCLES)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)

    failures = []
    for cycle in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.i_clk)
        unknown = unknown_controls(dut)
        if unknown:
            failures.append((cycle, unknown))
        await RisingEdge(dut.i_clk)
    for cycle, unknown in failures[:8]:
        dut._log.error("cycle %d after reset: unknown %s", cycle, ", ".join(unknown))
    assert not failures, f"controls unknown in {len(failures)} of {CYCLES_AFTER_RESET} cycles after reset"
