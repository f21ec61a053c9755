import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from dv.unit.common import CheckError, read, start_clock

MODELS = Path(__file__).resolve().parent.parent / "sim_models"
FLOP_MAX_BITS = 4096

SINGLE_PORT = [(56, 64), (56, 128), (56, 512), (56, 1024), (403, 1280), (403, 32), (403, 100), (64, 65536),
               (39, 2000), (128, 256)]
TWO_PORT = [(512, 128), (450, 32), (46, 32), (64, 200)]


def macros(prefixes):
    """(name, depth, width) of every macro with a simulation model, from its name (depth x width)."""
    found = []
    for path in sorted(MODELS.glob("*.sv")):
        name = path.stem
        if not name.startswith(prefixes):
            continue
        depth, width = name.rsplit("_", 1)[1].split("x")
        found.append((name, int(depth), int(width)))
    return found


def tiling(width, depth, macro):
    _, macro_depth, macro_width = macro
    cols = -(-width // macro_width)
    rows = -(-depth // macro_depth)
    allocated = cols * rows * macro_width * macro_depth
    return cols, rows, allocated - width * depth, allocated


def single_port_choice(width, depth):
    """Fewest tiles among the macros that waste at most a quarter of what they allocate, then fewest
    wasted bits; where none is that close, fewest wasted bits, then fewest tiles."""
    def key(macro):
        cols, rows, waste, allocated = tiling(width, depth, macro)
        close = 4 * waste <= allocated
        return (0, cols * rows, waste) if close else (1, waste, cols * rows)
    return min(macros(("fakeram7_", "fakeram_")), key=key)


def two_port_choice(width, depth):
    """Fewest wasted bits, then fewest tiles."""
    def key(macro):
        cols, rows, waste, _ = tiling(width, depth, macro)
        return (waste, cols * rows)
    return min(macros(("fakeregfile_",)), key=key)


def instances(block, macro, width, depth):
    """Handles of every tile of the chosen macro in a wrapper's generate scopes."""
    cols, rows, _, _ = tiling(width, depth, macro)
    found = []
    for row in range(rows):
        for col in range(cols):
            try:
                scope = getattr(block.g_macros.g_row[row].g_col[col], f"g_{macro[0]}")
                found.append(scope.u_macro)
            except (AttributeError, IndexError, KeyError) as error:
                raise CheckError(f"{block._path}: no {macro[0]} tile at row {row} column {col} ({error})") from None
    return found


@cocotb.test()
async def macro_choice_and_tiling(dut):
    """Each wrapper above the flop limit is tiled from the macro that the selection rule picks."""
    for index, (width, depth) in enumerate(SINGLE_PORT):
        if width * depth <= FLOP_MAX_BITS:
            continue
        block = dut.g_sp[index].u_ram
        macro = single_port_choice(width, depth)
        tiles = instances(block, macro, width, depth)
        dut._log.info("single port %d x %d: %d tiles of %s", depth, width, len(tiles), macro[0])
    for index, (width, depth) in enumerate(TWO_PORT):
        if width * depth <= FLOP_MAX_BITS:
            continue
        block = dut.g_2p[index].u_ram
        macro = two_port_choice(width, depth)
        tiles = instances(block, macro, width, depth)
        dut._log.info("two port %d x %d: %d tiles of %s", depth, width, len(tiles), macro[0])


@cocotb.test()
async def words_read_back(dut):
    """Random words written at random rows, the first and last rows included, read back from every shape."""
    rng = random.Random(7)
    await start_clock(dut)
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await FallingEdge(dut.clk)

    shapes = [("g_sp", index, width, depth) for index, (width, depth) in enumerate(SINGLE_PORT)]
    shapes += [("g_2p", index, width, depth) for index, (width, depth) in enumerate(TWO_PORT)]
    smallest = min(depth for _, _, _, depth in shapes)
    rows = sorted({0, smallest - 1} | {rng.randrange(smallest) for _ in range(6)})
    written = {}
    for row in rows:
        word = rng.getrandbits(512)
        written[row] = word
        dut.en.value = 1
        dut.we.value = 1
        dut.addr.value = row
        dut.wdata.value = word
        await FallingEdge(dut.clk)

    for row in rows:
        dut.en.value = 1
        dut.we.value = 0
        dut.addr.value = row
        await FallingEdge(dut.clk)
        dut.en.value = 0
        for group, index, width, depth in shapes:
            got = read(getattr(dut, group)[index].rdata)
            expected = written[row] & ((1 << width) - 1)
            if got != expected:
                raise CheckError(f"{group}[{index}] ({depth} x {width}) row {row}: read {got:#x}, wrote {expected:#x}")
