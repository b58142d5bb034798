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

from gmd_model import demapper as model  # noqa: E402
from gmd_model.formats import (EST_W, LLR_MAX, LLR_W, MAX_STREAMS, MAX_SYM_BITS, QAM_W,  # noqa: E402
                               UFLOAT_W, pack_complex, pack_lanes, ufloat_pack,
                               ufloat_unpack, unpack_lanes)

LATENCY = model.LATENCY
EST_MAX = (1 << (EST_W - 1)) - 1
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_est_if.sv",
    "rtl/if/gmd_llr_if.sv",
    "rtl/units/gmd_lindet_round.sv",
    "rtl/units/gmd_demap_axis.sv",
    "rtl/units/gmd_demap_stream.sv",
    "rtl/units/gmd_demapper.sv",
    "dv/checkers/gmd_demapper_chk.sv",
    "dv/unit/demapper/gmd_demapper_tb.sv",
]

# VEC_TAG_T, low bits first
TAG_FIELDS = (("rec_llrs", 7), ("llr_scale", 8), ("qam", QAM_W * MAX_STREAMS), ("num_streams", 4),
              ("pair", 1), ("counter_hyp", 1), ("erasure", 1), ("last", 1), ("first", 1), ("sc", 10), ("sym", 12), ("pkt_id", 8))


def pack_tag(**fields):
    word = 0
    low = 0
    for name, width in TAG_FIELDS:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << low
        low += width
    return word


# STIMULUS
def grid_value(x, code):
    return (x * model.RECIP_KMOD[code] + (1 << 14)) >> 15


def boundary_values(code):
    """Q4.14 axis values whose grid value falls exactly on a level or a decision boundary."""
    count = 1 << code
    values = []
    for target in range(-count - 2, count + 3):
        z = target * 1024
        guess = (z << 15) // model.RECIP_KMOD[code]
        values += [x for x in range(guess - 3, guess + 4) if abs(x) <= EST_MAX and
                   grid_value(x, code) == z]
    return values


def axis_value(rng, code, style):
    count = 1 << code
    if style == "point":
        level = 2 * rng.randrange(count) - (count - 1)
        noise = rng.gauss(0.0, rng.choice([0.05, 0.3, 1.0]))
        grid = level + noise
        return max(-EST_MAX - 1, min(EST_MAX, round(grid * 16384 / model.RECIP_KMOD[code] * 2048)))
    if style == "beyond":
        grid = rng.choice([-1, 1]) * rng.uniform(count - 1, count + 12)
        return max(-EST_MAX - 1, min(EST_MAX, round(grid * 16384 / model.RECIP_KMOD[code] * 2048)))
    if style == "boundary":
        return rng.choice(boundary_values(code))
    if style == "rail":
        return rng.choice([-EST_MAX - 1, EST_MAX, -EST_MAX, 0, 1, -1])
    return rng.randint(-EST_MAX - 1, EST_MAX)


def random_sinr(rng, style):
    if style == "zero" or rng.random() < 0.03:
        return ufloat_pack(0, rng.randint(-32, 31))
    if style == "wide":
        return ufloat_pack(rng.randint(1 << 15, (1 << 16) - 1), rng.randint(-32, 31))
    return ufloat_pack(rng.randint(1 << 15, (1 << 16) - 1), rng.randint(-12, 12))


