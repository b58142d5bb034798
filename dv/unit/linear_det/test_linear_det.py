import random
import sys
from collections import deque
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

from gmd_model import linear_det as model  # noqa: E402
from gmd_model import state as layout  # noqa: E402
from gmd_model.formats import (CPLX_W, EST_W, IQ_W, UFLOAT_W, pack_complex, pack_lanes,  # noqa: E402
                               ufloat_pack, unpack_lanes)

TAG_W = 76
LATENCY = model.LATENCY
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_est_if.sv",
    "rtl/units/gmd_lindet_round.sv",
    "rtl/units/gmd_linear_det.sv",
    "dv/checkers/gmd_linear_det_chk.sv",
    "dv/unit/linear_det/gmd_linear_det_tb.sv",
]


def build_size():
    return int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"])


# STIMULUS
def random_ufloat(rng, exp_range, zero_chance=0.05):
    if rng.random() < zero_chance:
        return ufloat_pack(0, rng.randint(-32, 31))
    return ufloat_pack(rng.randint(1 << 15, (1 << 16) - 1), rng.randint(*exp_range))


def random_state(rng, num_rx, num_streams, extreme=False):
    """State of one subcarrier, unused streams zero as the inverter leaves them."""
    used = rng.randint(1, num_streams)
    streams = []
    for stream in range(num_streams):
        if stream >= used:
            streams.append(layout.StreamState(g=[(0, 0)] * num_rx, g_exp=0, bias=0, sinr=0))
            continue
        top = rng.choice([1 << 15, 1 << 12, 1 << 8]) if not extreme else 1 << 15
        g = [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]
        g_exp = rng.randint(-32, 31) if extreme else rng.randint(-4, 10)
        bias = random_ufloat(rng, (-32, 31) if extreme else (0, 6))
        sinr = random_ufloat(rng, (-32, 31))
        streams.append(layout.StreamState(g=g, g_exp=g_exp, bias=bias, sinr=sinr))
    order = list(range(num_streams))
    rng.shuffle(order)
    return layout.SubcarrierState(streams=streams, order=order, ill=rng.randint(0, 1))


def random_y(rng, num_rx, extreme=False):
    top = 1 << 15 if extreme or rng.random() < 0.5 else 1 << rng.randint(6, 14)
    if extreme and rng.random() < 0.3:
        return [(-(1 << 15), -(1 << 15))] * num_rx
    return [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]


