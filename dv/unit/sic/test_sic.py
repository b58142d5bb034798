import random
from collections import Counter, deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.runner import lib_files, run
from common.watchdog import WATCHDOG
from unit.llr_assembler.tags import TAG_FIELDS, pack_fields
from unit.sic.rot_bus import (D_W, DP_W, F_W, MAX_CANDS, MU_W, PAIR_SLICES, PRIOR_SLOTS, cand_words, perm_word,
                              rot_word, slot_word, split_slices)

from gmd_model import channels, drsd, drsd_pair, packet  # noqa: E402  (path set up by rot_bus)
from gmd_model.descriptor import LARGE, Descriptor  # noqa: E402
from gmd_model.formats import ufloat_pack, unpack_lanes  # noqa: E402

LATENCY = 17
E_MAX = (1 << (drsd.E_W - 1)) - 1
COEF_MAX = (1 << (drsd.COEF_W - 1)) - 1
Z_MAX = (1 << (drsd.Z_W - 1)) - 1
LAMBDA_MAX = (1 << drsd.LAMBDA_W) - 1

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    *lib_files(),
    "rtl/units/drsd/gmd_sic_pkg.sv",
    "rtl/if/gmd_cand_if.sv",
    "rtl/if/gmd_metric_if.sv",
    "rtl/units/drsd/gmd_sic_layer.sv",
    "rtl/units/drsd/gmd_sic_lane.sv",
    "rtl/units/drsd/gmd_sic_coef.sv",
    "rtl/units/drsd/gmd_sic_array.sv",
    "dv/checkers/gmd_sic_array_chk.sv",
    "dv/unit/sic/gmd_sic_array_tb.sv",
]


# STIMULUS
def random_tag(rng, num_streams, qam, counter_hyp, pair=0, **fields):
    values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
    values.update(num_streams=num_streams, qam=list(qam) + [0] * (8 - len(qam)),
                  counter_hyp=counter_hyp, erasure=0, pair=pair, **fields)
    return pack_fields(TAG_FIELDS, values)


def random_points(rng, count=MAX_CANDS):
    return [(rng.randrange(-8, 8), rng.randrange(-8, 8)) for _ in range(count)]


class Rotation:
    """One rotation on the candidate bus and the model's metric of every candidate.

    prior, per layer in layer order, holds the layer's stream's priors in record order (slots
    past 2c may hold junk), and prior_scale is f. The expected metrics are then D'.

    With seconds, a slice of a pair rotation: cands go to layer 3 and seconds to layer 2, and the
    metrics are those of drsd_pair.pair_lane.
    """

    def __init__(self, rng, rot, index, last_rot, lambda_inv, ill, tag, cands, prior=None, prior_scale=0,
                 seconds=None, slice_index=0, last_slice=1):
        self.rot = rot
        self.index = index
        self.last_rot = int(last_rot)
        self.lambda_inv = lambda_inv
        self.ill = ill
        self.tag = tag
        self.cands = list(cands)
        self.pair = seconds is not None
        self.seconds = list(seconds) if self.pair else [(0, 0)] * len(self.cands)
        self.slice = slice_index
        self.last_slice = int(last_slice)
        assert len(self.cands) <= MAX_CANDS and (self.pair or self.cands)
        self.word = rot_word(rot, index, last_rot, lambda_inv, ill, prior, prior_scale)
        self.prior_word = slot_word(prior[drsd.LAYERS - 1]) if prior else 0
        self.prior2_word = slot_word(prior[drsd.LAYERS - 2]) if prior and self.pair else 0
        self.qam2 = rot["layer_qam"][drsd.LAYERS - 2] if self.pair else 0
        self.perm_word = perm_word(rot.get("perm", range(drsd.LAYERS)))
        self.cand_valid, self.cand_word = cand_words(self.cands, random_points(rng))
        # Outside pair mode the second candidates must be zero, in pair mode junk past the valid ones.
        filler = random_points(rng) if self.pair else [(0, 0)] * MAX_CANDS
        _, self.cand2_word = cand_words(self.seconds, filler)
        self.metrics = []
        self.saturated = 0
        self.a_saturated = 0
        tables = None
        if prior:
            tables = []
            for i in range(drsd.LAYERS):
                code = rot["layer_qam"][i]
                terms = [drsd.prior_term(value, prior_scale) for value in prior[i][:2 * code]]
                self.a_saturated += sum(1 for value in prior[i][:2 * code]
                                        if drsd.rnd(value * prior_scale, 24) != drsd.prior_term(value, prior_scale))
                tables.append(drsd.level_tables(terms, code) if rot["layer_used"][i] else None)
        for point, second in zip(self.cands, self.seconds):
            metric, levels = drsd_pair.pair_lane(rot, point, second) if self.pair else drsd.lane(rot, point)
            assert -(1 << (D_W - 1)) <= metric < 1 << (D_W - 1), f"D {metric} outside 40 bits"
            if tables is not None:
                metric = drsd.prior_metric(metric, levels, tables, rot["layer_qam"])
            self.metrics.append(metric)
            self.saturated += error_saturates(rot, levels)


