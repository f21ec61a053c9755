import os

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from dv.model.config import config_of


class CheckError(AssertionError):
    pass


def read(handle):
    bits = handle._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        raise CheckError(f"{handle._path} is {bits}") from None


def parameter(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get(f"ERY_{name}", default))


def configuration(dut):
    return config_of(parameter(dut, "SIZE", 1))


async def start_clock(dut, period_ns=2):
    Clock(dut.clk, period_ns, unit="ns").start(start_high=False)
    await FallingEdge(dut.clk)


async def reset(dut, cycles=5):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
