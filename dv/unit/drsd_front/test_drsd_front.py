import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import channels, drsd, drsd_pair, packet  # noqa: E402
from gmd_model.descriptor import LARGE, SMALL, Descriptor  # noqa: E402
from gmd_model.formats import CPLX_W, IQ_W, LLR_W, MODE_DRSD, pack_complex, pack_lanes  # noqa: E402
from unit.drsd_front.rot_fields import PRIOR_SLOTS, pack_rot, unpack_rot  # noqa: E402
from unit.llr_assembler.tags import TAG_FIELDS, pack_fields  # noqa: E402

PRIOR_REC_STREAMS = 8
PRIOR_REC_SLOTS = 10
TAG_SCALE_LSB = 7

# Half 0 of a vector to rotation 0 on the output. Rotation r follows r cycles later, or 4r cycles
# later in a pair vector.
LATENCY = 35
PAIR_STEP = 4
PAIR_PERIOD = 8
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_rot_if.sv",
    "rtl/units/gmd_lindet_round.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/drsd/gmd_drsd_front_mf.sv",
    "rtl/units/drsd/gmd_drsd_front_rot.sv",
    "rtl/units/drsd/gmd_drsd_front.sv",
    "dv/checkers/gmd_drsd_front_chk.sv",
    "dv/unit/drsd_front/gmd_drsd_front_tb.sv",
]
Z_MAX = (1 << 25) - 1


def build_of(num_rx):
    return LARGE if num_rx == 8 else SMALL


# STIMULUS
def random_qam(rng, num_streams):
    """Codes 1 to 3 on the used streams, anything on the others."""
    return [rng.randint(1, 3) if s < num_streams else rng.randint(0, 7) for s in range(8)]


def random_tag(rng, num_streams, qam, pair=0):
    values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
    values.update(num_streams=num_streams, qam=qam, erasure=0, pair=pair)
    return pack_fields(TAG_FIELDS, values)


def rotation_count(num_streams, pair):
    return drsd_pair.pair_rotations(num_streams) if pair else num_streams


def random_ufloat(rng, exp_range):
    return rng.randint(1 << 15, (1 << 16) - 1), rng.randint(*exp_range)


def random_rotation(rng, num_streams, extreme):
    perm = list(range(4))
    rng.shuffle(perm)
    r_exp = rng.randint(-32, 31) if extreme else rng.randint(-6, 2)
    top = 1 << (drsd.R_MANT_W - 1)
    diag_bits = [rng.choice([0, 1, 2, 9, 20]) if extreme else rng.randint(12, 20) for _ in range(4)]
    return {"perm": perm, "r_exp": r_exp,
            "r_diag": [rng.choice([1 << (bits - 1), rng.getrandbits(bits)]) if bits else 0 for bits in diag_bits],
            "r_off": [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(6)]}


def random_fields_state(rng, num_rx, num_streams, extreme=False):
    """State words from random fields, with junk in the rows of unused streams."""
    top = 1 << 15 if extreme or rng.random() < 0.5 else 1 << rng.randint(4, 14)
    hw_mant = [[(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]
               for _ in range(4)]
    hw_exp = [rng.choice([0, -15]) if extreme else rng.randint(-15, 0) for _ in range(4)]
    rots = [random_rotation(rng, num_streams, extreme) for _ in range(4)]
    e = rng.choice([0, 15]) if extreme else rng.randint(0, 15)
    lambda_d = rng.getrandbits(rng.choice([38, 30, 20, 8]))
    lambda_inv = random_ufloat(rng, (-32, 31))
    return drsd.pack_state(hw_mant, hw_exp, rots, e, lambda_d, lambda_inv, rng.randint(0, 1), num_rx)


def channel_vectors(name, num_rx, num_streams, qam, num_sc, snr_db, rho=0.0, pair=0):
    """(words, y) of every vector of a random packet preprocessed by the model."""
    link = channels.make_link(name, num_rx, num_streams, qam[:num_streams], num_sc, 2, snr_db, rho=rho)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=num_rx, qam=qam[:num_streams],
                      num_sc=num_sc, num_sym=2, mode=MODE_DRSD, pair=pair)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build_of(num_rx))
    return [(pre.words[sc], [tuple(map(int, v)) for v in link.y_port[sym][sc]])
            for sym in range(2) for sc in range(num_sc)]


