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

from gmd_model import constellation  # noqa: E402
from gmd_model import linear_det as model  # noqa: E402
from gmd_model import soft_sym  # noqa: E402
from gmd_model import state as layout  # noqa: E402
from gmd_model.formats import (CPLX_W, EST_W, IQ_W, LLR_W, MAX_STREAMS, MAX_SYM_BITS, QAM_W,  # noqa: E402
                               UFLOAT_W, pack_complex, pack_lanes, ufloat_pack, ufloat_unpack,
                               ufloat_value, unpack_lanes)

LATENCY = model.LATENCY
UFLOAT_MAX = ufloat_pack(model.MANT_MAX, model.EXP_MAX)
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_est_if.sv",
    "rtl/if/gmd_soft_if.sv",
    "rtl/units/gmd_lindet_round.sv",
    "rtl/units/gmd_lindet_sinr.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/gmd_soft_sym_tables.sv",
    "rtl/units/gmd_soft_step.sv",
    "rtl/units/gmd_soft_axis.sv",
    "rtl/units/gmd_soft_sym.sv",
    "rtl/units/gmd_linear_det.sv",
    "dv/checkers/gmd_linear_det_chk.sv",
    "dv/unit/linear_det/gmd_linear_det_tb.sv",
]

# VEC_TAG_T, low bits first
TAG_FIELDS = (("rec_llrs", 7), ("llr_scale", 8), ("qam", QAM_W * MAX_STREAMS), ("num_streams", 4),
              ("counter_hyp", 1), ("erasure", 1), ("last", 1), ("first", 1), ("sc", 10), ("sym", 12),
              ("pkt_id", 8))
TAG_W = sum(width for _, width in TAG_FIELDS)


def build_size():
    return int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"])


def pack_tag(qam, **fields):
    fields["qam"] = pack_lanes(list(qam) + [0] * (MAX_STREAMS - len(qam)), QAM_W)
    word = 0
    low = 0
    for name, width in TAG_FIELDS:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << low
        low += width
    return word


# STIMULUS
def random_ufloat(rng, exp_range, zero_chance=0.05):
    if rng.random() < zero_chance:
        return 0
    return ufloat_pack(rng.randint(1 << 15, (1 << 16) - 1), rng.randint(*exp_range))


def random_state(rng, num_rx, num_streams, used, extreme=False):
    """State of one subcarrier, with zero state and zero pairs for streams at or above used."""
    streams = []
    for stream in range(num_streams):
        if stream >= used:
            streams.append(layout.StreamState(g=[(0, 0)] * num_rx, g_exp=0, bias=0, noise=0))
            continue
        top = 1 << 11 if extreme else rng.choice([1 << 11, 1 << 9, 1 << 6])
        g = [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]
        g_exp = rng.randint(-32, 31) if extreme else rng.randint(-4, 10)
        bias = random_ufloat(rng, (-32, 31) if extreme else (0, 6))
        noise = random_ufloat(rng, (-32, 31) if extreme else (-24, -2))
        streams.append(layout.StreamState(g=g, g_exp=g_exp, bias=bias, noise=noise))
    top = 1 << 9 if extreme else rng.choice([1 << 9, 1 << 7, 1 << 4])
    coupling = {}
    for pairs in layout.pair_lists(num_streams):
        for k, j in pairs:
            if j < used:
                coupling[(k, j)] = (rng.randint(-top, top - 1), rng.randint(-top, top - 1))
    order = list(range(num_streams))
    rng.shuffle(order)
    return layout.SubcarrierState(streams=streams, order=order, ill=rng.randint(0, 1),
                                  c_sh=rng.randint(0, 15), coupling=coupling)


def random_y(rng, num_rx, extreme=False):
    top = 1 << 15 if extreme or rng.random() < 0.5 else 1 << rng.randint(6, 14)
    if extreme and rng.random() < 0.3:
        return [(-(1 << 15), -(1 << 15))] * num_rx
    return [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]


