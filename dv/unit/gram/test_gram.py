import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import gram as model  # noqa: E402
from gmd_model.formats import CPLX_W, IQ_W, P_W  # noqa: E402

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_row_if.sv",
    "rtl/if/gmd_gram_if.sv",
    "rtl/units/gmd_gram_array.sv",
    "dv/checkers/gmd_gram_array_chk.sv",
    "dv/unit/gram/gmd_gram_array_tb.sv",
]

# pre_tag_t fields, most significant first
TAG_FIELDS = [("bank", 1), ("sc", 10), ("last", 1), ("e", 4), ("lambda", 38), ("num_streams", 4),
              ("ill_shift", 4), ("drsd", 1), ("pair", 1)]


def pack_tag(tag):
    word = 0
    for name, width in TAG_FIELDS:
        word = (word << width) | (tag[name] & ((1 << width) - 1))
    return word


def build_size():
    return int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"])


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# STIMULUS
def random_rows(rng, num_rx, num_streams):
    """h_norm of one subcarrier as (NUM_RX, NUM_STREAMS, 2) Q1.15."""
    kind = rng.choice(["full", "small", "extreme", "sparse"])
    if kind == "extreme":
        values = [[[rng.choice([-32768, 32767, -32768]) for _ in range(2)] for _ in range(num_streams)]
                  for _ in range(num_rx)]
    else:
        top = 1 << 15 if kind in ("full", "sparse") else 1 << rng.randint(4, 12)
        values = [[[rng.randint(-top, top - 1) for _ in range(2)] for _ in range(num_streams)]
                  for _ in range(num_rx)]
        if kind == "sparse":
            for k in range(num_rx):
                for s in range(num_streams):
                    if rng.random() < 0.6:
                        values[k][s] = [0, 0]
    return np.array(values, dtype=np.int64)


def random_tag(rng, num_streams):
    lam = rng.choice([0, 1, rng.randint(0, 1 << 32), (1 << 36) - 1, rng.randint(0, (1 << 36) - 1)])
    return {"bank": rng.randint(0, 1), "sc": rng.randint(0, 1023), "last": rng.randint(0, 1),
            "e": rng.randint(0, 15), "lambda": lam, "num_streams": rng.randint(1, num_streams),
            "ill_shift": rng.randint(0, 15), "drsd": rng.randint(0, 1), "pair": rng.randint(0, 1)}


def pack_row(row):
    word = 0
    for s, (re, im) in enumerate(row):
        word |= (to_unsigned(int(im), IQ_W) << IQ_W | to_unsigned(int(re), IQ_W)) << (CPLX_W * s)
    return word


def expected_upper(h, tag):
    p = model.upper_triangle(model.gram(h, tag["lambda"], tag["num_streams"]))
    word = 0
    for n, (re, im) in enumerate(p):
        word |= (to_unsigned(int(im), P_W) << P_W | to_unsigned(int(re), P_W)) << (2 * P_W * n)
    return word


# BENCH
class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.num_rx, self.num_streams = build_size()
        self.cycle = 0
        self.expected = {}  # cycle of gram.valid -> (upper word, tag word)
        self.checked = 0

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.idle()
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle(self):
        self.dut.row_valid.value = 0
        self.dut.row_index.value = 0
        self.dut.row_last.value = 0
        self.dut.row_h_norm.value = self.rng.getrandbits(self.num_streams * CPLX_W)
        self.dut.row_h_fold.value = self.rng.getrandbits(self.num_streams * CPLX_W)
        self.dut.row_noise_var.value = self.rng.getrandbits(32)
        self.dut.row_tag.value = self.rng.getrandbits(61)

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        valid = int(self.dut.gram_valid.value)
        if self.cycle in self.expected:
            assert valid, f"cycle {self.cycle}: gram.valid missing"
            upper, tag = self.expected.pop(self.cycle)
            got = int(self.dut.gram_p_upper.value)
            if got != upper:
                entries = self.num_streams * (self.num_streams + 1) // 2
                for n in range(entries):
                    g = (got >> (2 * P_W * n)) & ((1 << (2 * P_W)) - 1)
                    e = (upper >> (2 * P_W * n)) & ((1 << (2 * P_W)) - 1)
                    assert g == e, (f"cycle {self.cycle} entry {n}: re {to_signed(g, P_W)} "
                                    f"im {to_signed(g >> P_W, P_W)}, expected re {to_signed(e, P_W)} "
                                    f"im {to_signed(e >> P_W, P_W)}")
            assert int(self.dut.gram_tag.value) == tag
            self.checked += 1
        else:
            assert not valid, f"cycle {self.cycle}: unexpected gram.valid"

    async def subcarrier(self, h, tag):
        word = pack_tag(tag)
        for k in range(self.num_rx):
            self.dut.row_valid.value = 1
            self.dut.row_index.value = k
            self.dut.row_last.value = int(k == self.num_rx - 1)
            self.dut.row_h_norm.value = pack_row(h[k])
            self.dut.row_h_fold.value = self.rng.getrandbits(self.num_streams * CPLX_W)
            self.dut.row_noise_var.value = self.rng.getrandbits(32)
            self.dut.row_tag.value = word
            if k == self.num_rx - 1:
                self.expected[self.cycle + model.LATENCY] = (expected_upper(h, tag), word)
            await self.step()
        self.idle()

    async def drain(self):
        for _ in range(model.LATENCY + 2):
            await self.step()
        assert not self.expected