def random_y(rng, num_rx, extreme=False):
    if extreme and rng.random() < 0.3:
        return [(-(1 << 15), -(1 << 15))] * num_rx
    top = 1 << 15 if extreme or rng.random() < 0.5 else 1 << rng.randint(6, 14)
    return [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in range(num_rx)]


def prior_scale(lambda_d, tag):
    """f of the vector; a scale of 0, which no pass with PRIOR has, gives 0."""
    llr_scale = (tag >> TAG_SCALE_LSB) & 0xFF
    return drsd.prior_factor(lambda_d, llr_scale) if llr_scale else 0


def expected_rotations(words, y, num_rx, num_streams, qam, tag, prior, pair=0):
    state = drsd.unpack_state(words[0], words[1], num_rx)
    scale = prior_scale(state["lambda_d"], tag)
    count = rotation_count(num_streams, pair)
    rotations = drsd_pair.front_pair(state, y, qam, num_streams) if pair else drsd.front(state, y, qam, num_streams)
    assert len(rotations) == count
    out = []
    for rot, entry in enumerate(rotations):
        layer_prior = []
        for i in range(drsd.LAYERS):
            row = prior[entry["perm"][i]][:PRIOR_SLOTS] if entry["layer_used"][i] else [0] * PRIOR_SLOTS
            layer_prior += row
        out.append(pack_rot({
            "prior": layer_prior, "prior_scale": scale,
            "ill": state["ill"], "lambda_inv": state["lambda_inv"], "mu": entry["mu"],
            "rho": entry["rho"], "s": entry["s"], "g": entry["g"], "z": entry["z"],
            "layer_qam": entry["layer_qam"], "layer_used": [int(u) for u in entry["layer_used"]],
            "last_rot": int(rot == count - 1), "rot": rot, "perm": entry["perm"]}))
    return out


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_rx = int(cocotb.plusargs["num_rx"])
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.saturated = 0
        self.last_half0 = -100
        self.last_pair = None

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
        self.dut.det_prior.value = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.rot_valid.value)
        due = self.expected and self.expected[0]["cycle"] == self.cycle
        assert valid == bool(due), f"cycle {self.cycle}: rot_valid {valid}, expected {bool(due)}"
        if not valid:
            return
        want = self.expected.popleft()
        got = int(dut.rot_rot.value)
        if got != want["rot"]:
            got_fields, want_fields = unpack_rot(got), unpack_rot(want["rot"])
            diff = {k: (got_fields[k], want_fields[k]) for k in got_fields if got_fields[k] != want_fields[k]}
            raise AssertionError(f"cycle {self.cycle}: rotation fields differ (got, expected): {diff}")
        assert int(dut.rot_tag.value) == want["tag"], f"cycle {self.cycle}: tag"
        z = unpack_rot(got)["z"]
        self.saturated += any(abs(part) >= Z_MAX for pair in z for part in pair)
        self.checked += 1

    async def vector(self, words, y, num_streams, qam, tag, prior=None, pair=0):
        """Drive one vector; the caller keeps at least 4 cycles between half-0 cycles, 8 after a
        pair vector, and drains the front end before a change of form.

        prior: the prior record as 8 streams of 10 slots, zero when left out.
        """
        assert self.cycle - self.last_half0 >= (PAIR_PERIOD if self.last_pair else 4)
        assert self.last_pair in (None, pair) or not self.expected, "change of form before the drain"
        self.last_half0 = self.cycle
        self.last_pair = pair
        y_word = pack_lanes([pack_complex(r, i, IQ_W) for r, i in y], CPLX_W)
        prior = prior or [[0] * PRIOR_REC_SLOTS for _ in range(PRIOR_REC_STREAMS)]
        step = PAIR_STEP if pair else 1
        rotations = expected_rotations(words, y, self.num_rx, num_streams, qam, tag, prior, pair)
        for rot, want in enumerate(rotations):
            self.expected.append({"cycle": self.cycle + LATENCY + step * rot, "rot": want, "tag": tag})
        self.expected = deque(sorted(self.expected, key=lambda entry: entry["cycle"]))
        for half in range(2):
            self.dut.det_valid.value = 1
            self.dut.det_half.value = half
            self.dut.det_y.value = y_word
            self.dut.det_state.value = words[half]
            self.dut.det_tag.value = tag
            self.dut.det_prior.value = pack_lanes([v for row in prior for v in row], LLR_W)
            await self.step()
        self.idle()

    async def gap(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        await self.gap(LATENCY + PAIR_STEP + 6)
        assert not self.expected

    async def settle(self):
        """Wait until every expected rotation has come out."""
        while self.expected:
            await self.step()


async def random_traffic(bench, rng, count, gap_chance, extreme_chance, streams=(1, 2, 3, 4), pair=0,
                         prior_chance=0.0):
    """Random-field vectors of one form at its full rate plus random gaps; returns the number of
    rotations they produce."""
    rotations = 0
    for _ in range(count):
        num_streams = rng.choice(streams)
        qam = random_qam(rng, num_streams)
        extreme = rng.random() < extreme_chance
        words = random_fields_state(rng, bench.num_rx, num_streams, extreme)
        prior = random_prior(rng) if prior_chance and rng.random() < prior_chance else None
        await bench.vector(words, random_y(rng, bench.num_rx, extreme), num_streams, qam,
                           random_tag(rng, num_streams, qam, pair), prior, pair)
        rotations += rotation_count(num_streams, pair)
        await bench.gap(PAIR_PERIOD - 2 if pair else 2)
        while rng.random() < gap_chance:
            await bench.step()
    return rotations


# TESTS
@cocotb.test(**WATCHDOG)
async def channels_full_rate(dut):
    """Preprocessed random channels of 1 to 4 streams, mixed constellations, one vector per 4 cycles."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    total = 0
    for index, (num_streams, snr_db, rho) in enumerate([(4, 30.0, 0.0), (3, 20.0, 0.7), (2, 35.0, 0.0),
                                                          (1, 15.0, 0.0), (4, 10.0, 0.7)]):
        qam = random_qam(rng, num_streams)
        vectors = channel_vectors(f"drsd front {index}", bench.num_rx, num_streams, qam, 12, snr_db, rho)
        for words, y in vectors:
            await bench.vector(words, y, num_streams, qam, random_tag(rng, num_streams, qam))
            await bench.gap(2)
            total += num_streams
    await bench.drain()
    assert bench.checked == total


@cocotb.test(**WATCHDOG)
async def random_fields_full_rate(dut):
    """Random state fields back to back at one vector per 4 cycles."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    rotations = await random_traffic(bench, rng, 300, gap_chance=0.0, extreme_chance=0.1)
    await bench.drain()
    assert bench.checked == rotations


@cocotb.test(**WATCHDOG)
async def gaps_and_extremes(dut):
    """Random gaps, block exponents and samples at the ends of their ranges; b and z saturate."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    rotations = await random_traffic(bench, rng, 300, gap_chance=0.5, extreme_chance=0.7)
    await bench.drain()
    assert bench.checked == rotations
    assert bench.saturated > 0, "no z reached saturation"


@cocotb.test(**WATCHDOG)
async def saturated_matched_filter(dut):
    """Full-scale rows and samples at e = 15 drive b to both rails."""
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    seen = set()
    for index in range(40):
        num_streams = 4
        qam = random_qam(rng, num_streams)
        sign = 1 if index % 2 else -1
        hw_mant = [[(sign * 32767, -sign * 32768)] * bench.num_rx for _ in range(4)]
        rots = [random_rotation(rng, num_streams, False) for _ in range(4)]
        words = drsd.pack_state(hw_mant, [0] * 4, rots, 15, rng.getrandbits(30), (1 << 15, 0), 0,
                                bench.num_rx)
        y = [(32767, 32767)] * bench.num_rx
        state = drsd.unpack_state(*words, bench.num_rx)
        seen.update(part for pair in drsd.matched_filter(state, y, num_streams) for part in pair)
        await bench.vector(words, y, num_streams, qam, random_tag(rng, num_streams, qam))
        await bench.gap(2)
    await bench.drain()
    b_max = (1 << (drsd.SUB_W - 1)) - 1
    assert {b_max, -b_max - 1} <= seen, "b did not reach both rails"


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset with rotations in flight drops them, and a vector in the first cycle after reset is exact."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for cut in (3, 17, 33):
        await random_traffic(bench, rng, 6, gap_chance=0.0, extreme_chance=0.0)
        await bench.gap(cut % 7)
        dut.rst_n.value = 0
        bench.expected = deque(e for e in bench.expected if e["cycle"] <= bench.cycle)
        await bench.step()
        dut.rst_n.value = 1
        bench.last_half0 = -100
        bench.last_pair = None
        await random_traffic(bench, rng, 3, gap_chance=0.0, extreme_chance=0.0)
        await bench.drain()
    assert bench.checked > 0


def random_prior(rng):
    """A prior record with every slot filled, including those no DRSD record uses."""
    style = rng.choice(["uniform", "rails", "small"])
    record = []
    for _ in range(PRIOR_REC_STREAMS):
        if style == "rails":
            record.append([rng.choice([-127, 127, 0]) for _ in range(PRIOR_REC_SLOTS)])
        elif style == "small":
            record.append([rng.randint(-3, 3) for _ in range(PRIOR_REC_SLOTS)])
        else:
            record.append([rng.randint(-127, 127) for _ in range(PRIOR_REC_SLOTS)])
    return record


@cocotb.test(**WATCHDOG)
async def priors_in_layer_order(dut):
    """Random prior records with channels and random fields, gaps between vectors and scales 1 to 255.

    Each rotation must carry its own vector's priors in layer order, zero on unused layers, and
    f = lambda_D R_ls.
    """
    rng = random.Random(29)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    total = 0
    for index, num_streams in enumerate([4, 3, 2, 1, 4]):
        qam = random_qam(rng, num_streams)
        vectors = channel_vectors(f"drsd front prior {index}", bench.num_rx, num_streams, qam, 8, 25.0, 0.0)
        for words, y in vectors:
            tag = random_tag(rng, num_streams, qam)
            await bench.vector(words, y, num_streams, qam, tag, random_prior(rng))
            await bench.gap(rng.choice([2, 2, 2, 3, 9]))
            total += num_streams
    for _ in range(150):
        num_streams = rng.randint(1, 4)
        qam = random_qam(rng, num_streams)
        words = random_fields_state(rng, bench.num_rx, num_streams, rng.random() < 0.3)
        tag = random_tag(rng, num_streams, qam)
        if rng.random() < 0.5:
            scale = rng.choice([1, 16, 255])
            tag = (tag & ~(0xFF << TAG_SCALE_LSB)) | (scale << TAG_SCALE_LSB)
        await bench.vector(words, random_y(rng, bench.num_rx), num_streams, qam, tag, random_prior(rng))
        await bench.gap(2)
        total += num_streams
    await bench.drain()
    assert bench.checked == total


# PAIR FORM
@cocotb.test(**WATCHDOG)
async def pair_channels_full_rate(dut):
    """Pair packets of 2 to 4 streams preprocessed by the model, one vector every 8 cycles."""
    rng = random.Random(37)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    total = 0
    for index, (num_streams, snr_db, rho) in enumerate([(4, 30.0, 0.0), (3, 20.0, 0.7), (2, 35.0, 0.0),
                                                          (4, 10.0, 0.7), (3, 25.0, 0.0)]):
        qam = random_qam(rng, num_streams)
        vectors = channel_vectors(f"drsd front pair {index}", bench.num_rx, num_streams, qam, 12, snr_db, rho,
                                  pair=1)
        for words, y in vectors:
            prior = random_prior(rng) if index % 2 else None
            await bench.vector(words, y, num_streams, qam, random_tag(rng, num_streams, qam, 1), prior, 1)
            await bench.gap(PAIR_PERIOD - 2)
            total += rotation_count(num_streams, 1)
    await bench.drain()
    assert bench.checked == total


@cocotb.test(**WATCHDOG)
async def pair_random_fields_full_rate(dut):
    """Pair vectors of 2 to 4 streams from random state fields, one every 8 cycles, half with priors.

    Rotations the vector does not make hold junk in the state and must not come out.
    """
    rng = random.Random(41)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    rotations = await random_traffic(bench, rng, 300, gap_chance=0.0, extreme_chance=0.1, streams=(2, 3, 4),
                                     pair=1, prior_chance=0.5)
    await bench.drain()
    assert bench.checked == rotations


@cocotb.test(**WATCHDOG)
async def pair_gaps_and_extremes(dut):
    """Pair vectors with random gaps past the 8-cycle period and extreme fields."""
    rng = random.Random(43)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    rotations = await random_traffic(bench, rng, 200, gap_chance=0.5, extreme_chance=0.7, streams=(2, 3, 4),
                                     pair=1, prior_chance=0.3)
    await bench.drain()
    assert bench.checked == rotations
    assert bench.saturated > 0, "no z reached saturation"


@cocotb.test(**WATCHDOG)
async def form_changes(dut):
    """Runs of one-stream vectors every 4 cycles and pair vectors every 8 cycles, each run started
    0 to 3 cycles after the front end has drained the other form."""
    rng = random.Random(47)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    rotations = 0
    changes = 0
    pair = rng.randint(0, 1)
    for _ in range(40):
        streams = (2, 3, 4) if pair else (1, 2, 3, 4)
        rotations += await random_traffic(bench, rng, rng.randint(1, 10), gap_chance=0.1, extreme_chance=0.1,
                                          streams=streams, pair=pair, prior_chance=0.3)
        await bench.settle()
        await bench.gap(rng.randint(0, 3))
        pair ^= 1
        changes += 1
    await bench.drain()
    assert bench.checked == rotations
    assert changes == 40


@cocotb.test(**WATCHDOG)
async def pair_reset_in_traffic(dut):
    """Reset with pair rotations in flight, between a vector's two rotations included."""
    rng = random.Random(53)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    for cut in (1, 5, 28, 29, 30):
        await random_traffic(bench, rng, 5, gap_chance=0.0, extreme_chance=0.0, streams=(3, 4), pair=1)
        await bench.gap(cut)
        dut.rst_n.value = 0
        bench.expected = deque(e for e in bench.expected if e["cycle"] <= bench.cycle)
        await bench.step()
        dut.rst_n.value = 1
        bench.last_half0 = -100
        bench.last_pair = None
        await random_traffic(bench, rng, 3, gap_chance=0.0, extreme_chance=0.0, streams=(2, 3, 4), pair=1)
        await bench.drain()
    assert bench.checked > 0


@pytest.mark.parametrize("num_rx", [8, 4])
def test_drsd_front(num_rx):
    run(f"drsd_front_{num_rx}", "gmd_drsd_front_tb", SOURCES, "test_drsd_front", Path(__file__).parent,
        parameters={"NUM_RX": num_rx}, plusargs=(f"+num_rx={num_rx}",))