def expected_halves(words, y, num_rx, num_streams):
    est, sinr, ill = model.linear_det_vector(words, np.array(y, dtype=np.int64), num_rx,
                                             num_streams)
    lanes = num_streams // 2
    halves = []
    for half in range(2):
        streams = range(half * lanes, (half + 1) * lanes)
        packed = [pack_complex(est[k][0], est[k][1], EST_W) for k in streams]
        halves.append({
            "half": half,
            "est": pack_lanes(packed, 2 * EST_W),
            "sinr": pack_lanes([sinr[k] for k in streams], UFLOAT_W),
            "ill": ill,
        })
    return halves


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_rx, self.num_streams = build_size()
        self.lanes = self.num_streams // 2
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.saturated = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle(self):
        self.dut.det_valid.value = 0
        self.dut.det_half.value = 0

    async def step(self):
        """One cycle: wait for the falling edge, then check what the outputs hold."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.est_valid.value)
        probe = dut.u_linear_det
        assert int(probe.est_valid_q.value) == valid
        due = self.expected and self.expected[0]["cycle"] == self.cycle
        assert valid == bool(due), f"cycle {self.cycle}: est_valid {valid}, expected {bool(due)}"
        if not valid:
            return
        want = self.expected.popleft()
        got_est = int(dut.est_est.value)
        assert int(dut.est_half.value) == want["half"]
        assert int(probe.est_half_q.value) == want["half"]
        assert int(probe.est_q.value) == got_est
        if got_est != want["est"]:
            got = unpack_lanes(got_est, EST_W, 2 * self.lanes)
            exp = unpack_lanes(want["est"], EST_W, 2 * self.lanes)
            raise AssertionError(f"cycle {self.cycle} half {want['half']}: est {got} != {exp}")
        assert int(dut.est_sinr.value) == want["sinr"]
        assert int(dut.est_ill.value) == want["ill"]
        assert int(dut.est_tag.value) == want["tag"]
        limit = (1 << (EST_W - 1)) - 1
        self.saturated += sum(abs(v) >= limit for v in unpack_lanes(got_est, EST_W, 2 * self.lanes))
        self.checked += 1

    async def vector(self, words, y, tag):
        y_word = pack_lanes([pack_complex(r, i, IQ_W) for r, i in y], CPLX_W)
        for half, want in enumerate(expected_halves(words, y, self.num_rx, self.num_streams)):
            self.dut.det_valid.value = 1
            self.dut.det_half.value = half
            self.dut.det_y.value = y_word
            self.dut.det_state.value = words[half]
            self.dut.det_tag.value = tag
            self.expected.append(dict(want, cycle=self.cycle + LATENCY, tag=tag))
            await self.step()
        self.idle()

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.expected


async def traffic(dut, seed, count, gap_chance, extreme_chance):
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for _ in range(count):
        extreme = rng.random() < extreme_chance
        state = random_state(rng, bench.num_rx, bench.num_streams, extreme)
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        await bench.vector(words, random_y(rng, bench.num_rx, extreme), rng.getrandbits(TAG_W))
        while rng.random() < gap_chance:
            await bench.step()
    await bench.drain()
    assert bench.checked == 2 * count
    return bench


# TESTS
@cocotb.test(**WATCHDOG)
async def full_rate(dut):
    """Back-to-back vectors at one per two cycles."""
    await traffic(dut, seed=3, count=400, gap_chance=0.0, extreme_chance=0.1)


@cocotb.test(**WATCHDOG)
async def gaps_and_extremes(dut):
    """Idle cycles between vectors, exponents and samples at the ends of their ranges."""
    bench = await traffic(dut, seed=5, count=300, gap_chance=0.4, extreme_chance=0.6)
    assert bench.saturated > 0, "no estimate reached saturation"


@cocotb.test(**WATCHDOG)
async def ill_follows_word_one(dut):
    """The ill bit of word 1 reaches both halves, with word 0's bit at that position set."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    position = layout.ill_bit(bench.num_rx, bench.num_streams)
    for index in range(40):
        state = random_state(rng, bench.num_rx, bench.num_streams)
        state.ill = index % 2
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        decoy = words[0] | ((1 - state.ill) << position)
        await bench.vector([decoy, words[1]], random_y(rng, bench.num_rx), index)
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def reset_under_traffic(dut):
    """Reset with vectors in flight drops them, and the first vector after reset is exact."""
    rng = random.Random(9)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for _ in range(3):
        state = random_state(rng, bench.num_rx, bench.num_streams)
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        await bench.vector(words, random_y(rng, bench.num_rx), rng.getrandbits(TAG_W))
    dut.rst_n.value = 0
    bench.expected.clear()
    await bench.step()
    dut.rst_n.value = 1
    for _ in range(2):
        state = random_state(rng, bench.num_rx, bench.num_streams)
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        await bench.vector(words, random_y(rng, bench.num_rx), rng.getrandbits(TAG_W))
    await bench.drain()
    assert bench.checked == 4


@pytest.mark.parametrize("num_rx, num_streams", [(8, 8), (4, 4), (2, 2)])
def test_linear_det(num_rx, num_streams):
    run(f"linear_det_{num_rx}x{num_streams}", "gmd_linear_det_tb", SOURCES, "test_linear_det",
        Path(__file__).parent, parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams},
        plusargs=(f"+num_rx={num_rx}", f"+num_streams={num_streams}"))
