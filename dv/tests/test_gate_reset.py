"""Gate-level check that every control output is known once reset has been applied from X."""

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


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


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
        unknown = unknown_outputs(dut)
        if unknown:
            failures.append((cycle, unknown))
        await RisingEdge(dut.i_clk)
    for cycle, unknown in failures[:8]:
        dut._log.error("cycle %d after reset: unknown %s", cycle, ", ".join(unknown))
    assert not failures, f"control outputs unknown in {len(failures)} of {CYCLES_AFTER_RESET} cycles after reset"
