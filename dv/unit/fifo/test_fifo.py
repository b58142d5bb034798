"""Random push/pop traffic on gmd_fifo against a Python deque."""

import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import run

DEPTH = 8


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.push.value = 0
    dut.pop.value = 0
    dut.push_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    expected = deque()
    popped = 0
    for _ in range(2000):
        await ReadOnly()
        empty = int(dut.empty.value)
        full = int(dut.full.value)
        assert empty == (len(expected) == 0)
        assert full == (len(expected) == DEPTH)
        assert int(dut.level.value) == len(expected)
        head = int(dut.head.value) if not empty else None
        await RisingEdge(dut.clk)
        do_pop = (not empty) and rng.random() < 0.5
        do_push = (not full or do_pop) and rng.random() < 0.55
        if do_pop:
            assert head == expected.popleft()
            popped += 1
        value = rng.getrandbits(32)
        if do_push:
            expected.append(value)
        dut.pop.value = int(do_pop)
        dut.push.value = int(do_push)
        dut.push_data.value = value
        await ReadOnly()
        await RisingEdge(dut.clk)
        dut.pop.value = 0
        dut.push.value = 0
    assert popped > 500


def test_fifo():
    run("fifo", "gmd_fifo", ["rtl/lib/gmd_fifo.sv", "dv/checkers/gmd_fifo_chk.sv"],
        "test_fifo", Path(__file__).parent, parameters={"WIDTH": 32, "DEPTH": DEPTH})