def error_saturates(rot, levels):
    """True when some used layer's e passed the 24-bit range for these levels."""
    for i in range(drsd.LAYERS):
        if not rot["layer_used"][i]:
            continue
        t_re, t_im = rot["z"][i]
        for j in range(i + 1, drsd.LAYERS):
            rho_re, rho_im = rot["rho"][drsd.PAIR_INDEX[(i, j)]]
            t_re -= rho_re * levels[j][0] - rho_im * levels[j][1]
            t_im -= rho_re * levels[j][1] + rho_im * levels[j][0]
        for t, level in ((t_re, levels[i][0]), (t_im, levels[i][1])):
            if abs(t - rot["g"][i] * level) > E_MAX:
                return True
    return False


def front_vectors(rng, name, num_streams, qam, counter_hyp, num_sc=4, num_sym=2, snr_db=20.0,
                  rho=0.0):
    """Rotations of every vector of a random DRSD packet, from the model's front end."""
    link = channels.make_link(name, 4, num_streams, qam, num_sc, num_sym, snr_db, rho=rho)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=4, qam=list(link.qam),
                      num_sc=num_sc, num_sym=num_sym, mode=1, counter_hyp=counter_hyp)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    vectors = []
    for sym in range(num_sym):
        for sc in range(num_sc):
            state = drsd.unpack_state(*pre.words[sc], LARGE.num_rx)
            y = np.zeros((LARGE.num_rx, 2), dtype=np.int64)
            y[:4] = link.y_port[sym, sc]
            tag = random_tag(rng, num_streams, qam, counter_hyp)
            rots = drsd.front(state, y, desc.qam, num_streams)
            vector = []
            for index, rot in enumerate(rots):
                cands = drsd.candidates(rot["z"][3], rot["g"][3], rot["layer_qam"][3], counter_hyp)
                vector.append(Rotation(rng, rot, index, index == num_streams - 1, state["lambda_inv"],
                                       state["ill"], tag, cands))
            vectors.append(vector)
    return vectors


