"""gmd_state_mem against a Python bank model under random fill, drain and squash traffic."""

import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import rtl_files, run

MAX_SC = 16
RD_LAT = 3
FREE, FILLING, READY, DRAINING = range(4)


class BankModel:
    """Job control, inverter and sequencer stand-ins that keep the ownership rules."""

    def __init__(self, dut, rng, word_w):
        self.dut = dut
        self.rng = rng
        self.word_w = word_w
        self.state = [FREE, FREE]
        self.squash = [0, 0]
        self.mem = [dict(), dict()]
        self.fill = None  # [bank, num_sc, next index, aborted]
        self.drain = None  # [bank, num_sc, reads left]
        self.releasing = None  # bank freed at the next step
        self.reads = deque()
        self.retires = deque()
        self.ready_order = deque()
        self.checked_reads = 0
        self.retired = 0
        self.dropped = 0

    def reset_state(self):
        self.state = [FREE, FREE]
        self.squash = [0, 0]
        self.fill = None
        self.drain = None
        self.releasing = None
        self.reads.clear()
        self.retires.clear()
        self.ready_order.clear()

    def idle_inputs(self):
        self.dut.wr_valid.value = 0
        self.dut.rd_req.value = 0

    def step(self, cycle):
        """Check the outputs of the last edge and drive the inputs for the next one."""
        dut = self.dut

        # responses and retire events
        for entry in list(self.reads):
            entry[0] -= 1
        if int(dut.rd_rsp_valid.value):
            assert self.reads and self.reads[0][0] == 0, f"cycle {cycle}: unexpected response"
            _, bank, addr, expected = self.reads.popleft()
            assert int(dut.rd_rsp_data.value) == expected, f"cycle {cycle}: bank {bank} word {addr}"
            self.checked_reads += 1
        else:
            assert not self.reads or self.reads[0][0] > 0, f"cycle {cycle}: response missing"
        if int(dut.retire.value):
            assert self.retires, f"cycle {cycle}: unexpected retire"
            bank, last, ill, dropped = self.retires.popleft()
            assert int(dut.retire_bank.value) == bank
            assert int(dut.retire_last.value) == last
            assert int(dut.retire_ill.value) == ill
            assert int(dut.retire_dropped.value) == dropped
            self.retired += 1
            if last:
                if dropped:
                    self.state[bank] = FREE
                    self.squash[bank] = 0
                else:
                    self.state[bank] = READY
                    self.ready_order.append(bank)
        else:
            assert not self.retires, f"cycle {cycle}: retire missing"

        self.idle_inputs()

        # job control frees a drained bank in the cycle after its last read
        if self.releasing is not None:
            self.state[self.releasing] = FREE
            self.releasing = None

        # start a fill or a drain
        if self.fill is None:
            free = [b for b in (0, 1) if self.state[b] == FREE]
            if free and self.rng.random() < 0.3:
                bank = free[0]
                self.state[bank] = FILLING
                self.fill = [bank, self.rng.randint(1, MAX_SC), 0, False]
        if self.drain is None and self.ready_order and self.rng.random() < 0.3:
            bank = self.ready_order.popleft()
            self.state[bank] = DRAINING
            self.drain = [bank, self.rng.randint(1, 3 * MAX_SC)]

        # squash a fill now and then
        if self.fill is not None and not self.fill[3] and self.rng.random() < 0.02:
            self.fill[3] = True
            self.squash[self.fill[0]] = 1

        # one write, two per subcarrier
        if self.fill is not None and self.rng.random() < 0.7:
            bank, num_sc, index, _ = self.fill
            sc, word = divmod(index, 2)
            data = self.rng.getrandbits(self.word_w)
            last = int(sc == num_sc - 1)
            ill = self.rng.getrandbits(1)
            dut.wr_valid.value = 1
            dut.wr_bank.value = bank
            dut.wr_sc.value = sc
            dut.wr_word.value = word
            dut.wr_data.value = data
            dut.wr_last_sc.value = last
            dut.wr_ill.value = ill
            if not self.squash[bank]:
                self.mem[bank][2 * sc + word] = data
            else:
                self.dropped += 1
            if word:
                self.retires.append((bank, last, ill, self.squash[bank]))
            self.fill[2] += 1
            if self.fill[2] == 2 * num_sc:
                self.fill = None

        # one read of the draining bank
        if self.drain is not None and self.rng.random() < 0.8:
            bank = self.drain[0]
            addr = self.rng.choice(sorted(self.mem[bank].keys())) if self.mem[bank] else None
            if addr is not None:
                dut.rd_req.value = 1
                dut.rd_bank.value = bank
                dut.rd_sc.value = addr // 2
                dut.rd_word.value = addr % 2
                self.reads.append([RD_LAT, bank, addr, self.mem[bank][addr]])
            self.drain[1] -= 1
            if self.drain[1] == 0:
                self.releasing = bank
                self.drain = None

        dut.bank_state.value = self.state[0] | (self.state[1] << 2)
        dut.bank_squash.value = self.squash[0] | (self.squash[1] << 1)


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def word_width(dut):
    return len(dut.wr_data)