class Vector:
    def __init__(self, rng, num_streams, styles=None, codes=None, count=None, scale=None,
                 erasure=None):
        self.count = count if count is not None else rng.randint(1, num_streams)
        self.codes = codes or [rng.choice([1, 2, 3, 4, 5, 1, 2, 3, 4, 5, 0, 6, 7])
                               for _ in range(num_streams)]
        self.scale = scale if scale is not None else rng.choice(
            [16, 16, rng.randint(0, 255), 255, 1, 0])
        self.erasure = erasure if erasure is not None else int(rng.random() < 0.03)
        style = styles or rng.choice(["point", "point", "beyond", "boundary", "rail", "uniform"])
        self.est = []
        for code in self.codes:
            axis_code = code if 1 <= code <= 5 else 3
            self.est.append([axis_value(rng, axis_code, style) for _ in range(2)])
        self.sinr = [random_sinr(rng, rng.choice(["normal", "normal", "wide"]))
                     for _ in range(num_streams)]
        qam_word = sum((code & 7) << (QAM_W * k) for k, code in enumerate(self.codes))
        self.tag = pack_tag(pkt_id=rng.getrandbits(8), sym=rng.getrandbits(12),
                            sc=rng.getrandbits(10), first=rng.getrandbits(1),
                            last=rng.getrandbits(1), erasure=self.erasure,
                            num_streams=self.count, qam=qam_word, llr_scale=self.scale,
                            rec_llrs=rng.getrandbits(7))
        self.ill = rng.getrandbits(1)

    def expected(self):
        """Model lanes, shape (S, 10)."""
        mant_exp = [ufloat_unpack(word) for word in self.sinr]
        return model.demap_lanes(np.array(self.est, dtype=np.int64),
                                 np.array([m for m, _ in mant_exp], dtype=np.int64),
                                 np.array([e for _, e in mant_exp], dtype=np.int64),
                                 self.codes, self.count, self.scale, self.erasure)


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_streams = int(cocotb.plusargs["num_streams"])
        self.lanes = self.num_streams // 2
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.seen = Counter()
        self.captured = []  # (vector, half, lanes) of every checked output

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.step()

    def idle(self):
        self.dut.est_valid.value = 0
        self.dut.est_half.value = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.llr_valid.value)
        due = self.expected and self.expected[0]["cycle"] == self.cycle
        assert valid == bool(due), f"cycle {self.cycle}: llr_valid {valid}, expected {bool(due)}"
        if not valid:
            return
        want = self.expected.popleft()
        assert int(dut.llr_half.value) == want["half"]
        assert int(dut.llr_ill.value) == want["ill"]
        assert int(dut.llr_tag.value) == want["tag"]
        got = unpack_lanes(int(dut.llr_llr.value), LLR_W, self.lanes * MAX_SYM_BITS)
        exp = [int(v) for v in want["llr"].ravel()]
        if got != exp:
            bad = [(n // MAX_SYM_BITS, n % MAX_SYM_BITS, g, e)
                   for n, (g, e) in enumerate(zip(got, exp)) if g != e]
            raise AssertionError(f"cycle {self.cycle} half {want['half']}: (lane, bit, got, "
                                 f"expected) {bad[:8]} of {want['info']}")
        for value in got:
            self.seen["saturated" if abs(value) == LLR_MAX else "zero" if value == 0 else "inner"] += 1
        self.captured.append((want["vec"], want["half"], got))
        self.checked += 1

    async def vector(self, vec):
        expected = vec.expected()
        for half in range(2):
            streams = range(half * self.lanes, (half + 1) * self.lanes)
            self.dut.est_valid.value = 1
            self.dut.est_half.value = half
            self.dut.est_est.value = pack_lanes(
                [pack_complex(vec.est[k][0], vec.est[k][1], EST_W) for k in streams], 2 * EST_W)
            self.dut.est_sinr.value = pack_lanes([vec.sinr[k] for k in streams], UFLOAT_W)
            self.dut.est_ill.value = vec.ill
            self.dut.est_tag.value = vec.tag
            info = dict(codes=vec.codes, count=vec.count, scale=vec.scale, est=vec.est,
                        sinr=[ufloat_unpack(w) for w in vec.sinr])
            self.expected.append(dict(cycle=self.cycle + LATENCY, half=half, ill=vec.ill,
                                      tag=vec.tag, llr=expected[list(streams)], info=info,
                                      vec=vec))
            await self.step()
        self.idle()

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.expected


# TESTS
@cocotb.test(**WATCHDOG)
async def full_rate_mixed(dut):
    """Back-to-back vectors, a random constellation per stream, every value style."""
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start()
    for _ in range(600):
        await bench.vector(Vector(rng, bench.num_streams))
    await bench.drain()
    assert bench.checked == 1200
    assert all(bench.seen[kind] > 0 for kind in ("saturated", "zero", "inner")), bench.seen


@cocotb.test(**WATCHDOG)
async def every_constellation(dut):
    """Each constellation on every stream, all streams used, values at and beyond the grid."""
    rng = random.Random(22)
    bench = Bench(dut)
    await bench.start()
    for code in range(1, 6):
        for style in ("point", "beyond", "boundary", "rail", "uniform"):
            for _ in range(12):
                vec = Vector(rng, bench.num_streams, styles=style, codes=[code] * bench.num_streams,
                             count=bench.num_streams, erasure=0)
                await bench.vector(vec)
                if rng.random() < 0.3:
                    await bench.step()
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def decision_boundaries(dut):
    """Grid values exactly on every level and boundary give the same LLR from either side."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    for code in range(1, 6):
        values = boundary_values(code)
        assert values, f"no boundary value for code {code}"
        for start in range(0, len(values), bench.num_streams):
            chunk = values[start:start + bench.num_streams]
            vec = Vector(rng, bench.num_streams, codes=[code] * bench.num_streams,
                         count=bench.num_streams, erasure=0, scale=16)
            for k in range(bench.num_streams):
                value = chunk[k % len(chunk)]
                vec.est[k] = [value, -value]
                vec.sinr[k] = ufloat_pack(1 << 15, 10)
            await bench.vector(vec)
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def saturation_and_scale(dut):
    """Huge and tiny scale products, zero SINR, zero LLR scale and stream counts 1 to S."""
    rng = random.Random(24)
    bench = Bench(dut)
    await bench.start()
    for count in range(1, bench.num_streams + 1):
        for sinr_exp in (-32, -20, 0, 12, 31):
            for scale in (0, 1, 16, 255):
                vec = Vector(rng, bench.num_streams, count=count, scale=scale, erasure=0)
                vec.sinr = [ufloat_pack(rng.choice([0, 1 << 15, (1 << 16) - 1]), sinr_exp)
                            for _ in range(bench.num_streams)]
                await bench.vector(vec)
    await bench.drain()
    assert bench.seen["saturated"] > 0 and bench.seen["inner"] > 0, bench.seen


@cocotb.test(**WATCHDOG)
async def erasure_and_silent_streams(dut):
    """Erasure vectors and unknown codes give all-zero lanes."""
    rng = random.Random(25)
    bench = Bench(dut)
    await bench.start()
    for index in range(60):
        vec = Vector(rng, bench.num_streams, erasure=index % 3 == 0,
                     codes=[rng.choice([0, 6, 7, 5]) for _ in range(bench.num_streams)])
        await bench.vector(vec)
    await bench.drain()


def float_llrs(est, sinr_word, code, scale):
    """Float64 max-log LLRs of one stream in lane order, from the same quantized estimate."""
    mant, exp = ufloat_unpack(sinr_word)
    sinr = mant * 2.0 ** (exp - 15)
    k = 1.0 / np.sqrt(2.0 * (4.0 ** code - 1.0) / 3.0)
    count = 1 << code
    levels = 2 * np.arange(count) - (count - 1)
    labels = np.arange(count) ^ (np.arange(count) >> 1)
    out = []
    for axis in est:
        dist = (axis / 2.0**14 / k - levels) ** 2
        for p in range(code - 1, -1, -1):
            ones = (labels >> p) & 1 == 1
            out.append(scale / 16.0 * sinr * k * k * (dist[ones].min() - dist[~ones].min()))
    return out


@cocotb.test(**WATCHDOG)
async def float_agreement(dut):
    """RTL LLRs of noisy symbols at 5 to 35 dB against float64 max-log on the same estimates."""
    rng = np.random.default_rng(27)
    bench = Bench(dut)
    await bench.start()
    vectors = []
    for code in range(1, 6):
        for snr_db in (5, 15, 25, 35):
            sinr = 10.0 ** (snr_db / 10.0)
            exp = int(np.floor(np.log2(sinr)))
            word = ufloat_pack(int(round(sinr / 2.0**exp * 2**15)), exp)
            for _ in range(6):
                vec = Vector(random.Random(int(rng.integers(1 << 30))), bench.num_streams,
                             codes=[code] * bench.num_streams, count=bench.num_streams,
                             scale=16, erasure=0)
                for k in range(bench.num_streams):
                    level = 2 * rng.integers(0, 1 << code, size=2) - ((1 << code) - 1)
                    noise = rng.normal(0.0, np.sqrt(0.5 / sinr), size=2)
                    axis = level / np.sqrt(2.0 * (4.0 ** code - 1.0) / 3.0) + noise
                    vec.est[k] = [int(np.clip(np.round(a * 2**14), -EST_MAX - 1, EST_MAX)) for a in axis]
                    vec.sinr[k] = word
                vectors.append(vec)
                await bench.vector(vec)
    await bench.drain()

    assert len(bench.captured) == 2 * len(vectors)
    strong = agree = 0
    worst = 0.0
    for vec, half, got in bench.captured:
        for l in range(bench.lanes):
            k = half * bench.lanes + l
            reference = float_llrs(vec.est[k], vec.sinr[k], vec.codes[k], vec.scale)
            for lane, value in enumerate(reference):
                rtl = got[l * MAX_SYM_BITS + lane]
                if abs(value) > 2:
                    strong += 1
                    agree += np.sign(value) == np.sign(rtl)
                if abs(value) < LLR_MAX - 1:
                    worst = max(worst, abs(value - rtl))
    dut._log.info("float64 max-log: %d strong bits, sign agreement %.5f, largest error %.3f",
                  strong, agree / strong, worst)
    assert strong > 100 * bench.num_streams
    assert agree / strong >= 0.999, f"sign agreement {agree / strong:.5f} on {strong} bits"
    assert worst <= 1.0, f"largest error {worst:.3f} against float64"


@cocotb.test(**WATCHDOG)
async def reset_under_traffic(dut):
    """Reset with halves in flight drops them, and traffic right after reset is exact."""
    rng = random.Random(26)
    bench = Bench(dut)
    await bench.start()
    for _ in range(4):
        await bench.vector(Vector(rng, bench.num_streams))
    dut.rst_n.value = 0
    bench.expected.clear()
    await bench.step()
    dut.rst_n.value = 1
    for _ in range(3):
        await bench.vector(Vector(rng, bench.num_streams))
    await bench.drain()
    assert bench.checked == 6


@pytest.mark.parametrize("num_streams", [8, 4, 2])
def test_demapper(num_streams):
    run(f"demapper_{num_streams}", "gmd_demapper_tb", SOURCES, "test_demapper",
        Path(__file__).parent, parameters={"NUM_STREAMS": num_streams},
        plusargs=(f"+num_streams={num_streams}",))
