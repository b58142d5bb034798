"""gmd_recip at the core's widths against the reference model and the exact reciprocal."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import recip as model  # noqa: E402

IN_W = 31
OUT_W = 26


@cocotb.test(**WATCHDOG)
async def every_cycle(dut):
    """A new input every cycle: range ends, seed-interval edges and random mantissas."""
    rnd = random.Random(31)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    low = 1 << (IN_W - 1)
    inputs = [low, low + 1, (1 << IN_W) - 1, (1 << IN_W) - 2]
    for i in range(64):
        edge = low + (i << (IN_W - 7))
        inputs += [edge, edge - 1 if i else edge, edge + 1]
    inputs += [rnd.randrange(low, 1 << IN_W) for _ in range(3000)]
    pending = deque()
    checked = 0
    for cycle in range(len(inputs) + model.LATENCY + 2):
        await FallingEdge(dut.clk)
        if cycle < len(inputs):
            dut.in_x.value = inputs[cycle]
            pending.append((cycle, inputs[cycle]))
        await RisingEdge(dut.clk)
        await ReadOnly()
        if pending and cycle - pending[0][0] == model.LATENCY - 1:
            _, x = pending.popleft()
            y = int(dut.out_y.value)
            assert y == model.recip(x, IN_W, OUT_W), f"x={x:#x}: y={y:#x}"
            if x == low:
                assert y == (1 << OUT_W) - 1
            else:
                assert abs(y - 2 ** (IN_W + OUT_W - 1) / x) < 2, f"x={x:#x}: y={y:#x} off by 2 LSB or more"
            checked += 1
    assert checked == len(inputs)


def test_recip():
    run("recip", "gmd_recip", ["rtl/units/inverter/gmd_ldl_mul.sv", "rtl/units/inverter/gmd_ldl_delay.sv",
                               "rtl/units/inverter/gmd_recip_iter.sv", "rtl/units/inverter/gmd_recip.sv"],
        "test_recip", Path(__file__).parent, parameters={"IN_W": IN_W, "OUT_W": OUT_W})