@cocotb.test(**WATCHDOG)
async def random_fill_drain(dut):
    """Random fills, drains and squashes, with a reset in mid-traffic."""
    rng = random.Random(5)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    model = BankModel(dut, rng, word_width(dut))
    model.idle_inputs()
    dut.bank_state.value = 0
    dut.bank_squash.value = 0
    await reset(dut)
    for cycle in range(6000):
        if cycle == 3000:
            model.idle_inputs()
            await reset(dut, 4)
            model.reset_state()
            dut.bank_state.value = 0
            dut.bank_squash.value = 0
        model.step(cycle)
        await FallingEdge(dut.clk)
    assert model.checked_reads > 1500, model.checked_reads
    assert model.retired > 400, model.retired
    assert model.dropped > 10, model.dropped


@cocotb.test(**WATCHDOG)
async def first_cycle_after_reset(dut):
    """A write in the first cycle after reset is retired and can be read back."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.wr_valid.value = 1
    dut.wr_bank.value = 1
    dut.wr_sc.value = 3
    dut.wr_word.value = 1
    dut.wr_data.value = 0x5A5A
    dut.wr_last_sc.value = 1
    dut.wr_ill.value = 1
    dut.rd_req.value = 0
    dut.bank_state.value = FILLING << 2
    dut.bank_squash.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.retire.value) == 0
        assert int(dut.rd_rsp_valid.value) == 0
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.wr_valid.value = 0
    assert int(dut.retire.value) == 1
    assert int(dut.retire_bank.value) == 1
    assert int(dut.retire_last.value) == 1
    assert int(dut.retire_ill.value) == 1
    assert int(dut.retire_dropped.value) == 0
    dut.bank_state.value = DRAINING << 2
    dut.rd_req.value = 1
    dut.rd_bank.value = 1
    dut.rd_sc.value = 3
    dut.rd_word.value = 1
    await FallingEdge(dut.clk)
    dut.rd_req.value = 0
    for _ in range(RD_LAT - 1):
        assert int(dut.rd_rsp_valid.value) == 0
        await FallingEdge(dut.clk)
    assert int(dut.rd_rsp_valid.value) == 1
    assert int(dut.rd_rsp_data.value) == 0x5A5A


# RAM wrappers and the behavioural models of the macros they tile onto
LIBRARY = [path for path in rtl_files() if path.parent.name in ("lib", "macros")]

SOURCES = LIBRARY + [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_state_wr_if.sv",
    "rtl/if/gmd_bank_if.sv",
    "rtl/if/gmd_state_rd_if.sv",
    "rtl/units/gmd_state_mem.sv",
    "dv/checkers/gmd_state_mem_chk.sv",
    "dv/unit/state_mem/gmd_state_mem_tb.sv",
]


@pytest.mark.parametrize("num_rx", [8, 4])
def test_state_mem(num_rx):
    run(f"state_mem_{num_rx}", "gmd_state_mem_tb", SOURCES, "test_state_mem", Path(__file__).parent,
        parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_rx, "MAX_SUBCARRIERS": MAX_SC})
