import random
import sys
from collections import Counter, deque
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

from gmd_model import constellation, soft_sym as model  # noqa: E402
from gmd_model.formats import (LLR_MAX, LLR_W, MAX_STREAMS, MAX_SYM_BITS, QAM_W,  # noqa: E402
                               pack_lanes, unpack_lanes)

LATENCY = model.LATENCY
XBAR_W = 16
VAR_W = 16
VAR_ONE = 1 << 14
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_soft_if.sv",
    "rtl/units/gmd_soft_sym_tables.sv",
    "rtl/units/gmd_soft_step.sv",
    "rtl/units/gmd_soft_axis.sv",
    "rtl/units/gmd_soft_sym.sv",
    "dv/checkers/gmd_soft_sym_chk.sv",
    "dv/unit/soft_sym/gmd_soft_sym_tb.sv",
]

# VEC_TAG_T, low bits first
TAG_FIELDS = (("rec_llrs", 7), ("llr_scale", 8), ("qam", QAM_W * MAX_STREAMS), ("num_streams", 4),
              ("counter_hyp", 1), ("erasure", 1), ("last", 1), ("first", 1), ("sc", 10), ("sym", 12), ("pkt_id", 8))

CODES = (1, 2, 3, 4, 5)
INVALID_CODES = (0, 6, 7)


def pack_tag(**fields):
    word = 0
    low = 0
    for name, width in TAG_FIELDS:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << low
        low += width
    return word


def pack_prior(slots):
    """prior_rec_t of a (S, 10) slot array, streams past S zero."""
    lanes = [0] * (MAX_STREAMS * MAX_SYM_BITS)
    for s, row in enumerate(slots):
        for j, value in enumerate(row):
            lanes[s * MAX_SYM_BITS + j] = int(value) & ((1 << LLR_W) - 1)
    return pack_lanes(lanes, LLR_W)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# STIMULUS
def label_bits(rng, code):
    """Sign pattern of a random level's Gray label on one axis, MSB first, +1 for bit 0."""
    level = rng.randrange(1 << code)
    label = level ^ (level >> 1)
    return [1 if (label >> (code - 1 - p)) & 1 == 0 else -1 for p in range(code)]


def prior_value(rng, style):
    if style == "zero":
        return 0
    if style == "small":
        return rng.randint(-4, 4)
    if style == "saturated":
        return rng.choice([LLR_MAX, -LLR_MAX, -LLR_MAX - 1])
    if style == "large":
        return rng.choice([-1, 1]) * rng.randint(60, LLR_MAX)
    return rng.randint(-LLR_MAX - 1, LLR_MAX)


def stream_priors(rng, code, style, garbage):
    """Ten lanes of one stream: 2c priors in record order and the unused lanes after them."""
    row = [0] * MAX_SYM_BITS
    bits = 2 * code if code in CODES else 0
    if style in ("agree", "disagree") and bits:
        for axis in range(2):
            signs = label_bits(rng, code)
            for p in range(code):
                magnitude = rng.randint(40, LLR_MAX)
                if style == "disagree" and rng.random() < 0.5:
                    magnitude = rng.randint(0, 12)
                    signs[p] = -signs[p]
                row[axis * code + p] = signs[p] * magnitude
    else:
        for j in range(bits):
            row[j] = prior_value(rng, style if style != "mixed" else
                                 rng.choice(["zero", "small", "saturated", "large", "uniform"]))
    if garbage:
        for j in range(bits, MAX_SYM_BITS):
            row[j] = rng.randint(-LLR_MAX - 1, LLR_MAX)
    return row