def limit_value(rng, top, style):
    if style == "rail":
        return rng.choice([-top - 1, top, -top, top - 1, 0])
    if style == "large":
        return rng.choice([-1, 1]) * rng.randint(top // 4, top)
    if style == "small":
        return rng.randint(-(top >> 5), top >> 5)
    return rng.randint(-top - 1, top)


def random_rotation(rng, style):
    """Coefficients anywhere in their formats, mu up to what lambda_D x Q_c can give."""
    count = rng.randint(1, 4)
    if rng.random() < 0.3:
        used = [rng.random() < 0.5 for _ in range(3)] + [rng.random() < 0.9]
    else:
        used = [i >= drsd.LAYERS - count for i in range(drsd.LAYERS)]
    codes = [rng.randint(1, 3) for _ in range(drsd.LAYERS)]
    mu = [rng.choice([0, rng.randint(0, drsd.rnd(LAMBDA_MAX * drsd.Q_MOD[c], 42)),
                      drsd.rnd(LAMBDA_MAX * drsd.Q_MOD[c], 42)]) for c in codes]
    assert all(value < 1 << MU_W for value in mu)
    return {
        "layer_used": used,
        "layer_qam": codes,
        "z": [(limit_value(rng, Z_MAX, style), limit_value(rng, Z_MAX, style)) for _ in range(4)],
        "g": [limit_value(rng, COEF_MAX, style) for _ in range(4)],
        "s": [limit_value(rng, COEF_MAX, rng.choice([style, "uniform"])) if rng.random() < 0.2
              else rng.randint(0, COEF_MAX) for _ in range(4)],
        "rho": [(limit_value(rng, COEF_MAX, style), limit_value(rng, COEF_MAX, style))
                for _ in drsd.PAIRS],
        "mu": mu,
    }


def on_threshold(rng, rot, point):
    """Move z_2 so that t_2 of this candidate lands exactly on one of layer 2's thresholds."""
    rho_re, rho_im = (rng.randint(-(1 << 18), 1 << 18) for _ in range(2))
    rot["rho"][drsd.PAIR_INDEX[(2, 3)]] = (rho_re, rho_im)
    rot["layer_used"][2] = True
    rot["s"][2] = rng.randint(1, COEF_MAX >> 4)
    count = 1 << rot["layer_qam"][2]
    target = [rot["s"][2] * rng.randrange(-(count - 2), count - 1, 2) for _ in range(2)]
    rot["z"][2] = (target[0] + rho_re * point[0] - rho_im * point[1],
                   target[1] + rho_re * point[1] + rho_im * point[0])
    assert all(abs(v) <= Z_MAX for v in rot["z"][2])


def random_cands(rng, code):
    points = drsd.all_points(code)
    if code < 3 and rng.random() < 0.7:
        return points
    return rng.sample(points, rng.randint(1, min(MAX_CANDS, len(points))))


def limit_vectors(rng, count):
    vectors = []
    for _ in range(count):
        num_streams = rng.randint(1, 4)
        qam = [rng.randint(1, 3) for _ in range(num_streams)]
        tag = random_tag(rng, num_streams, qam, rng.getrandbits(1))
        lambda_inv = (rng.randint(1 << 15, (1 << 16) - 1), rng.randint(-32, 31))
        ill = rng.getrandbits(1)
        vector = []
        for index in range(num_streams):
            rot = random_rotation(rng, rng.choice(["rail", "large", "uniform", "small", "small"]))
            cands = random_cands(rng, rot["layer_qam"][3])
            if rng.random() < 0.3:
                on_threshold(rng, rot, cands[0])
            vector.append(Rotation(rng, rot, index, index == num_streams - 1, lambda_inv, ill, tag,
                                   cands))
        vectors.append(vector)
    return vectors


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.candidates = 0
        self.seen = Counter()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.step()

    def idle(self):
        self.dut.cand_valid.value = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.metric_valid.value)
        due = self.expected and self.expected[0][0] == self.cycle
        assert valid == bool(due), f"cycle {self.cycle}: metric_valid {valid}, expected {bool(due)}"
        if not valid:
            return
        _, item = self.expected.popleft()
        where = f"cycle {self.cycle}, rotation {item.index}"
        assert int(dut.metric_rot.value) == item.index, where
        assert int(dut.metric_last_rot.value) == item.last_rot, where
        assert int(dut.metric_qam.value) == item.rot["layer_qam"][3], where
        assert int(dut.metric_lambda_inv.value) == ufloat_pack(*item.lambda_inv), where
        assert int(dut.metric_ill.value) == item.ill, where
        assert int(dut.metric_tag.value) == item.tag, where
        assert int(dut.metric_prior.value) == item.prior_word, where
        assert int(dut.metric_cand_valid.value) == item.cand_valid, where
        assert int(dut.metric_cand.value) == item.cand_word, where
        assert int(dut.metric_perm.value) == item.perm_word, where
        assert int(dut.metric_slice.value) == item.slice, where
        assert int(dut.metric_last_slice.value) == item.last_slice, where
        assert int(dut.metric_qam2.value) == item.qam2, where
        assert int(dut.metric_prior2.value) == item.prior2_word, where
        assert int(dut.metric_cand2.value) == item.cand2_word, where
        got = unpack_lanes(int(dut.metric_metric.value), DP_W, MAX_CANDS)
        bad = [(k, point, got[k], want) for k, (point, want) in enumerate(zip(item.cands, item.metrics))
               if got[k] != want]
        assert not bad, f"{where}: (slot, point, got, expected) {bad[:4]} of {len(bad)}"
        self.checked += 1
        self.candidates += len(item.cands)
        self.seen["pair_slices"] += item.pair
        self.seen["pairs"] += len(item.cands) if item.pair else 0
        self.seen["saturated"] += item.saturated
        self.seen["negative"] += sum(1 for value in item.metrics if value < 0)
        self.seen["a_saturated"] += item.a_saturated
        self.seen["wide"] += sum(1 for value in item.metrics if not -(1 << (D_W - 1)) <= value < 1 << (D_W - 1))

    async def rotation(self, item):
        dut = self.dut
        dut.cand_valid.value = 1
        dut.cand_rot.value = item.word
        dut.cand_tag.value = item.tag
        dut.cand_cand_valid.value = item.cand_valid
        dut.cand_cand.value = item.cand_word
        dut.cand_slice.value = item.slice
        dut.cand_last_slice.value = item.last_slice
        dut.cand_cand2.value = item.cand2_word
        self.expected.append((self.cycle + LATENCY, item))
        await self.step()
        self.idle()

    async def vectors(self, vectors, rng=None, gap_chance=0.0):
        """Rotations in turn. Gaps fall only between rotations, because a pair rotation's
        slices come on consecutive cycles."""
        for vector in vectors:
            for item in vector:
                await self.rotation(item)
                while rng is not None and item.last_slice and rng.random() < gap_chance:
                    await self.step()

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.expected


