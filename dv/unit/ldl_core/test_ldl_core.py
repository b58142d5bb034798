"""LDL^H core against the reference model and float64 residuals."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import ldl as model  # noqa: E402

LATENCY = 55  # request to response, from the core's section of the specification
MW = model.MW
PAIRS = [(i, k) for i in range(4) for k in range(i, 4)]
MASK = (1 << MW) - 1


def pack(entries):
    word = 0
    for e, (re, im) in enumerate(entries):
        word |= ((re & MASK) | ((im & MASK) << MW)) << (2 * MW * e)
    return word


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def unpack(word):
    out = []
    for e in range(10):
        pair = (word >> (2 * MW * e)) & ((1 << (2 * MW)) - 1)
        out.append((signed(pair & MASK, MW), signed(pair >> MW, MW)))
    return out


def normalize(matrix):
    """Upper triangle in the inverter's block floating point, |m| <= 2^22."""
    comps = []
    for i, k in PAIRS:
        comps += [matrix[i, k].real, 0.0 if i == k else matrix[i, k].imag]
    x = int(np.floor(np.log2(max(abs(c) for c in comps)))) + 1
    scale = 2.0 ** (22 - x)
    entries = [(int(round(matrix[i, k].real * scale)),
                0 if i == k else int(round(matrix[i, k].imag * scale))) for i, k in PAIRS]
    return entries, x


def dense(entries, x):
    out = np.zeros((4, 4), complex)
    for (i, k), (re, im) in zip(PAIRS, entries):
        out[i, k] = (re + 1j * (0 if i == k else im)) * 2.0 ** (x - 22)
        out[k, i] = np.conj(out[i, k])
    return out


def float_pivots(matrix):
    """D of the float64 LDL^H factorization without clamping."""
    s = matrix.copy()
    pivots = np.zeros(4)
    for j in range(4):
        pivots[j] = s[j, j].real
        s[j + 1:, j + 1:] -= np.outer(s[j + 1:, j], s[j, j + 1:]) / pivots[j]
    return pivots


def float_clamped_inverse(matrix, lam):
    """Float64 inverse through LDL^H with every pivot below lambda raised to lambda."""
    s = matrix.copy()
    u = np.eye(4, dtype=complex)
    d = np.zeros(4)
    for j in range(4):
        d[j] = max(s[j, j].real, lam)
        u[j, j + 1:] = s[j, j + 1:] / d[j]
        s[j + 1:, j + 1:] -= np.outer(s[j + 1:, j], s[j, j + 1:]) / d[j]
    v = np.linalg.inv(u)
    return v @ np.diag(1 / d) @ v.conj().T


def channel_blocks(rng, rho, snr_db):
    corr = np.array([[rho ** abs(i - j) for j in range(8)] for i in range(8)])
    root = np.linalg.cholesky(corr)
    h = (rng.standard_normal((8, 8)) + 1j * rng.standard_normal((8, 8))) / np.sqrt(2)
    h = root @ h @ root.T
    lam = 10 ** (-snr_db / 10)
    p = h.conj().T @ h + lam * np.eye(8)
    a, b, d = p[:4, :4], p[:4, 4:], p[4:, 4:]
    return lam, [a, d - b.conj().T @ np.linalg.solve(a, b)]


def request(matrix, lam, pad=0):
    entries, x = normalize(matrix)
    lam_mant = min(int(round(lam * 2.0 ** (22 - x))), (1 << MW) - 1)
    return dict(entries=entries, x=x, lam=lam_mant, pad=pad)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.sent = []
        self.received = []
        self.request_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.req_valid.value = 0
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
            if int(dut.req_valid.value):
                self.request_cycles.append(cycle)
            if int(dut.rsp_valid.value):
                self.received.append((cycle, int(dut.rsp_tag.value), unpack(int(dut.rsp_inv.value)),
                                      signed(int(dut.rsp_exp.value), 8), int(dut.rsp_ill.value)))

    async def send(self, requests, gap=4):
        """Requests gap cycles apart, or a gap drawn per request from a list."""
        dut = self.dut
        for n, req in enumerate(requests):
            dut.req_valid.value = 1
            dut.req_a.value = pack(req["entries"])
            dut.req_exp.value = req["x"] & 0xFF
            dut.req_lambda_mant.value = req["lam"]
            dut.req_pad.value = req["pad"]
            dut.req_tag.value = n & 0x7FF
            self.sent.append(req)
            await RisingEdge(dut.clk)
            dut.req_valid.value = 0
            for _ in range((gap[n % len(gap)] if isinstance(gap, list) else gap) - 1):
                await RisingEdge(dut.clk)

    async def drain(self):
        for _ in range(LATENCY + 8):
            await RisingEdge(self.dut.clk)