@cocotb.test(**WATCHDOG)
async def random_subcarriers(dut):
    """Back-to-back and spaced subcarriers with every kind of row, bit for bit."""
    rng = random.Random(21)
    bench = Bench(dut, rng)
    await bench.reset()
    count = 120
    for _ in range(count):
        h = random_rows(rng, bench.num_rx, bench.num_streams)
        await bench.subcarrier(h, random_tag(rng, bench.num_streams))
        if rng.random() < 0.4:
            for _ in range(rng.randint(1, 9)):
                await bench.step()
    await bench.drain()
    assert bench.checked == count


@cocotb.test(**WATCHDOG)
async def full_scale_corners(dut):
    """Every gain at -1.0 and lambda at its cap give the largest diagonal, and one stream pads the rest."""
    rng = random.Random(22)
    bench = Bench(dut, rng)
    await bench.reset()
    size = (bench.num_rx, bench.num_streams, 2)
    cases = [
        (np.full(size, -32768, dtype=np.int64), bench.num_streams, (1 << 36) - 1),
        (np.full(size, 32767, dtype=np.int64), bench.num_streams, 0),
        (np.full(size, -32768, dtype=np.int64), 1, 12345),
        (np.zeros(size, dtype=np.int64), bench.num_streams, 1 << 30),
    ]
    for h, streams, lam in cases:
        tag = random_tag(rng, bench.num_streams)
        tag["num_streams"] = streams
        tag["lambda"] = lam
        await bench.subcarrier(h, tag)
    await bench.drain()
    assert bench.checked == len(cases)


@cocotb.test(**WATCHDOG)
async def reset_mid_subcarrier(dut):
    """A reset between rows drops the partial subcarrier, and the next one is exact."""
    rng = random.Random(23)
    bench = Bench(dut, rng)
    await bench.reset()
    h = random_rows(rng, bench.num_rx, bench.num_streams)
    word = pack_tag(random_tag(rng, bench.num_streams))
    for k in range(bench.num_rx // 2 + 1):
        dut.row_valid.value = 1
        dut.row_index.value = k
        dut.row_last.value = int(k == bench.num_rx - 1)
        dut.row_h_norm.value = pack_row(h[k])
        dut.row_tag.value = word
        await bench.step()
    bench.idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await bench.step()
    dut.rst_n.value = 1
    for _ in range(3):
        h = random_rows(rng, bench.num_rx, bench.num_streams)
        await bench.subcarrier(h, random_tag(rng, bench.num_streams))
    await bench.drain()
    assert bench.checked == 3


@pytest.mark.parametrize("num_rx, num_streams", [(8, 8), (4, 4), (2, 2)])
def test_gram(num_rx, num_streams):
    run(f"gram_{num_rx}x{num_streams}", "gmd_gram_array_tb", SOURCES, "test_gram",
        Path(__file__).parent, parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams},
        plusargs=(f"+num_rx={num_rx}", f"+num_streams={num_streams}"))