def channel_mix(rng):
    """Stream counts 1 to 4 with mixed constellations, both candidate rules, mild and correlated channels."""
    cases = []
    for num_streams in (1, 2, 3, 4):
        for variant in range(3):
            qam = [rng.randint(1, 3) for _ in range(num_streams)]
            if variant == 0:
                qam = [3] * num_streams
            cases.append(dict(num_streams=num_streams, qam=qam, counter_hyp=variant % 2,
                              snr_db=rng.choice([8.0, 20.0, 35.0]), rho=rng.choice([0.0, 0.7])))
    return cases


async def run_channels(dut, seed, gap_chance):
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for case_index, case in enumerate(channel_mix(rng)):
        vectors = front_vectors(rng, f"sic {seed} {case_index}", **case)
        total += sum(len(vector) for vector in vectors)
        await bench.vectors(vectors, rng, gap_chance)
    await bench.drain()
    assert bench.checked == total
    dut._log.info("%d rotations, %d candidates checked", bench.checked, bench.candidates)
    return bench


# TESTS
@cocotb.test(**WATCHDOG)
async def front_end_full_rate(dut):
    """Rotations of model front-end vectors back to back, 1 to 4 streams, mixed constellations."""
    bench = await run_channels(dut, 31, 0.0)
    assert bench.seen["negative"] > 0, bench.seen


@cocotb.test(**WATCHDOG)
async def front_end_random_gaps(dut):
    """The same kind of traffic with idle cycles between rotations."""
    await run_channels(dut, 32, 0.4)