class Vector:
    def __init__(self, rng, num_streams, codes=None, count=None, scale=None, style=None,
                 garbage=None):
        self.count = count if count is not None else rng.randint(1, num_streams)
        self.codes = codes or [rng.choice(CODES + CODES + INVALID_CODES) for _ in range(num_streams)]
        self.scale = scale if scale is not None else rng.choice([16, 16, 1, 255, rng.randint(1, 255)])
        style = style or rng.choice(["uniform", "mixed", "agree", "disagree", "saturated", "small"])
        garbage = garbage if garbage is not None else rng.random() < 0.5
        self.slots = [stream_priors(rng, code, style, garbage) for code in self.codes]
        qam_word = sum((code & 7) << (QAM_W * k) for k, code in enumerate(self.codes))
        self.tag = pack_tag(pkt_id=rng.getrandbits(8), sym=rng.getrandbits(12),
                            sc=rng.getrandbits(10), first=rng.getrandbits(1),
                            last=rng.getrandbits(1), num_streams=self.count, qam=qam_word,
                            llr_scale=self.scale, rec_llrs=rng.getrandbits(7))

    def expected(self):
        xbar, variance = model.soft_symbols(np.array(self.slots, dtype=np.int64), self.codes,
                                            self.count, self.scale)
        return [(int(xbar[s, 0]), int(xbar[s, 1]), int(variance[s])) for s in range(len(self.codes))]


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_streams = int(cocotb.plusargs["num_streams"])
        self.lanes = self.num_streams // 2
        self.rng = random.Random(5)
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.seen = Counter()
        self.captured = []  # (vector, values) of every checked output

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.step()

    def idle(self):
        """No vector, with random values on every other input."""
        self.dut.det_valid.value = 0
        self.dut.det_half.value = self.rng.getrandbits(1)
        self.dut.det_tag.value = self.rng.getrandbits(77)
        self.dut.det_prior.value = self.rng.getrandbits(MAX_STREAMS * MAX_SYM_BITS * LLR_W)

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.soft_valid.value)
        due = bool(self.expected) and self.expected[0]["cycle"] == self.cycle
        assert valid == due, f"cycle {self.cycle}: soft_valid {valid}, expected {int(due)}"
        if not valid:
            return
        want = self.expected.popleft()
        xbar = unpack_lanes(int(dut.soft_xbar.value), 2 * XBAR_W, self.num_streams, signed=False)
        variance = unpack_lanes(int(dut.soft_variance.value), VAR_W, self.num_streams, signed=False)
        got = [(signed(x & 0xFFFF, XBAR_W), signed(x >> XBAR_W, XBAR_W), v)
               for x, v in zip(xbar, variance)]
        if got != want["values"]:
            bad = [(s, g, e) for s, (g, e) in enumerate(zip(got, want["values"])) if g != e]
            raise AssertionError(f"cycle {self.cycle}: (stream, got, expected) {bad[:4]}, codes "
                                 f"{want['vec'].codes}, count {want['vec'].count}, scale "
                                 f"{want['vec'].scale}, priors {want['vec'].slots}")
        for s, (re, im, v) in enumerate(got):
            used = s < want["vec"].count and want["vec"].codes[s] in CODES
            if not used:
                self.seen["silent"] += 1
            elif v == VAR_ONE and re == 0 and im == 0:
                self.seen["unit"] += 1
            elif v < VAR_ONE // 64:
                self.seen["certain"] += 1
            else:
                self.seen["soft"] += 1
        self.captured.append((want["vec"], got))
        self.checked += 1

    async def vector(self, vec, gap=0):
        values = vec.expected()
        self.expected.append(dict(cycle=self.cycle + LATENCY, values=values, vec=vec))
        for half in range(2):
            self.dut.det_valid.value = 1
            self.dut.det_half.value = half
            self.dut.det_tag.value = vec.tag
            self.dut.det_prior.value = pack_prior(vec.slots)
            await self.step()
        self.idle()
        for _ in range(gap):
            await self.step()

    async def drain(self):
        for _ in range(LATENCY + 3):
            await self.step()
        assert not self.expected, f"{len(self.expected)} vectors never came out"


# TESTS
@cocotb.test(**WATCHDOG)
async def every_constellation(dut):
    """Each constellation on every stream, every prior style and scale, all streams used."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(41)
    for code in CODES:
        for style in ("uniform", "mixed", "agree", "disagree", "saturated", "small", "zero"):
            for scale in (1, 16, 255, rng.randint(2, 254)):
                vec = Vector(rng, bench.num_streams, codes=[code] * bench.num_streams,
                             count=bench.num_streams, scale=scale, style=style)
                await bench.vector(vec)
    await bench.drain()
    assert bench.checked == 5 * 7 * 4
    assert all(bench.seen[kind] > 0 for kind in ("unit", "certain", "soft")), bench.seen


@cocotb.test(**WATCHDOG)
async def mixed_full_rate(dut):
    """Back-to-back vectors, a random constellation per stream, invalid codes and stream counts."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(42)
    for _ in range(800):
        await bench.vector(Vector(rng, bench.num_streams))
    await bench.drain()
    assert bench.checked == 800
    assert all(bench.seen[kind] > 0 for kind in ("silent", "unit", "certain", "soft")), bench.seen


