import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge

from unit_common import Layout

COUNT_W = 32
RESULT = Layout(
    ("two_port", 1),
    ("depth", COUNT_W),
    ("width", COUNT_W),
    ("done", 1),
    ("compares", COUNT_W),
    ("mismatches", COUNT_W),
    ("collisions", COUNT_W),
    ("write_then_read", COUNT_W),
    ("sweep_words", COUNT_W),
    ("sweep_compares", COUNT_W),
)

RANDOM_CYCLES = 3000
WATCHDOG_CYCLES = 20000

# MACRO MAPPING
# Arrays of more than 4,096 bits go to macros, and the tile follows from the depth, as the
# Memories section of the design notes gives it.
FLOP_MAX_BITS = 4096
TWO_PORT_TILES = [(32, 46, "g_32x46"), (64, 64, "g_64x64"), (128, 64, "g_128x64")]
ONE_PORT_TILES = [(64, 21, "g_64x21"), (256, 32, "g_256x32")]


def macro_mode():
    return os.environ.get("PRG_RAM_MACROS", "0") == "1"


def expected_tiles(two_port, depth, width):
    """Rows, columns and tile block of a wrapper built from macros, or None for a flop array."""
    if not macro_mode() or depth * width <= FLOP_MAX_BITS:
        return None
    tiles = TWO_PORT_TILES if two_port else ONE_PORT_TILES
    tile_depth, tile_width, block = next((tile for tile in tiles if depth <= tile[0]), tiles[-1])
    return -(-depth // tile_depth), -(-width // tile_width), block


def has_child(handle, *names):
    for name in names:
        try:
            handle = getattr(handle, name) if not name.startswith("[") else handle[int(name[1:-1])]
        except (AttributeError, IndexError, KeyError):
            return False
    return True


def structure_errors(ram, tiles):
    """Compares the instances inside one wrapper with the expected flop array or tile grid."""
    if tiles is None:
        if has_child(ram, "g_flops") and not has_child(ram, "g_macros"):
            return []
        return ["expected a flop array"]
    rows, columns, block = tiles
    errors = []
    if not has_child(ram, "g_macros"):
        return ["expected macro tiles, found none"]
    for row, column in ((0, 0), (rows - 1, columns - 1)):
        if not has_child(ram, "g_macros", "g_row", f"[{row}]", "g_column", f"[{column}]", block, "u_macro"):
            errors.append(f"no {block[2:]} tile at row {row}, column {column}")
    if has_child(ram, "g_macros", "g_row", f"[{rows}]"):
        errors.append(f"more than {rows} tile rows")
    if has_child(ram, "g_macros", "g_row", "[0]", "g_column", f"[{columns}]"):
        errors.append(f"more than {columns} tile columns")
    return errors


def result_errors(result, random_traffic):
    errors = []
    if not result["done"]:
        errors.append("did not finish")
    if result["mismatches"]:
        errors.append(f"{result['mismatches']} mismatches")
    if result["compares"] == 0:
        errors.append("compared nothing")
    if result["sweep_compares"] != result["sweep_words"]:
        errors.append(f"sweep compared {result['sweep_compares']} of {result['sweep_words']} written words")
    if random_traffic:
        if result["write_then_read"] == 0:
            errors.append("no read of the word written in the cycle before")
        if result["two_port"] and result["collisions"] == 0:
            errors.append("no read met a write to its own word")
    elif result["sweep_words"] != result["depth"] or result["compares"] != result["depth"]:
        errors.append(f"expected {result['depth']} compares of {result['depth']} words")
    return errors


async def run_bench(dut, random_traffic):
    dut.i_rst_n.value = 0
    dut.i_random.value = int(random_traffic)
    dut.i_random_cycles.value = RANDOM_CYCLES
    Clock(dut.i_clk, 10, unit="ns").start(start_high=False)
    await ClockCycles(dut.i_clk, 4)
    dut.i_rst_n.value = 1

    watchdog = ClockCycles(dut.i_clk, WATCHDOG_CYCLES)
    finished = await First(RisingEdge(dut.o_done), watchdog)
    await ClockCycles(dut.i_clk, 1)

    bits = len(dut.o_results.value)
    assert bits % RESULT.width == 0, f"o_results has {bits} bits, not a whole number of {RESULT.width}-bit records"
    word = dut.o_results.value.to_unsigned()
    rams = bits // RESULT.width
    two_port_rams = sum(RESULT.unpack(word >> (index * RESULT.width))["two_port"] for index in range(rams))
    mode = "macro" if macro_mode() else "flop"
    failures = []
    total = 0
    dut._log.info(f"{mode} build, {'random traffic' if random_traffic else 'write and read every word'}")
    dut._log.info(f"{'wrapper':12} {'depth':>5} {'width':>5} {'array':14} {'compares':>8} {'mismatch':>8} "
                  f"{'collide':>7} {'w->r':>5}")
    for index in range(rams):
        result = RESULT.unpack(word >> (index * RESULT.width))
        if result["two_port"]:
            name = "prg_ram_1r1w"
            ram = dut.g_two_port[index].u_check.g_two_port.u_ram
        else:
            name = "prg_ram_1rw"
            ram = dut.g_one_port[index].u_check.g_one_port.u_ram
        tiles = expected_tiles(result["two_port"], result["depth"], result["width"])
        array = "flops" if tiles is None else f"{tiles[0]}x{tiles[1]} {tiles[2][2:]}"
        errors = result_errors(result, random_traffic) + structure_errors(ram, tiles)
        total += result["compares"]
        dut._log.info(f"{name:12} {result['depth']:5} {result['width']:5} {array:14} {result['compares']:8} "
                      f"{result['mismatches']:8} {result['collisions']:7} {result['write_then_read']:5}")
        failures += [f"{name} DEPTH {result['depth']} WIDTH {result['width']}: {error}" for error in errors]
    dut._log.info(f"{total} compares on {rams} wrappers ({two_port_rams} two-port)")

    if finished is watchdog:
        failures.append(f"watchdog: not every checker finished within {WATCHDOG_CYCLES} cycles")
    if total == 0:
        failures.append("no read was compared")
    for failure in failures:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} failures"


# TESTS
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def full_sweep(dut):
    """Every word written in address order, then every word read back."""
    await run_bench(dut, random_traffic=False)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_mixed(dut):
    """Random reads and writes, half of them on a few hot words, then a read of every written word."""
    await run_bench(dut, random_traffic=True)