@cocotb.test(**WATCHDOG)
async def format_limits(dut):
    """Coefficients at the rails of their formats, which saturates e on many layers."""
    rng = random.Random(33)
    bench = Bench(dut)
    await bench.start()
    vectors = limit_vectors(rng, 150)
    await bench.vectors(vectors, rng, 0.1)
    await bench.drain()
    assert bench.checked == sum(len(vector) for vector in vectors)
    dut._log.info("format limits: %s over %d candidates", dict(bench.seen), bench.candidates)
    assert bench.seen["saturated"] > 100, bench.seen
    assert bench.seen["saturated"] < bench.candidates, bench.seen


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset drops the rotations in flight, and a rotation in the first cycle after it is exact."""
    rng = random.Random(34)
    bench = Bench(dut)
    await bench.start()
    await bench.vectors(limit_vectors(rng, 6))
    dut.rst_n.value = 0
    bench.expected.clear()
    await bench.step()
    dut.rst_n.value = 1
    checked = bench.checked
    vectors = limit_vectors(rng, 6)
    await bench.vectors(vectors)
    await bench.drain()
    assert bench.checked == checked + sum(len(vector) for vector in vectors)


# PRIOR STIMULUS
def prior_values(rng, style, bits, count):
    """2c priors of a stream in record order, then junk in the slots past 2c."""
    magnitude = lambda: rng.randint(64, 127) if rng.random() < 0.7 else 127
    if style == "agree":
        values = [magnitude() * (1 - 2 * bit) for bit in bits]
    elif style == "disagree":
        values = [-magnitude() * (1 - 2 * bit) for bit in bits]
    elif style == "rails":
        values = [rng.choice([-127, 127]) for _ in range(count)]
    elif style == "zero":
        values = [0] * count
    else:
        values = [rng.randint(-127, 127) for _ in range(count)]
    return values + [rng.randint(-128, 127) for _ in range(PRIOR_SLOTS - count)]


def prior_front_vectors(rng, name, num_streams, qam, counter_hyp, styles, num_sc=4, snr_db=20.0, rho=0.0):
    """Model front-end rotations of a random packet with a prior record per vector.

    'agree' and 'disagree' priors follow or oppose the bits of each stream's best candidate in
    its own rotation.
    """
    link = channels.make_link(name, 4, num_streams, qam, num_sc, 2, snr_db, rho=rho)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=4, qam=list(link.qam),
                      num_sc=num_sc, num_sym=2, mode=1, counter_hyp=counter_hyp)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    vectors = []
    for sym in range(2):
        for sc in range(num_sc):
            state = drsd.unpack_state(*pre.words[sc], LARGE.num_rx)
            y = np.zeros((LARGE.num_rx, 2), dtype=np.int64)
            y[:4] = link.y_port[sym, sc]
            tag_values = {field: rng.getrandbits(width) for field, width in TAG_FIELDS}
            scale = rng.choice([1, 16, 255, rng.randint(1, 255)])
            tag_values.update(num_streams=num_streams, qam=list(qam) + [0] * (8 - len(qam)),
                              counter_hyp=counter_hyp, erasure=0, llr_scale=scale, pair=0)
            tag = pack_fields(TAG_FIELDS, tag_values)
            rots = drsd.front(state, y, desc.qam, num_streams)
            cand_sets = [drsd.candidates(rot["z"][3], rot["g"][3], rot["layer_qam"][3], counter_hyp)
                         for rot in rots]
            style = rng.choice(styles)
            record = []
            for stream, rot in enumerate(rots):
                best = min(cand_sets[stream], key=lambda point: drsd.lane(rot, point)[0])
                bits = drsd.point_bits(best, qam[stream])
                record.append(prior_values(rng, style, bits, 2 * qam[stream]))
            factor = drsd.prior_factor(state["lambda_d"], scale)
            vector = []
            for index, rot in enumerate(rots):
                prior = [record[rot["perm"][i]] if rot["layer_used"][i] else [0] * PRIOR_SLOTS
                         for i in range(drsd.LAYERS)]
                vector.append(Rotation(rng, rot, index, index == num_streams - 1, state["lambda_inv"],
                                       state["ill"], tag, cand_sets[index], prior, factor))
                if style == "zero":
                    plain = [drsd.lane(rot, point)[0] for point in cand_sets[index]]
                    assert vector[-1].metrics == plain, "zero priors changed the model's metrics"
            vectors.append(vector)
    return vectors


def prior_limit_vectors(rng, count):
    """Coefficients at their limits with f up to 2^60 - 1 and priors at +-127, so A saturates."""
    vectors = []
    for _ in range(count):
        num_streams = rng.randint(1, 4)
        qam = [rng.randint(1, 3) for _ in range(num_streams)]
        tag = random_tag(rng, num_streams, qam, rng.getrandbits(1))
        lambda_inv = (rng.randint(1 << 15, (1 << 16) - 1), rng.randint(-32, 31))
        factor = rng.choice([(1 << F_W) - 1, rng.randint(1 << 56, (1 << F_W) - 1), rng.randint(0, 1 << 40), 0])
        vector = []
        for index in range(num_streams):
            rot = random_rotation(rng, rng.choice(["rail", "large", "uniform", "small"]))
            cands = random_cands(rng, rot["layer_qam"][3])
            prior = [prior_values(rng, rng.choice(["rails", "random"]), [], 2 * rot["layer_qam"][i])
                     for i in range(drsd.LAYERS)]
            vector.append(Rotation(rng, rot, index, index == num_streams - 1, lambda_inv, rng.getrandbits(1),
                                   tag, cands, prior, factor))
        vectors.append(vector)
    return vectors


async def run_prior_channels(dut, seed, styles, gap_chance):
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for case_index, case in enumerate(channel_mix(rng)):
        vectors = prior_front_vectors(rng, f"sic prior {seed} {case_index}", styles=styles, **case)
        total += sum(len(vector) for vector in vectors)
        await bench.vectors(vectors, rng, gap_chance)
    await bench.drain()
    assert bench.checked == total
    dut._log.info("%d rotations, %d candidates checked, %s", bench.checked, bench.candidates, dict(bench.seen))
    return bench


@cocotb.test(**WATCHDOG)
async def priors_random_and_decisive(dut):
    """Front-end rotations with random priors and large priors agreeing or disagreeing with the decisions."""
    bench = await run_prior_channels(dut, 35, ["random", "agree", "disagree", "rails"], 0.0)
    assert bench.seen["negative"] > 0, bench.seen


@cocotb.test(**WATCHDOG)
async def zero_priors_equal_none(dut):
    """Zero priors with f from real lambda_D and scales leave every metric at D, with idle gaps."""
    await run_prior_channels(dut, 36, ["zero"], 0.3)


@cocotb.test(**WATCHDOG)
async def priors_at_rails(dut):
    """f up to 2^60 - 1 and priors at +-127 saturate A, with coefficients at their limits."""
    rng = random.Random(37)
    bench = Bench(dut)
    await bench.start()
    vectors = prior_limit_vectors(rng, 150)
    await bench.vectors(vectors, rng, 0.1)
    await bench.drain()
    assert bench.checked == sum(len(vector) for vector in vectors)
    dut._log.info("prior limits: %s over %d candidates", dict(bench.seen), bench.candidates)
    assert bench.seen["a_saturated"] > 100, bench.seen
    assert bench.seen["wide"] > 100, bench.seen


# PAIR STIMULUS
def pair_slices(rng, rot, index, last_rot, lambda_inv, ill, tag, pairs, prior=None, prior_scale=0, spread=None):
    """The PAIR_SLICES slices of one pair rotation, its pairs in order and spread over the slices."""
    sizes = split_slices(rng, len(pairs), spread or rng.choice(["even", "front", "random"]))
    items = []
    first = 0
    for slice_index, size in enumerate(sizes):
        chosen = pairs[first:first + size]
        first += size
        items.append(Rotation(rng, rot, index, last_rot, lambda_inv, ill, tag, [x_b for x_b, _ in chosen], prior,
                              prior_scale, seconds=[x_a for _, x_a in chosen], slice_index=slice_index,
                              last_slice=slice_index == PAIR_SLICES - 1))
    return items


def pair_front_vectors(rng, name, num_streams, qam, counter_hyp, styles=None, num_sc=4, num_sym=2, snr_db=20.0,
                       rho=0.0, spread=None):
    """Slices of every vector of a random pair packet, from the pair model's front end and candidates.

    styles, when given, adds a prior record per vector. 'agree' and 'disagree' priors follow or
    oppose the bits of the best hypothesis of rotation 0, which names a level for every stream.
    """
    link = channels.make_link(name, 4, num_streams, qam, num_sc, num_sym, snr_db, rho=rho)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=4, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, mode=1, counter_hyp=counter_hyp, pair=1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    vectors = []
    for sym in range(num_sym):
        for sc in range(num_sc):
            state = drsd.unpack_state(*pre.words[sc], LARGE.num_rx)
            y = np.zeros((LARGE.num_rx, 2), dtype=np.int64)
            y[:4] = link.y_port[sym, sc]
            scale = rng.choice([1, 16, 255, rng.randint(1, 255)])
            tag = random_tag(rng, num_streams, qam, counter_hyp, pair=1, llr_scale=scale)
            rots = drsd_pair.front_pair(state, y, desc.qam, num_streams)
            pair_sets = [drsd_pair.candidate_pairs(rot, rot["layer_qam"][3], rot["layer_qam"][2], counter_hyp)[0]
                         for rot in rots]
            record = None
            factor = 0
            if styles:
                style = rng.choice(styles)
                best = min(pair_sets[0], key=lambda pair: drsd_pair.pair_lane(rots[0], *pair)[0])
                levels = drsd_pair.pair_lane(rots[0], *best)[1]
                record = [None] * num_streams
                for layer, stream in enumerate(rots[0]["perm"]):
                    if stream < num_streams:
                        bits = drsd.point_bits(levels[layer], qam[stream])
                        record[stream] = prior_values(rng, style, bits, 2 * qam[stream])
                factor = drsd.prior_factor(state["lambda_d"], scale)
            vector = []
            for index, rot in enumerate(rots):
                prior = None
                if record is not None:
                    prior = [record[rot["perm"][i]] if rot["layer_used"][i] else [0] * PRIOR_SLOTS
                             for i in range(drsd.LAYERS)]
                vector += pair_slices(rng, rot, index, index == len(rots) - 1, state["lambda_inv"], state["ill"],
                                      tag, pair_sets[index], prior, factor, spread)
            vectors.append(vector)
    return vectors


def pair_mix(rng):
    """Every pair stream count with mixed constellations, both candidate rules and two channels."""
    cases = []
    for num_streams in (2, 3, 4):
        for variant in range(4):
            qam = [rng.randint(1, 3) for _ in range(num_streams)]
            if variant == 0:
                qam = [3] * num_streams
            elif variant == 1:
                qam = [1] * num_streams
            cases.append(dict(num_streams=num_streams, qam=qam, counter_hyp=variant % 2,
                              snr_db=rng.choice([8.0, 20.0, 35.0]), rho=rng.choice([0.0, 0.7])))
    return cases


def pair_limit_vectors(rng, count, priors=False):
    """Pair rotations of coefficients at their limits and random pairs, layers 3 and 2 used."""
    vectors = []
    for _ in range(count):
        num_streams = rng.randint(2, 4)
        qam = [rng.randint(1, 3) for _ in range(num_streams)]
        tag = random_tag(rng, num_streams, qam, rng.getrandbits(1), pair=1)
        lambda_inv = (rng.randint(1 << 15, (1 << 16) - 1), rng.randint(-32, 31))
        factor = rng.choice([(1 << F_W) - 1, rng.randint(0, 1 << 40), 0]) if priors else 0
        rotations = 1 if num_streams == 2 else 2
        vector = []
        for index in range(rotations):
            rot = random_rotation(rng, rng.choice(["rail", "large", "uniform", "small"]))
            rot["layer_used"][3] = rot["layer_used"][2] = True
            rot["perm"] = rng.sample(range(drsd.LAYERS), drsd.LAYERS)
            points_b = drsd.all_points(rot["layer_qam"][3])
            points_a = drsd.all_points(rot["layer_qam"][2])
            pairs = [(rng.choice(points_b), rng.choice(points_a))
                     for _ in range(rng.randint(1, PAIR_SLICES * MAX_CANDS))]
            prior = None
            if priors:
                prior = [prior_values(rng, rng.choice(["rails", "random"]), [], 2 * rot["layer_qam"][i])
                         for i in range(drsd.LAYERS)]
            vector += pair_slices(rng, rot, index, index == rotations - 1, lambda_inv, rng.getrandbits(1), tag,
                                  pairs, prior, factor)
        vectors.append(vector)
    return vectors


async def run_pair_channels(dut, seed, styles, gap_chance):
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for case_index, case in enumerate(pair_mix(rng)):
        vectors = pair_front_vectors(rng, f"sic pair {seed} {case_index}", styles=styles, **case)
        total += sum(len(vector) for vector in vectors)
        await bench.vectors(vectors, rng, gap_chance)
    await bench.drain()
    assert bench.checked == total
    dut._log.info("%d slices, %d pairs checked, %s", bench.checked, bench.candidates, dict(bench.seen))
    return bench


# PAIR TESTS
@cocotb.test(**WATCHDOG)
async def pair_front_end_full_rate(dut):
    """Pair slices of model front-end vectors back to back, 2 to 4 streams, mixed constellations."""
    bench = await run_pair_channels(dut, 51, None, 0.0)
    assert bench.seen["negative"] > 0, bench.seen


@cocotb.test(**WATCHDOG)
async def pair_random_gaps(dut):
    """The same kind of pair traffic with idle cycles between rotations."""
    await run_pair_channels(dut, 52, None, 0.4)


@cocotb.test(**WATCHDOG)
async def pair_priors_random_and_decisive(dut):
    """Pair slices with random, rail, agreeing and disagreeing priors on every used layer."""
    bench = await run_pair_channels(dut, 53, ["random", "agree", "disagree", "rails"], 0.0)
    assert bench.seen["negative"] > 0, bench.seen


@cocotb.test(**WATCHDOG)
async def pair_zero_priors_equal_none(dut):
    """Zero priors on pair slices, where the model's D' must equal D."""
    await run_pair_channels(dut, 54, ["zero"], 0.3)


@cocotb.test(**WATCHDOG)
async def pair_format_limits(dut):
    """Pair slices on coefficients at their limits, with and without priors at the rails."""
    rng = random.Random(55)
    bench = Bench(dut)
    await bench.start()
    vectors = pair_limit_vectors(rng, 60) + pair_limit_vectors(rng, 60, priors=True)
    await bench.vectors(vectors, rng, 0.1)
    await bench.drain()
    assert bench.checked == sum(len(vector) for vector in vectors)
    dut._log.info("pair format limits: %s over %d pairs", dict(bench.seen), bench.candidates)
    assert bench.seen["saturated"] > 100, bench.seen
    assert bench.seen["saturated"] < bench.candidates, bench.seen
    assert bench.seen["a_saturated"] > 100, bench.seen


@cocotb.test(**WATCHDOG)
async def form_changes_after_drain(dut):
    """One-stream and pair vectors in turn, the lanes drained at each change of form."""
    rng = random.Random(56)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for round_index in range(6):
        if round_index % 2:
            num_streams = rng.randint(2, 4)
            vectors = pair_front_vectors(rng, f"sic form {round_index}", num_streams, [2, 3, 1, 3][:num_streams], 1,
                                         num_sc=2, num_sym=1)
        else:
            vectors = limit_vectors(rng, 4)
        total += sum(len(vector) for vector in vectors)
        await bench.vectors(vectors)
        await bench.drain()
    assert bench.checked == total
    assert bench.seen["pair_slices"] > 0


def test_sic():
    run("sic", "gmd_sic_array_tb", SOURCES, "test_sic", Path(__file__).parent)

