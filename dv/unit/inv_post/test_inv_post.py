"""gmd_inv_post against the bit-true implementation of its note and float64 SINR, bias and flag."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import inv_post as model  # noqa: E402
from gmd_model.formats import ufloat_pack  # noqa: E402

LATENCY = 24  # input to result, from the post-processing section of the specification
SPACING = 4  # fewest cycles between inputs
UF_W = 22
P_W = 38
P_FRAC = 30


def unpack_ufloat(word, count):
    out = []
    for k in range(count):
        field = (word >> (UF_W * k)) & ((1 << UF_W) - 1)
        exp = field >> 16
        out.append((field & 0xFFFF, exp - 64 if exp >> 5 else exp))
    return out


def ufloat_value(field):
    mant, exp = field
    return mant * 2.0 ** (exp - 15)


def diag_fields(values, rng):
    """Block floating point fields m 2^(x - 22) of positive values, as the inverter sends them."""
    mants, exps = [], []
    for v in values:
        x = int(np.floor(np.log2(v))) + 1 + int(rng.integers(0, 2))
        mants.append(int(round(v * 2.0 ** (22 - x))))
        exps.append(x)
    return mants, exps


class Bench:
    def __init__(self, dut, streams):
        self.dut = dut
        self.streams = streams
        self.sent = []
        self.received = []
        self.input_cycles = []
        self.output_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.in_valid.value):
                self.input_cycles.append(cycle)
            if int(dut.out_valid.value):
                self.output_cycles.append(cycle)
                order_word = int(dut.out_order.value)
                order = [(order_word >> (3 * k)) & 7 for k in range(self.streams)]
                self.received.append((unpack_ufloat(int(dut.out_bias.value), self.streams),
                                      unpack_ufloat(int(dut.out_sinr.value), self.streams),
                                      order, int(dut.out_tag.value), int(dut.out_ill.value)))

    async def send(self, items, gap=SPACING):
        """Items gap cycles apart, or a gap drawn per item from a list."""
        dut = self.dut
        for n, (mants, exps, lam, count, shift, diag) in enumerate(items):
            dut.in_valid.value = 1
            dut.in_diag_mant.value = sum((m & 0xFFFFFF) << (24 * k) for k, m in enumerate(mants))
            dut.in_diag_exp.value = sum((x & 0xFF) << (8 * k) for k, x in enumerate(exps))
            dut.in_diag_p.value = sum(q << (P_W * k) for k, q in enumerate(diag))
            dut.in_lambda.value = lam
            dut.in_num_streams.value = count
            dut.in_ill_shift.value = shift
            dut.in_tag.value = n & 0xFF
            self.sent.append((mants, exps, lam, count, shift, diag))
            await RisingEdge(dut.clk)
            dut.in_valid.value = 0
            for _ in range((gap[n % len(gap)] if isinstance(gap, list) else gap) - 1):
                await RisingEdge(dut.clk)
        for _ in range(LATENCY + 4):
            await RisingEdge(dut.clk)

    def check(self):
        assert len(self.received) == len(self.sent)
        for n, (start, end) in enumerate(zip(self.input_cycles, self.output_cycles)):
            assert end - start == LATENCY, f"item {n}: answered after {end - start} cycles"
        for n, (item, got) in enumerate(zip(self.sent, self.received)):
            mants, exps, lam, count, shift, diag = item
            want = model.post(np.array([mants]), np.array([exps]), np.array([lam]), count, shift,
                              np.array([diag]))
            assert got[3] == n & 0xFF, f"item {n}: tag"
            assert got[4] == want["ill"][0], f"item {n}: ill {got[4]} != {want['ill'][0]}"
            assert [ufloat_pack(*f) for f in got[0]] == list(want["bias"][0]), f"item {n}: bias"
            assert [ufloat_pack(*f) for f in got[1]] == list(want["sinr"][0]), f"item {n}: sinr"
            assert got[2] == list(want["order"][0]), f"item {n}: order"


def channel_items(rng, streams, count):
    items = []
    for n in range(count):
        rho = (0.0, 0.7)[n % 2]
        snr = rng.uniform(10, 35)
        corr = np.array([[rho ** abs(i - j) for j in range(streams)] for i in range(streams)])
        root = np.linalg.cholesky(corr)
        h = (rng.standard_normal((streams, streams)) + 1j * rng.standard_normal((streams, streams))) / np.sqrt(2)
        h = root @ h @ root.T
        lam = 10 ** (-snr / 10)
        used = int(rng.integers(1, streams + 1))
        p = h.conj().T @ h + lam * np.eye(streams)
        p[used:, :] = 0
        p[:, used:] = 0
        p[used:, used:] = np.eye(streams - used)
        diag = np.real(np.diag(np.linalg.inv(p)))
        mants, exps = diag_fields(diag, rng)
        p_diag = [int(round(v * 2**P_FRAC)) for v in np.real(np.diag(p))]
        items.append((mants, exps, int(round(lam * 2**P_FRAC)), used, int(rng.integers(0, 16)), p_diag))
    return items


@cocotb.test(**WATCHDOG)
async def channel_diagonals(dut):
    """diag(P) and diag(P^-1) of i.i.d. and rho 0.7 channels at 10 to 35 dB, back to back at the fastest spacing."""
    streams = int(dut.NUM_STREAMS.value)
    rng = np.random.default_rng(21)
    bench = Bench(dut, streams)
    await bench.start()
    items = channel_items(rng, streams, 300)
    await bench.send(items)
    bench.check()
    worst = 0.0
    flagged = 0
    for (mants, exps, lam, count, shift, diag), (bias, sinr, order, _, ill) in zip(items, bench.received):
        ratios = [diag[k] * 2.0**-P_FRAC * mants[k] * 2.0 ** (exps[k] - 22) * 2.0**-shift for k in range(count)]
        if all(abs(r - 1) > 1e-3 for r in ratios):
            assert ill == int(max(ratios) >= 1), f"ill {ill} with noise enhancement over 2^ILL_SHIFT of {ratios}"
            flagged += ill
        for k in range(count):
            t = lam * 2.0 ** -30 * mants[k] * 2.0 ** (exps[k] - 22)
            assert abs(ufloat_value(sinr[k]) / (1 / t - 1) - 1) < 2 ** -12
            assert abs(ufloat_value(bias[k]) * (1 - t) - 1) < 2 ** -12
            worst = max(worst, abs(ufloat_value(sinr[k]) / (1 / t - 1) - 1))
        values = [mants[k] * 2.0 ** exps[k] for k in range(count)]
        assert order[:count] == sorted(range(count), key=lambda k: (values[k], k))
        assert order[count:] == list(range(count, streams))
    assert 20 <= flagged <= len(items) - 20, f"{flagged} of {len(items)} inputs flagged"
    dut._log.info("worst SINR relative error %.3g, %d of %d inputs flagged", worst, flagged, len(items))


@cocotb.test(**WATCHDOG)
async def special_values(dut):
    """Ties, non-positive diagonals, t at or above one, tiny t, extreme exponents and P diagonals."""
    streams = int(dut.NUM_STREAMS.value)
    rnd = random.Random(22)
    items = []
    for n in range(400):
        mants, exps = [], []
        for _ in range(streams):
            kind = rnd.randrange(6)
            if kind == 0:
                mants.append(rnd.randrange(-(1 << 23), 1))
            elif kind == 1:
                mants.append(1 << 22)
            else:
                mants.append(rnd.randrange(1, 1 << 23))
            exps.append(rnd.choice((-128, 127, rnd.randrange(-128, 128), rnd.randrange(-10, 40))))
        lam = rnd.choice((0, 1, (1 << 38) - 1, rnd.getrandbits(38), 1 << 30))
        diag = [rnd.choice((0, 1, (1 << P_W) - 1, 1 << P_FRAC, rnd.getrandbits(P_W), rnd.getrandbits(rnd.randrange(1, 39))))
                for _ in range(streams)]
        items.append((mants, exps, lam, rnd.randrange(0, streams + 1), rnd.randrange(16), diag))
    bench = Bench(dut, streams)
    await bench.start()
    await bench.send(items, gap=[rnd.randrange(SPACING, 10) for _ in items])
    bench.check()


@cocotb.test(**WATCHDOG)
async def threshold_edges(dut):
    """One stream with P_kk m 2^(x - 52) exactly at 2^ILL_SHIFT or one LSB of P_kk below it, for every ILL_SHIFT."""
    streams = int(dut.NUM_STREAMS.value)
    rnd = random.Random(23)
    items = []
    for n in range(512):
        shift = n % 16
        below = (n // 16) % 2
        mant = rnd.randrange(1, 1 << 23)
        top = rnd.randrange(mant.bit_length(), mant.bit_length() + 37)
        edge = -(-(1 << top) // mant)  # smallest P_kk with P_kk m >= 2^top
        exp = 52 + shift - top
        count = rnd.randrange(1, streams + 1)
        mants, diag = [], []
        for _ in range(streams):
            other = rnd.randrange(-(1 << 10), 1 << 10)
            mants.append(other)
            diag.append(rnd.randrange(min(((1 << top) - 1) // max(other, 1), (1 << P_W) - 1) + 1))
        if count < streams:
            unused = rnd.randrange(count, streams)
            mants[unused], diag[unused] = (1 << 23) - 1, (1 << P_W) - 1  # never flags
        used = rnd.randrange(count)
        mants[used], diag[used] = mant, edge - below
        items.append((mants, [exp] * streams, rnd.getrandbits(38), count, shift, diag))
    bench = Bench(dut, streams)
    await bench.start()
    await bench.send(items)
    bench.check()
    flags = [got[4] for got in bench.received]
    assert flags == [1 - (n // 16) % 2 for n in range(len(items))], "flag off at the threshold"


SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/inverter/gmd_ldl_pkg.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/inverter/gmd_sort_net.sv",
    "rtl/units/inverter/gmd_inv_post.sv",
    "dv/checkers/gmd_inv_post_chk.sv",
]


@pytest.mark.parametrize("streams", [8, 4, 2])
def test_inv_post(streams):
    run(f"inv_post_{streams}", "gmd_inv_post", SOURCES, "test_inv_post", Path(__file__).parent,
        parameters={"NUM_STREAMS": streams, "TAG_W": 8})