def check(bench, residual_check=True):
    assert len(bench.received) == len(bench.sent), (len(bench.received), len(bench.sent))
    cycles = [r[0] for r in bench.received]
    sent_cycles = bench.request_cycles[-len(bench.sent):] if bench.sent else []
    for n, (start, end) in enumerate(zip(sent_cycles, cycles)):
        assert end - start == LATENCY, f"request {n}: answered after {end - start} cycles"
    worst = 0.0
    for n, (req, got) in enumerate(zip(bench.sent, bench.received)):
        _, tag, mant, exp, ill = got
        assert tag == n & 0x7FF
        out, want_exp, want_ill = model.invert_one(dict(zip(PAIRS, req["entries"])), req["x"], req["lam"],
                                                   [bool((req["pad"] >> j) & 1) for j in range(4)])
        want_mant = [out[pair] for pair in PAIRS]
        assert mant == want_mant, f"request {n}: inverse mantissas differ"
        assert exp == want_exp, f"request {n}: exponent {exp} != {want_exp}"
        assert ill == int(want_ill), f"request {n}: ill {ill} != {int(want_ill)}"
        if residual_check and not ill:
            a = dense(req["entries"], req["x"])
            inv = dense(mant, exp)
            res = np.abs(a @ inv - np.eye(4)).max()
            bound = 2.0 ** -20 * np.linalg.cond(a)
            assert res < bound, f"request {n}: residual {res:.3g} above {bound:.3g}"
            worst = max(worst, res / bound)
    return cycles, worst


@cocotb.test(**WATCHDOG)
async def channel_matrices(dut):
    """A and Schur-complement blocks of i.i.d. and rho 0.7 channels at 10 to 35 dB."""
    rng = np.random.default_rng(7)
    reqs = []
    for rho in (0.0, 0.7):
        for snr in (10, 20, 27, 35):
            for _ in range(12):
                lam, blocks = channel_blocks(rng, rho, snr)
                reqs += [request(m, lam) for m in blocks]
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs)
    await bench.drain()
    cycles, worst = check(bench)
    dut._log.info("%d matrices, worst residual at %.3f of its bound", len(reqs), worst)


@cocotb.test(**WATCHDOG)
async def back_to_back(dut):
    """Requests every 4 cycles with the fixed latency checked on every response."""
    rng = np.random.default_rng(8)
    reqs = []
    for _ in range(40):
        lam, blocks = channel_blocks(rng, 0.7, 30)
        reqs.append(request(blocks[rng.integers(2)], lam))
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs, gap=4)
    await bench.drain()
    cycles, _ = check(bench)
    assert all(b - a == 4 for a, b in zip(cycles, cycles[1:])), "responses not at the request rate"


@cocotb.test(**WATCHDOG)
async def uneven_spacing(dut):
    """Requests 4 to 9 cycles apart, so every shared unit sees each offset between requests."""
    rng = np.random.default_rng(13)
    reqs = []
    for _ in range(30):
        lam, blocks = channel_blocks(rng, 0.0, 20)
        reqs += [request(m, lam) for m in blocks]
    gaps = [int(g) for g in rng.integers(4, 10, len(reqs))]
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs, gap=gaps)
    await bench.drain()
    cycles, _ = check(bench)
    assert [b - a for a, b in zip(cycles, cycles[1:])] == gaps[:len(reqs) - 1], "responses not spaced as requests"