@cocotb.test(**WATCHDOG)
async def idle_gaps(dut):
    """Random gaps between vectors, with random values on the idle inputs."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(43)
    for _ in range(300):
        await bench.vector(Vector(rng, bench.num_streams), gap=rng.choice([0, 0, 1, 2, 3, 7, 17]))
    await bench.drain()
    assert bench.checked == 300


@cocotb.test(**WATCHDOG)
async def zero_priors(dut):
    """Zero priors give x_bar = 0 and v = 1.0 exactly on every constellation and scale."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(44)
    for scale in list(range(0, 256, 17)) + [1, 16, 255]:
        codes = [rng.choice(CODES) for _ in range(bench.num_streams)]
        vec = Vector(rng, bench.num_streams, codes=codes, count=bench.num_streams, scale=scale,
                     style="zero", garbage=True)
        assert all(value == (0, 0, VAR_ONE) for value in vec.expected()), "model: zero priors"
        await bench.vector(vec)
    await bench.drain()
    assert bench.seen["unit"] == bench.checked * bench.num_streams


@cocotb.test(**WATCHDOG)
async def saturated_priors(dut):
    """Priors of +-127 and -128 on every bit, each sign pattern of the low streams' bits."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(45)
    for code in CODES:
        for pattern in range(min(1 << (2 * code), 64)):
            vec = Vector(rng, bench.num_streams, codes=[code] * bench.num_streams,
                         count=bench.num_streams, scale=rng.choice([1, 16, 255]), style="saturated")
            for j in range(2 * code):
                magnitude = rng.choice([LLR_MAX, LLR_MAX + 1])
                vec.slots[0][j] = -magnitude if (pattern >> j) & 1 else LLR_MAX
            await bench.vector(vec)
    await bench.drain()
    assert bench.seen["certain"] > 0


@cocotb.test(**WATCHDOG)
async def silent_streams(dut):
    """Streams at or above the stream count and invalid codes give x_bar = 0 and v = 1.0."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(46)
    for index in range(120):
        codes = [rng.choice(INVALID_CODES + CODES) for _ in range(bench.num_streams)]
        vec = Vector(rng, bench.num_streams, codes=codes, count=index % (bench.num_streams + 1),
                     style="large", garbage=True)
        await bench.vector(vec, gap=index % 2)
    await bench.drain()
    assert bench.seen["silent"] > 0


@cocotb.test(**WATCHDOG)
async def float_agreement(dut):
    """RTL soft symbols against the float64 moments of the same priors."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(47)
    for code in CODES:
        for scale in (16, 32, 24):
            for _ in range(8):
                vec = Vector(rng, bench.num_streams, codes=[code] * bench.num_streams,
                             count=bench.num_streams, scale=scale, style="mixed")
                await bench.vector(vec)
    await bench.drain()

    worst = {}
    for vec, got in bench.captured:
        for s, code in enumerate(vec.codes):
            mean, variance = model.exact_soft(np.array(vec.slots[s][:2 * code]), code, vec.scale)
            re, im, v = got[s]
            errors = worst.setdefault(vec.scale, [0.0, 0.0])
            errors[0] = max(errors[0], abs(re / 2**14 - mean.real), abs(im / 2**14 - mean.imag))
            errors[1] = max(errors[1], abs(v / 2**14 - variance))
    for scale, (mean_error, var_error) in sorted(worst.items()):
        dut._log.info("float64 moments at scale %d: largest x_bar error %.6f, v error %.6f",
                      scale, mean_error, var_error)
    # At scales 1.0 and 2.0 the table index is exact and only roundings remain. At 1.5 the index
    # holds |L| / 2 to 1/64, which moves a mean or variance by up to a few hundredths.
    for scale in (16, 32):
        assert max(worst[scale]) < 2.0**-12, (scale, worst[scale])
    assert max(worst[24]) < 0.05, worst[24]


@cocotb.test(**WATCHDOG)
async def reset_under_traffic(dut):
    """Reset with vectors in flight drops them, and a vector in the first cycle after reset is exact."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(48)
    for round_index in range(6):
        for _ in range(rng.randint(1, 8)):
            await bench.vector(Vector(rng, bench.num_streams), gap=rng.choice([0, 1]))
        if round_index % 2:
            # reset between the halves of a vector
            bench.dut.det_valid.value = 1
            bench.dut.det_half.value = 0
            await bench.step()
            bench.dut.det_half.value = 1
        dut.rst_n.value = 0
        bench.expected.clear()
        await bench.step()
        dut.rst_n.value = 1
        bench.idle()
        before = bench.checked
        for _ in range(3):
            await bench.vector(Vector(rng, bench.num_streams))
        await bench.drain()
        assert bench.checked == before + 3


@pytest.mark.parametrize("num_streams", [8, 4, 2])
def test_soft_sym(num_streams):
    run(f"soft_sym_{num_streams}", "gmd_soft_sym_tb", SOURCES, "test_soft_symbols",
        Path(__file__).parent, parameters={"NUM_STREAMS": num_streams},
        plusargs=(f"+num_streams={num_streams}",))
