"""RAM wrappers with the behavioural macro models against a plain array."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.runner import lib_files, run
from common.watchdog import WATCHDOG

# (width, depth): the shapes of the design, and shapes that tile several rows and columns of
# macros with a partial last column and a partial last row
# (width, depth, control copies), copies as the design uses them and more copies than columns
ONE_PORT_SHAPES = [(1280, 2048, 8), (1024, 512, 8), (300, 600, 1), (300, 600, 2), (64, 32, 1)]
TWO_PORT_SHAPES = [(1264, 8, 4), (776, 16, 4), (488, 16, 4), (395, 64, 1), (100, 200, 1),
                   (100, 200, 3), (40, 16, 2)]
CYCLES = 3000


class Reference:
    """Plain array, and the word that the wrapper must show after the last read."""

    def __init__(self):
        self.words = {}
        self.shown = None

    def check(self, dut, cycle):
        if self.shown is None:
            return 0
        seen = int(dut.rdata.value)
        assert seen == self.shown, f"cycle {cycle}: rdata {seen:#x}, expected {self.shown:#x}"
        return 1


def shape():
    return int(cocotb.plusargs["width"]), int(cocotb.plusargs["depth"])


def copies(value, width):
    """The same control on every copy of a replicated port."""
    count = int(cocotb.plusargs["copies"])
    return sum(int(value) << (width * k) for k in range(count))


def pick_address(rng, depth, hot):
    return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)


def busy(rng, cycle):
    """Back-to-back bursts alternate with sparse stretches."""
    return rng.random() < (0.95 if (cycle // 64) % 2 == 0 else 0.4)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await FallingEdge(dut.clk)


@cocotb.test(**WATCHDOG)
async def one_port_random(dut):
    """Reads after a write, after an idle cycle and back to back, on a small hot set and anywhere."""
    width, depth = shape()
    address_width = max(1, (depth - 1).bit_length())
    rng = random.Random(width * 7919 + depth)
    hot = [rng.randrange(depth) for _ in range(4)]
    ref = Reference()
    dut.en.value = 0
    dut.we.value = 0
    await start(dut)
    checked = 0
    for cycle in range(CYCLES):
        enable = busy(rng, cycle)
        addr = pick_address(rng, depth, hot)
        write = addr not in ref.words or rng.random() < 0.45
        data = rng.getrandbits(width)
        dut.en.value = copies(enable, 1)
        dut.we.value = copies(write, 1)
        dut.addr.value = copies(addr, address_width)
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        if enable and write:
            ref.words[addr] = data
        elif enable:
            ref.shown = ref.words[addr]
        await ReadOnly()
        checked += ref.check(dut, cycle)
        await FallingEdge(dut.clk)
    assert checked > CYCLES // 2


@cocotb.test(**WATCHDOG)
async def two_port_random(dut):
    """Reads of the word being written return the old word; idle reads keep the last word."""
    width, depth = shape()
    address_width = max(1, (depth - 1).bit_length())
    rng = random.Random(width * 104729 + depth)
    hot = [rng.randrange(depth) for _ in range(3)]
    ref = Reference()
    dut.we.value = 0
    dut.re.value = 0
    await start(dut)
    checked = 0
    collisions = 0
    for cycle in range(CYCLES):
        write = busy(rng, cycle) and rng.random() < 0.7
        waddr = pick_address(rng, depth, hot)
        known = list(ref.words)
        read = bool(known) and busy(rng, cycle + 17) and rng.random() < 0.7
        if read and rng.random() < 0.3 and waddr in ref.words:
            raddr = waddr
        elif read:
            raddr = rng.choice(hot) if rng.random() < 0.5 and set(hot) & set(known) else rng.choice(known)
            if raddr not in ref.words:
                raddr = rng.choice(known)
        else:
            raddr = rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.we.value = int(write)
        dut.waddr.value = waddr
        dut.wdata.value = data
        dut.re.value = copies(read, 1)
        dut.raddr.value = copies(raddr, address_width)
        await RisingEdge(dut.clk)
        if read:
            ref.shown = ref.words[raddr]
            collisions += int(write and waddr == raddr)
        if write:
            ref.words[waddr] = data
        await ReadOnly()
        checked += ref.check(dut, cycle)
        await FallingEdge(dut.clk)
    assert checked > CYCLES // 2
    assert collisions > 20


@pytest.mark.parametrize("width,depth,count", ONE_PORT_SHAPES)
def test_ram_1p(width, depth, count):
    run(f"ram_1p_{width}x{depth}x{count}", "gmd_ram_1p", lib_files(), "test_ram",
        Path(__file__).parent, parameters={"WIDTH": width, "DEPTH": depth, "ADDR_COPIES": count},
        testcase="one_port_random",
        plusargs=[f"+width={width}", f"+depth={depth}", f"+copies={count}"])


@pytest.mark.parametrize("width,depth,count", TWO_PORT_SHAPES)
def test_ram_1r1w(width, depth, count):
    run(f"ram_1r1w_{width}x{depth}x{count}", "gmd_ram_1r1w", lib_files(), "test_ram",
        Path(__file__).parent, parameters={"WIDTH": width, "DEPTH": depth, "RADDR_COPIES": count},
        testcase="two_port_random",
        plusargs=[f"+width={width}", f"+depth={depth}", f"+copies={count}"])