@cocotb.test(**WATCHDOG)
async def near_singular(dut):
    """Duplicated columns and pivots below lambda are clamped and flagged, pivots above lambda are not."""
    rng = np.random.default_rng(9)
    reqs = []
    for n in range(60):
        h = (rng.standard_normal((8, 4)) + 1j * rng.standard_normal((8, 4))) / np.sqrt(2)
        h[:, n % 3 + 1] = h[:, 0] * (1 + 1e-4 * rng.standard_normal())
        lam = 10 ** (-rng.uniform(1, 6))
        a = h.conj().T @ h + lam * np.eye(4)
        # every third request asks for a lambda above the matrix's own, so its last pivot is clamped
        reqs.append(request(a, lam * (1, 1, 4)[n % 3]))
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs)
    await bench.drain()
    check(bench, residual_check=False)
    below = above = 0
    for req, got in zip(bench.sent, bench.received):
        pivots = float_pivots(dense(req["entries"], req["x"]))
        lam = req["lam"] * 2.0 ** (req["x"] - 22)
        if pivots.min() < 0.9 * lam:
            assert got[4] == 1, "pivot clearly below lambda not flagged"
            below += 1
        elif pivots.min() > 1.1 * lam:
            assert got[4] == 0, "pivots clearly above lambda flagged"
            above += 1
    assert below >= 15 and above >= 15, f"only {below} and {above} matrices clearly below and above lambda"
    clamped = 0
    for req, got in zip(bench.sent, bench.received):
        a = dense(req["entries"], req["x"])
        lam = req["lam"] * 2.0 ** (req["x"] - 22)
        if float_pivots(a).min() > lam / 2 or lam < 1e-5 * a.real.max():
            continue
        want = float_clamped_inverse(a, lam)
        error = np.abs(dense(got[2], got[3]) - want).max() / np.abs(want).max()
        assert error < min(2.0 ** -18 * a.real.max() / lam, 1e-3), f"clamped inverse off by {error:.3g}"
        assert np.abs(np.linalg.inv(a) - want).max() / np.abs(want).max() > 0.2, "clamp made no difference"
        clamped += 1
    assert clamped >= 5, f"only {clamped} clamped matrices compared"


@cocotb.test(**WATCHDOG)
async def padded_streams(dut):
    """Identity padding at P's scale is neither clamped nor flagged."""
    rng = np.random.default_rng(10)
    reqs = []
    for n in range(24):
        used = 1 + n % 3
        lam, blocks = channel_blocks(rng, 0.0, 20)
        a = np.eye(4, dtype=complex)
        a[:used, :used] = blocks[0][:used, :used]
        pad = ((1 << 4) - 1) & ~((1 << used) - 1)
        # a huge lambda would clamp every pivot if padding were not honoured
        reqs.append(request(a, lam if n % 2 else 4.0, pad=pad))
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs)
    await bench.drain()
    check(bench, residual_check=False)


@cocotb.test(**WATCHDOG)
async def reset_mid_traffic(dut):
    """A reset with requests in flight drops them, and the next request is answered normally."""
    rng = np.random.default_rng(11)
    bench = Bench(dut)
    await bench.start()
    first = [request(m, lam) for lam, blocks in [channel_blocks(rng, 0.0, 20) for _ in range(4)] for m in blocks]
    await bench.send(first)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dropped = len(bench.received)
    bench.sent = []
    bench.received = []
    lam, blocks = channel_blocks(rng, 0.7, 30)
    await bench.send([request(blocks[0], lam)])
    await bench.drain()
    assert dropped < len(first), "every request answered before the reset"
    check(bench)


@cocotb.test(**WATCHDOG)
async def random_words(dut):
    """Arbitrary request words, including non-positive pivots and extreme exponents."""
    rnd = random.Random(12)
    reqs = []
    for _ in range(60):
        entries = []
        for i, k in PAIRS:
            width = rnd.choice((4, 12, 24))
            re = rnd.randrange(-(1 << (width - 1)), 1 << (width - 1))
            im = rnd.randrange(-(1 << (width - 1)), 1 << (width - 1))
            entries.append((re, im))
        reqs.append(dict(entries=entries, x=rnd.randrange(-128, 128), lam=rnd.getrandbits(rnd.choice((0, 8, 24))),
                         pad=rnd.getrandbits(4)))
    bench = Bench(dut)
    await bench.start()
    await bench.send(reqs)
    await bench.drain()
    check(bench, residual_check=False)


SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_ldl_if.sv",
    "rtl/units/inverter/gmd_ldl_pkg.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_ldl_cmul.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/inverter/gmd_ldl_pivot.sv",
    "rtl/units/inverter/gmd_ldl_elim.sv",
    "rtl/units/inverter/gmd_ldl_row.sv",
    "rtl/units/inverter/gmd_ldl_cdot.sv",
    "rtl/units/inverter/gmd_ldl_scale.sv",
    "rtl/units/inverter/gmd_ldl_vdv.sv",
    "rtl/units/inverter/gmd_ldl_solve.sv",
    "rtl/units/inverter/gmd_ldl_core.sv",
    "dv/checkers/gmd_ldl_core_chk.sv",
    "dv/unit/ldl_core/gmd_ldl_core_tb.sv",
]


def test_ldl_core():
    run("ldl_core", "gmd_ldl_core_tb", SOURCES, "test_ldl_core", Path(__file__).parent)