def random_prior(rng, style=None):
    """A prior record with every slot filled, including slots the constellations leave unused."""
    style = style or rng.choice(["uniform", "rails", "small", "zero"])
    if style == "zero":
        return [[0] * MAX_SYM_BITS for _ in range(MAX_STREAMS)]
    if style == "rails":
        return [[rng.choice([-128, -127, 127, 0]) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]
    if style == "small":
        return [[rng.randint(-3, 3) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]
    return [[rng.randint(-128, 127) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]


def random_qam(rng, num_streams, invalid_chance=0.05):
    codes = []
    for _ in range(num_streams):
        codes.append(rng.choice([0, 6, 7]) if rng.random() < invalid_chance else rng.randint(1, 5))
    return codes


def random_tag(rng, qam, used):
    scale = rng.choice([16, 16, rng.randint(1, 255), 255, 1, 0])
    return pack_tag(qam, llr_scale=scale, num_streams=used, rec_llrs=rng.getrandbits(7), sc=rng.getrandbits(10),
                    sym=rng.getrandbits(12), pkt_id=rng.getrandbits(8), first=rng.getrandbits(1),
                    last=rng.getrandbits(1))


def tag_fields(tag):
    fields = {}
    low = 0
    for name, width in TAG_FIELDS:
        fields[name] = (tag >> low) & ((1 << width) - 1)
        low += width
    fields["qam"] = unpack_lanes(fields["qam"], QAM_W, MAX_STREAMS, signed=False)
    return fields


def slanted_prior(words, y, num_rx, num_streams, qam, magnitude, agree):
    """Priors of the hard decision that the estimate without priors would make, or of its bit inverse."""
    est, _, _ = model.linear_det_vector(words, np.array(y, dtype=np.int64), num_rx, num_streams)
    record = [[0] * MAX_SYM_BITS for _ in range(MAX_STREAMS)]
    for stream in range(num_streams):
        code = qam[stream]
        if code not in constellation.QAM_CODES:
            continue
        table = constellation.level_bits(code)
        bits = []
        for axis in range(2):
            bits += list(table[constellation.slice_levels(est[stream][axis] / 2**14, code)])
        for slot, bit in enumerate(bits):
            sign = 1 if (bit == 0) == agree else -1
            record[stream][slot] = sign * magnitude
    return record


def expected_halves(words, y, prior, tag, num_rx, num_streams):
    fields = tag_fields(tag)
    est, sinr, ill = model.linear_det_vector(
        words, np.array(y, dtype=np.int64), num_rx, num_streams,
        prior=np.array(prior[:num_streams], dtype=np.int64), qam=fields["qam"][:num_streams],
        tag_streams=fields["num_streams"], llr_scale=fields["llr_scale"])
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
    return halves, est, sinr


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
        self.sinr_max = 0
        self.sinr_zero = 0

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
        got_sinr = int(dut.est_sinr.value)
        if got_sinr != want["sinr"]:
            got = [ufloat_unpack(v) for v in unpack_lanes(got_sinr, UFLOAT_W, self.lanes, signed=False)]
            exp = [ufloat_unpack(v) for v in unpack_lanes(want["sinr"], UFLOAT_W, self.lanes, signed=False)]
            raise AssertionError(f"cycle {self.cycle} half {want['half']}: sinr {got} != {exp}")
        assert int(dut.est_ill.value) == want["ill"]
        assert int(dut.est_tag.value) == want["tag"]
        limit = (1 << (EST_W - 1)) - 1
        self.saturated += sum(abs(v) >= limit for v in unpack_lanes(got_est, EST_W, 2 * self.lanes))
        sinrs = unpack_lanes(got_sinr, UFLOAT_W, self.lanes, signed=False)
        self.sinr_max += sum(v == UFLOAT_MAX for v in sinrs)
        self.sinr_zero += sum(v == 0 for v in sinrs)
        self.checked += 1

    async def vector(self, words, y, tag, prior, check_first=True):
        """Both halves of one vector; check_first=False skips the check of the first cycle."""
        y_word = pack_lanes([pack_complex(r, i, IQ_W) for r, i in y], CPLX_W)
        prior_word = pack_lanes([v for row in prior for v in row], LLR_W)
        halves, est, sinr = expected_halves(words, y, prior, tag, self.num_rx, self.num_streams)
        for half, want in enumerate(halves):
            self.dut.det_valid.value = 1
            self.dut.det_half.value = half
            self.dut.det_y.value = y_word
            self.dut.det_state.value = words[half]
            self.dut.det_tag.value = tag
            self.dut.det_prior.value = prior_word
            self.expected.append(dict(want, cycle=self.cycle + LATENCY, tag=tag))
            await self.step()
        self.idle()
        return est, sinr

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.expected


def random_vector(rng, bench, extreme=False, style=None):
    used = rng.randint(1, bench.num_streams)
    qam = random_qam(rng, bench.num_streams)
    state = random_state(rng, bench.num_rx, bench.num_streams, used, extreme)
    words = layout.pack_words(state, bench.num_rx, bench.num_streams)
    y = random_y(rng, bench.num_rx, extreme)
    return words, y, random_tag(rng, qam, used), random_prior(rng, style)


async def traffic(dut, seed, count, gap_chance, extreme_chance):
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for _ in range(count):
        await bench.vector(*random_vector(rng, bench, rng.random() < extreme_chance))
        while rng.random() < gap_chance:
            await bench.step()
    await bench.drain()
    assert bench.checked == 2 * count
    return bench


# TESTS
@cocotb.test(**WATCHDOG)
async def full_rate(dut):
    """Back-to-back vectors with random priors at one per two cycles."""
    await traffic(dut, seed=3, count=400, gap_chance=0.0, extreme_chance=0.1)


@cocotb.test(**WATCHDOG)
async def gaps_and_extremes(dut):
    """Idle cycles between vectors, exponents and samples at the ends of their ranges."""
    bench = await traffic(dut, seed=5, count=300, gap_chance=0.4, extreme_chance=0.6)
    assert bench.saturated > 0, "no estimate reached saturation"
    assert bench.sinr_max > 0 and bench.sinr_zero > 0, "no SINR reached its limits"


@cocotb.test(**WATCHDOG)
async def zero_priors_equal_no_priors(dut):
    """A zero record gives x_bar = 0 and v = 1, so the estimates are those without cancellation."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for _ in range(120):
        words, y, tag, _ = random_vector(rng, bench, rng.random() < 0.2)
        prior = random_prior(rng, "zero")
        est, _ = await bench.vector(words, y, tag, prior)

        entry = layout.unpack_words(words, bench.num_rx, bench.num_streams)
        fields = model.state_arrays(entry, bench.num_streams)
        plain, _ = model.linear_det(fields["g"], fields["g_exp"], fields["bias"][:, 0], fields["bias"][:, 1],
                                    np.array(y, dtype=np.int64)[None, :, :])
        assert np.array_equal(est, plain)
        _, no_prior_sinr, _ = model.linear_det_vector(words, np.array(y, dtype=np.int64), bench.num_rx,
                                                      bench.num_streams)
        _, _, zero_sinr = expected_halves(words, y, prior, tag, bench.num_rx, bench.num_streams)
        assert zero_sinr == no_prior_sinr
    await bench.drain()
    assert bench.checked == 240


@cocotb.test(**WATCHDOG)
async def every_constellation(dut):
    """Every stream on one code, each code in turn, then the codes outside 1 to 5."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for code in [1, 2, 3, 4, 5, 0, 6, 7]:
        for _ in range(30):
            used = rng.randint(1, bench.num_streams)
            state = random_state(rng, bench.num_rx, bench.num_streams, used)
            words = layout.pack_words(state, bench.num_rx, bench.num_streams)
            tag = random_tag(rng, [code] * bench.num_streams, used)
            await bench.vector(words, random_y(rng, bench.num_rx), tag, random_prior(rng))
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def strong_priors(dut):
    """Large priors that agree with the decision without priors, that contradict it, and +-127."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for index in range(150):
        used = rng.randint(1, bench.num_streams)
        qam = random_qam(rng, bench.num_streams, invalid_chance=0.0)
        state = random_state(rng, bench.num_rx, bench.num_streams, used, extreme=index % 5 == 0)
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        y = random_y(rng, bench.num_rx)
        tag = random_tag(rng, qam, used)
        magnitude = 127 if index % 3 == 0 else rng.randint(48, 126)
        style = index % 3
        if style == 2:
            prior = random_prior(rng, "rails")
        else:
            prior = slanted_prior(words, y, bench.num_rx, bench.num_streams, qam, magnitude, agree=style == 0)
        await bench.vector(words, y, tag, prior)
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def coupling_shift_ends(dut):
    """c_sh of 0 and 15 with coupling mantissas at the ends of their range."""
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for index in range(80):
        used = bench.num_streams if index % 2 else rng.randint(1, bench.num_streams)
        state = random_state(rng, bench.num_rx, bench.num_streams, used)
        state.c_sh = 15 if index % 4 >= 2 else 0
        ends = [-512, 511, -511, 0]
        for pair in state.coupling:
            state.coupling[pair] = (rng.choice(ends), rng.choice(ends))
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        qam = random_qam(rng, bench.num_streams, invalid_chance=0.0)
        prior = random_prior(rng, rng.choice(["rails", "uniform"]))
        await bench.vector(words, random_y(rng, bench.num_rx), random_tag(rng, qam, used), prior)
    await bench.drain()


def has_gain(entry):
    return any(pair != (0, 0) for pair in entry.g)


def without_gain(rng, state, streams):
    """Zero G rows, N_k and coupling terms of streams, as a zero channel column leaves them, with a large bias."""
    for stream in streams:
        entry = state.streams[stream]
        entry.g = [(0, 0)] * len(entry.g)
        entry.noise = 0
        entry.bias = rng.choice([UFLOAT_MAX, ufloat_pack(rng.randint(1 << 15, (1 << 16) - 1), rng.randint(8, 30))])
    state.coupling = {pair: value for pair, value in state.coupling.items() if not set(pair) & set(streams)}


@cocotb.test(**WATCHDOG)
async def sinr_limits(dut):
    """N_k = 0 with V = 0 gives the largest SINR, a zero bias gives zero SINR and estimate, and a zero G row
    gives zero SINR beside its V = 0 and large bias."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for index in range(60):
        used = bench.num_streams
        qam = random_qam(rng, bench.num_streams, invalid_chance=0.0)
        state = random_state(rng, bench.num_rx, bench.num_streams, used)
        assert all(has_gain(entry) for entry in state.streams)
        for entry in state.streams:
            entry.noise = 0
        case = index % 3
        if case == 0:
            state.coupling = {}
            prior = random_prior(rng)
        elif case == 1:
            # Full-confidence priors at an LLR scale of 1.0 give v = 0 exactly.
            prior = [[rng.choice([-127, 127]) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]
        else:
            prior = random_prior(rng)
            zeroed = rng.randrange(used)
            state.streams[zeroed].bias = ufloat_pack(0, rng.randint(-32, 31))
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        tag = pack_tag(qam, llr_scale=16, num_streams=used, pkt_id=index)
        est, sinr = await bench.vector(words, random_y(rng, bench.num_rx), tag, prior)
        if case < 2:
            assert all(value == UFLOAT_MAX for value in sinr if value != 0), "V is not zero"
        else:
            assert sinr[zeroed] == 0 and not np.any(est[zeroed])

    # zero G rows: one stream as from a zero column, or every stream as from a zero channel, with
    # and without priors, beside streams with gain whose V is zero in every second vector
    for index in range(60):
        used = bench.num_streams
        qam = random_qam(rng, bench.num_streams, invalid_chance=0.0)
        state = random_state(rng, bench.num_rx, bench.num_streams, used)
        quiet = index % 2 == 0
        if quiet:
            state.coupling = {}
            for entry in state.streams:
                entry.noise = 0
        zeroed = list(range(used)) if index % 5 == 4 else [rng.randrange(used)]
        without_gain(rng, state, zeroed)
        style = index % 3
        if style == 0:
            prior = random_prior(rng, "zero")
        elif style == 1:
            prior = random_prior(rng, "uniform")
        else:
            prior = [[rng.choice([-127, 127]) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        tag = pack_tag(qam, llr_scale=16, num_streams=used, pkt_id=index)
        _, sinr = await bench.vector(words, random_y(rng, bench.num_rx), tag, prior)
        assert all(sinr[stream] == 0 for stream in zeroed)
        if quiet:
            assert all(sinr[k] == UFLOAT_MAX for k in range(used) if k not in zeroed and state.streams[k].bias)
    await bench.drain()
    assert bench.sinr_max > 0 and bench.sinr_zero > 0


# E_T - E_N of the lanes that carry both terms, around the equal exponents and the 18-bit mantissas
TERM_GAPS = [0, 0, 1, -1, 2, -2, 16, -16, 17, -17, 18, -18, 19, -19, 25, -25, 40, -40]


def interference_sums(state, prior, qam, num_streams):
    """T of every stream from the coupling mantissas and the soft variances of the prior record."""
    coupling = layout.coupling_matrix(state.coupling, num_streams)
    power = coupling[..., 0] ** 2 + coupling[..., 1] ** 2
    _, variance = soft_sym.soft_symbols(np.array(prior[:num_streams], dtype=np.int64), qam, num_streams, 16)
    return [int(total) for total in (power * variance[None, :]).sum(axis=-1)]


def bitlen(value):
    return int(value).bit_length()


def interference_exp(total, bias_exp, c_sh):
    return bitlen(total) + 2 * bias_exp - 2 * c_sh - 33


def float_sinr(total, c_sh, bias, noise):
    """mu^2 / V in float64, with N_k taken back from the stored noise, infinite for V = 0."""
    bias_mant, bias_exp = ufloat_unpack(bias)
    noise_mant, noise_exp = ufloat_unpack(noise)
    beta = bias_mant * 2.0 ** (bias_exp - 15)
    v = total * 2.0 ** (-34 - 2 * c_sh) + noise_mant * 2.0 ** (noise_exp - 15) / 4.0 ** (bias_exp + 1)
    return np.inf if v == 0 else 1.0 / (beta * beta * v)


def random_mant(rng):
    return rng.choice([1 << 15, (1 << 16) - 1, rng.randint(1 << 15, (1 << 16) - 1)])


def place_terms(rng, total, c_sh, gap):
    """bias and noise of a lane with T = total whose exponents differ by gap, or None."""
    for _ in range(40):
        noise_exp = rng.randint(-32, 31)
        bias_exp = (noise_exp + gap - bitlen(total) + 2 * c_sh + 33) // 2
        if not -32 <= bias_exp <= 31:
            continue
        noise_exp = interference_exp(total, bias_exp, c_sh) - gap
        if -32 <= noise_exp <= 31:
            return ufloat_pack(random_mant(rng), bias_exp), ufloat_pack(random_mant(rng), noise_exp)
    return None


@cocotb.test(**WATCHDOG)
async def stored_noise_range(dut):
    """Stored noise and bias exponents across their ranges: tiny N_k on a large b_e, T alone, the noise alone,
    both terms at exponent gaps around 0, 17 and 18 and beyond, and SINRs past both ends of ufloat_t, bit for
    bit and against float64."""
    rng = random.Random(29)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    num_streams = bench.num_streams
    gaps = set()
    inside = above = below = 0
    for index in range(240):
        case = ["both", "weak", "interference", "noise", "limits", "both"][index % 6]
        qam = random_qam(rng, num_streams, invalid_chance=0.0)
        state = random_state(rng, bench.num_rx, num_streams, num_streams)
        if case in ("both", "interference") and index % 4 == 0:
            # T below 2^17, so t_T is a left shift of T
            for pair in state.coupling:
                state.coupling[pair] = (rng.choice([-2, -1, 0, 1]), rng.choice([-1, 0, 1]))
        if case == "limits":
            state.c_sh = 0
            for pair in state.coupling:
                state.coupling[pair] = (rng.choice([-512, 511]), rng.choice([-512, 511]))
        prior = random_prior(rng, rng.choice(["zero", "small", "uniform"]))
        if case in ("weak", "noise"):
            if index % 2:
                state.coupling = {}
            else:
                # Full-confidence priors at an LLR scale of 1.0 give v = 0 exactly.
                prior = [[rng.choice([-127, 127]) for _ in range(MAX_SYM_BITS)] for _ in range(MAX_STREAMS)]
        sums = interference_sums(state, prior, qam, num_streams)

        for k, entry in enumerate(state.streams):
            if case == "both" and sums[k]:
                gap = rng.choice(TERM_GAPS)
                placed = place_terms(rng, sums[k], state.c_sh, gap)
                if placed:
                    entry.bias, entry.noise = placed
                    gaps.add(gap)
                    continue
            if case == "weak":
                # beta_k^2 N_k of a weak stream with the regularization floor binding, N_k down to 2^-110
                entry.bias = ufloat_pack(random_mant(rng), rng.randint(14, 31))
                entry.noise = ufloat_pack(random_mant(rng), rng.randint(-32, 8))
            elif case == "interference":
                entry.bias = ufloat_pack(random_mant(rng), rng.randint(-32, 31))
                entry.noise = 0
            elif case == "limits":
                # b_e = -32 beside no noise is past the largest ufloat_t, b_e = 31 beside a large T
                # below the smallest
                high = (k + index // 6) % 2 == 0
                entry.bias = ufloat_pack(random_mant(rng), -32 if high else 31)
                entry.noise = 0 if high else ufloat_pack(random_mant(rng), rng.randint(-32, 31))
            else:
                entry.bias = ufloat_pack(random_mant(rng), rng.randint(-32, 31))
                entry.noise = ufloat_pack(random_mant(rng), rng.randint(-32, 31))

        words = layout.pack_words(state, bench.num_rx, num_streams)
        tag = pack_tag(qam, llr_scale=16, num_streams=num_streams, pkt_id=index)
        _, sinr = await bench.vector(words, random_y(rng, bench.num_rx), tag, prior)

        for k, entry in enumerate(state.streams):
            if not has_gain(entry):
                continue
            want = float_sinr(sums[k], state.c_sh, entry.bias, entry.noise)
            got = ufloat_value(*ufloat_unpack(sinr[k]))
            if want > 2.0**32.01:
                assert sinr[k] == UFLOAT_MAX, f"vector {index} stream {k}: {got} for float64 {want}"
                above += 1
            elif want < 2.0**-32.01:
                assert sinr[k] == 0, f"vector {index} stream {k}: {got} for float64 {want}"
                below += 1
            elif 2.0**-31.99 < want < 2.0**31.99:
                assert abs(got / want - 1) < 2.0**-12, f"vector {index} stream {k}: {got} for float64 {want}"
                inside += 1
    await bench.drain()
    dut._log.info(f"float64 SINRs: {inside} inside ufloat_t, {above} above, {below} below")
    assert gaps == set(TERM_GAPS), f"gaps not reached: {set(TERM_GAPS) - gaps}"
    assert inside > 0 and above > 0 and below > 0


@cocotb.test(**WATCHDOG)
async def ill_follows_word_one(dut):
    """The ill bit of word 1 reaches both halves, with word 0's bit at that position set."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    position = layout.ill_bit(bench.num_rx, bench.num_streams)
    for index in range(40):
        used = rng.randint(1, bench.num_streams)
        state = random_state(rng, bench.num_rx, bench.num_streams, used)
        state.ill = index % 2
        words = layout.pack_words(state, bench.num_rx, bench.num_streams)
        decoy = words[0] | ((1 - state.ill) << position)
        qam = random_qam(rng, bench.num_streams)
        await bench.vector([decoy, words[1]], random_y(rng, bench.num_rx), random_tag(rng, qam, used),
                           random_prior(rng))
    await bench.drain()


@cocotb.test(**WATCHDOG)
async def reset_under_traffic(dut):
    """Reset with vectors in flight drops them, and vectors from the first cycle after reset are exact."""
    rng = random.Random(9)
    bench = Bench(dut)
    await bench.start()
    await bench.vector(*random_vector(rng, bench))
    for _ in range(3):
        await bench.vector(*random_vector(rng, bench))
    dut.rst_n.value = 0
    bench.expected.clear()
    await bench.step()
    dut.rst_n.value = 1
    for _ in range(3):
        await bench.vector(*random_vector(rng, bench))
    await bench.drain()
    assert bench.checked == 6


@pytest.mark.parametrize("num_rx, num_streams", [(8, 8), (4, 4), (2, 2)])
def test_linear_det(num_rx, num_streams):
    run(f"linear_det_{num_rx}x{num_streams}", "gmd_linear_det_tb", SOURCES, "test_linear_det",
        Path(__file__).parent, parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams},
        plusargs=(f"+num_rx={num_rx}", f"+num_streams={num_streams}"))
