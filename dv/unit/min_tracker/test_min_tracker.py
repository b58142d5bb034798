import random
from collections import Counter, deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
import numpy as np
from cocotb.triggers import FallingEdge

from common.runner import run
from common.watchdog import WATCHDOG
from unit.llr_assembler.tags import MAX_SYM_BITS, TAG_FIELDS, pack_fields
from unit.sic.rot_bus import D_W, DP_W, MAX_CANDS, PAIR_SLICES, cand_words, perm_word, split_slices

from gmd_model import channels, drsd, drsd_pair, packet  # noqa: E402  (path set up by rot_bus)
from gmd_model.descriptor import LARGE, Descriptor  # noqa: E402
from gmd_model.formats import LLR_MAX, LLR_W, pack_lanes, ufloat_pack, unpack_lanes  # noqa: E402

LATENCY = 9  # last rotation in to half 0 out
# Records complete at most every 2 cycles, as the DRSD rate and the tests of the record queue
# have them. Back-to-back one-stream vectors with no gap would complete one per cycle.
RECORD_SPACING = 2
D_MIN = -(1 << (D_W - 1))
D_MAX = (1 << (D_W - 1)) - 1
DP_MIN = -(1 << (DP_W - 1))
DP_MAX = (1 << (DP_W - 1)) - 1
PRIOR_SLOTS = 6
Z_MAX = (1 << (drsd.Z_W - 1)) - 1
ROTATIONS = 4

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "rtl/if/gmd_metric_if.sv",
    "rtl/if/gmd_llr_if.sv",
    "rtl/units/drsd/gmd_min_tracker_tree.sv",
    "rtl/units/drsd/gmd_min_tracker.sv",
    "dv/checkers/gmd_min_tracker_chk.sv",
    "dv/unit/min_tracker/gmd_min_tracker_tb.sv",
]


# STIMULUS
def random_points(rng, count=MAX_CANDS):
    return [(rng.randrange(-8, 8), rng.randrange(-8, 8)) for _ in range(count)]


def candidate_set(rng, code, counter_hyp, style):
    """Candidates in the generator's order; a corner estimate with counter_hyp clear empties partitions."""
    if style == "random":
        points = drsd.all_points(code)
        return rng.sample(points, rng.randint(1, min(MAX_CANDS, len(points))))
    g3 = rng.randint(1 << 12, 1 << 20)
    if style == "corner":
        z3 = tuple(rng.choice([-1, 1]) * min(Z_MAX, g3 * rng.randint(7, 40)) for _ in range(2))
    else:
        z3 = tuple(rng.randint(-9 * g3, 9 * g3) for _ in range(2))
    return drsd.candidates(z3, g3, code, counter_hyp)


def llr_unit(lambda_inv, llr_scale):
    """Metric difference that moves an LLR by about one."""
    mant, exp = lambda_inv
    return max(1, (1 << max(0, 43 - exp)) // max(1, mant * max(1, llr_scale)))


def metric_set(rng, count, lambda_inv, llr_scale, style):
    if style == "wide":
        return [rng.choice([DP_MIN, DP_MAX, DP_MIN + 1, DP_MAX - 1, rng.randint(DP_MIN, DP_MAX)])
                for _ in range(count)]
    if style == "full":
        return [rng.randint(D_MIN, D_MAX) for _ in range(count)]
    if style == "rails":
        return [rng.choice([D_MIN, D_MAX, D_MIN + 1, D_MAX - 1, 0]) for _ in range(count)]
    if style == "ties":
        values = [rng.randint(-(1 << 30), 1 << 30) for _ in range(rng.randint(1, 3))]
        return [rng.choice(values) for _ in range(count)]
    base = rng.randint(D_MIN // 2, D_MAX // 2)
    reach = llr_unit(lambda_inv, llr_scale) * rng.choice([4, 64, 300])
    return [base + rng.randint(0, min(reach, D_MAX // 2)) for _ in range(count)]


def prior_values(rng, style, bits):
    """L_A of a soft stream in record order: random, at the rails, zero, or large and agreeing
    with or opposing the bits of the best candidate."""
    magnitude = lambda: rng.randint(64, 127) if rng.random() < 0.7 else 127
    if style == "agree":
        return [magnitude() * (1 - 2 * bit) for bit in bits]
    if style == "disagree":
        return [-magnitude() * (1 - 2 * bit) for bit in bits]
    if style == "rails":
        return [rng.choice([-127, 127]) for _ in bits]
    if style == "zero":
        return [0] * len(bits)
    if style == "small":
        return [rng.randint(-4, 4) for _ in bits]
    return [rng.randint(-127, 127) for _ in bits]


class Vector:
    def __init__(self, rng, num_streams=None, codes=None, counter_hyp=None, cand_style=None,
                 metric_style=None, prior_style=None):
        self.num_streams = num_streams or rng.randint(1, ROTATIONS)
        self.codes = codes or [rng.randint(1, 3) for _ in range(self.num_streams)]
        self.counter_hyp = rng.getrandbits(1) if counter_hyp is None else counter_hyp
        self.llr_scale = rng.choice([16, 16, 1, 255, 0, rng.randint(0, 255)])
        if prior_style is not None:
            # A pass with PRIOR never has a scale of 0.
            self.llr_scale = rng.choice([16, 1, 255, rng.randint(1, 255)])
        self.lambda_inv = (rng.randint(1 << 15, (1 << 16) - 1),
                           rng.choice([rng.randint(-32, 31), rng.randint(-8, 8)]))
        self.ill = rng.getrandbits(1)
        qam = list(self.codes) + [0] * (8 - self.num_streams)
        values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
        values.update(num_streams=self.num_streams, qam=qam, counter_hyp=self.counter_hyp,
                      llr_scale=self.llr_scale, erasure=0, pair=0)
        self.tag = pack_fields(TAG_FIELDS, values)
        self.rotations = []
        for index in range(self.num_streams):
            code = self.codes[index]
            style = cand_style or rng.choice(["model", "model", "corner", "random"])
            cands = candidate_set(rng, code, self.counter_hyp, style)
            metrics = metric_set(rng, len(cands), self.lambda_inv, self.llr_scale,
                                 metric_style or rng.choice(["near", "near", "ties", "full", "rails"]))
            cand_valid, cand_word = cand_words(cands, random_points(rng))
            # Slots past the valid candidates carry junk that must not count.
            junk = [rng.randint(D_MIN, D_MAX) for _ in range(MAX_CANDS - len(cands))]
            plain = drsd.rotation_llrs(None, cands, metrics, code, self.lambda_inv, self.llr_scale)
            llrs = plain
            priors = []
            if prior_style is not None:
                best = min(range(len(cands)), key=lambda k: metrics[k])
                style = rng.choice(prior_style)
                priors = prior_values(rng, style, drsd.point_bits(cands[best], code))
                llrs = drsd.rotation_llrs(None, cands, metrics, code, self.lambda_inv, self.llr_scale, priors)
                if style == "zero":
                    assert llrs == plain, "zero priors changed the model's LLRs"
            # Slots past 2c carry junk priors that must not count.
            prior_word = pack_lanes(priors + [rng.randint(-128, 127) for _ in range(PRIOR_SLOTS - len(priors))],
                                    LLR_W) if prior_style is not None else 0
            self.rotations.append(dict(code=code, cands=cands, metrics=metrics, llrs=llrs, plain=plain,
                                       priors=priors, cand_valid=cand_valid, cand_word=cand_word,
                                       prior_word=prior_word, metric_word=pack_lanes(metrics + junk, DP_W)))

    def halves(self, lanes):
        streams = []
        for s in range(2 * lanes):
            row = [0] * MAX_SYM_BITS
            if s < self.num_streams:
                llrs = self.rotations[s]["llrs"]
                row[:len(llrs)] = llrs
            streams.append(row)
        return [pack_lanes([v for row in streams[h * lanes:(h + 1) * lanes] for v in row], LLR_W)
                for h in range(2)]

    def kinds(self):
        """Counts of the LLR cases this vector exercises."""
        seen = Counter()
        for rot in self.rotations:
            bits = [drsd.point_bits(p, rot["code"]) for p in rot["cands"]]
            for bit, value in enumerate(rot["llrs"]):
                zero = [m for row, m in zip(bits, rot["metrics"]) if row[bit] == 0]
                one = [m for row, m in zip(bits, rot["metrics"]) if row[bit] == 1]
                if rot["priors"] and rot["priors"][bit]:
                    seen["prior_empty" if not zero or not one else "prior_inner"] += 1
                    if value != rot["plain"][bit]:
                        seen["extrinsic_moved"] += 1
                    if zero and one and abs(rot["plain"][bit]) == LLR_MAX and abs(value) < LLR_MAX:
                        seen["clamp_256"] += 1
                if not zero or not one:
                    seen["empty"] += 1
                elif abs(value) == LLR_MAX:
                    seen["saturated"] += 1
                elif value == 0:
                    seen["zero"] += 1
                else:
                    seen["inner"] += 1
                if zero and one and min(zero) == min(one):
                    seen["tie"] += 1
        return seen


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_streams = int(cocotb.plusargs["num_streams"])
        self.lanes = self.num_streams // 2
        self.cycle = 0
        self.expected = deque()
        self.free_cycle = 0
        self.record_cycle = -RECORD_SPACING
        self.checked = 0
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
        self.dut.metric_valid.value = 0
        self.dut.metric_prior.value = 0
        self.dut.metric_prior2.value = 0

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
        where = f"cycle {self.cycle} half {want['half']}"
        assert int(dut.llr_half.value) == want["half"], where
        assert int(dut.llr_ill.value) == want["vec"].ill, where
        assert int(dut.llr_tag.value) == want["vec"].tag, where
        got = int(dut.llr_llr.value)
        if got != want["word"]:
            count = self.lanes * MAX_SYM_BITS
            got_lanes = unpack_lanes(got, LLR_W, count)
            exp_lanes = unpack_lanes(want["word"], LLR_W, count)
            bad = [(n // MAX_SYM_BITS, n % MAX_SYM_BITS, g, e)
                   for n, (g, e) in enumerate(zip(got_lanes, exp_lanes)) if g != e]
            vec = want["vec"]
            raise AssertionError(f"{where}: (stream, lane, got, expected) {bad[:6]}; codes {vec.codes}, "
                                 f"lambda_inv {vec.lambda_inv}, scale {vec.llr_scale}")
        self.checked += 1

    async def spaced_record(self):
        """Hold a last rotation until RECORD_SPACING cycles after the previous one."""
        while self.cycle - self.record_cycle < RECORD_SPACING:
            await self.step()
        self.record_cycle = self.cycle

    async def vector(self, vec, rng=None, gap_chance=0.0, period=None):
        dut = self.dut
        start = self.cycle
        for index, rot in enumerate(vec.rotations):
            last = index == vec.num_streams - 1
            if last:
                await self.spaced_record()
            dut.metric_valid.value = 1
            dut.metric_rot.value = index
            dut.metric_last_rot.value = int(last)
            dut.metric_qam.value = rot["code"]
            dut.metric_lambda_inv.value = ufloat_pack(*vec.lambda_inv)
            dut.metric_ill.value = vec.ill
            dut.metric_tag.value = vec.tag
            dut.metric_cand_valid.value = rot["cand_valid"]
            dut.metric_cand.value = rot["cand_word"]
            dut.metric_metric.value = rot["metric_word"]
            dut.metric_prior.value = rot["prior_word"]
            dut.metric_perm.value = perm_word([(index + 1 + k) % ROTATIONS for k in range(3)] + [index])
            dut.metric_slice.value = 0
            dut.metric_last_slice.value = 1
            dut.metric_qam2.value = 0
            dut.metric_prior2.value = 0
            dut.metric_cand2.value = 0
            if last:
                # A record that finds the previous one still leaving waits for it.
                words = vec.halves(self.lanes)
                first = max(self.cycle + LATENCY, self.free_cycle)
                for half in range(2):
                    self.expected.append(dict(cycle=first + half, half=half, word=words[half], vec=vec))
                self.free_cycle = first + 2
            await self.step()
            self.idle()
            while rng is not None and rng.random() < gap_chance:
                await self.step()
        self.seen.update(vec.kinds())
        while period is not None and self.cycle - start < period:
            await self.step()

    async def drain(self):
        for _ in range(LATENCY + 3):
            await self.step()
        assert not self.expected


# TESTS
@cocotb.test(**WATCHDOG)
async def mixed_vectors_full_rate(dut):
    """One vector every 4 cycles, 1 to 4 streams of mixed constellations, every LLR case."""
    rng = random.Random(41)
    bench = Bench(dut)
    await bench.start()
    for _ in range(400):
        await bench.vector(Vector(rng), period=4)
    await bench.drain()
    assert bench.checked == 800
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert all(bench.seen[kind] > 20 for kind in ("empty", "saturated", "zero", "inner", "tie")), bench.seen


@cocotb.test(**WATCHDOG)
async def random_gaps_and_dense_records(dut):
    """Idle cycles between rotations, and short vectors with a record every 2 cycles."""
    rng = random.Random(42)
    bench = Bench(dut)
    await bench.start()
    count = 0
    for _ in range(200):
        await bench.vector(Vector(rng), rng, gap_chance=0.4)
        count += 1
    for _ in range(150):
        await bench.vector(Vector(rng, num_streams=rng.randint(1, 2)), period=2)
        count += 1
    await bench.drain()
    assert bench.checked == 2 * count


@cocotb.test(**WATCHDOG)
async def empty_partitions_64qam(dut):
    """64-QAM without counter-hypotheses on corner estimates leaves bits with one side only."""
    rng = random.Random(43)
    bench = Bench(dut)
    await bench.start()
    for _ in range(120):
        num_streams = rng.randint(1, 4)
        vec = Vector(rng, num_streams=num_streams, codes=[3] * num_streams, counter_hyp=0,
                     cand_style=rng.choice(["corner", "corner", "model"]))
        await bench.vector(vec, period=4)
    await bench.drain()
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert bench.seen["empty"] > 200, bench.seen


@cocotb.test(**WATCHDOG)
async def saturation_and_extremes(dut):
    """Metrics at the 40-bit rails, every LLR scale corner and 1 / lambda exponents end to end."""
    rng = random.Random(44)
    bench = Bench(dut)
    await bench.start()
    for metric_style in ("rails", "full", "near"):
        for _ in range(60):
            vec = Vector(rng, metric_style=metric_style)
            await bench.vector(vec, period=4)
    await bench.drain()
    assert bench.seen["saturated"] > 50, bench.seen


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset with rotations and a pending half in flight drops them, and the first cycle after it counts."""
    rng = random.Random(45)
    bench = Bench(dut)
    await bench.start()
    for stop in (LATENCY - 1, 3, 0):
        for _ in range(3):
            await bench.vector(Vector(rng, num_streams=4))
        for _ in range(stop):
            await bench.step()
        dut.rst_n.value = 0
        bench.expected.clear()
        bench.free_cycle = 0
        await bench.step()
        dut.rst_n.value = 1
        checked = bench.checked
        for _ in range(3):
            await bench.vector(Vector(rng))
        await bench.drain()
        assert bench.checked == checked + 6


@cocotb.test(**WATCHDOG)
async def priors_random_and_decisive(dut):
    """Random, rail, agreeing and disagreeing priors on every metric style, scales 1 to 255."""
    rng = random.Random(46)
    bench = Bench(dut)
    await bench.start()
    for _ in range(400):
        await bench.vector(Vector(rng, prior_style=["random", "rails", "agree", "disagree", "small"]), period=4)
    await bench.drain()
    assert bench.checked == 800
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert all(bench.seen[kind] > 20 for kind in ("saturated", "zero", "inner", "extrinsic_moved", "clamp_256")), \
        bench.seen


@cocotb.test(**WATCHDOG)
async def zero_priors_equal_none(dut):
    """Zero priors give the LLRs of the same rotation without priors, with gaps and dense records."""
    rng = random.Random(47)
    bench = Bench(dut)
    await bench.start()
    for _ in range(200):
        await bench.vector(Vector(rng, prior_style=["zero"]), rng, gap_chance=0.3)
    for _ in range(100):
        await bench.vector(Vector(rng, num_streams=rng.randint(1, 2), prior_style=["zero"]), period=2)
    await bench.drain()
    assert bench.checked == 600


@cocotb.test(**WATCHDOG)
async def empty_partitions_with_agreeing_priors(dut):
    """64-QAM without counter-hypotheses on corner estimates and large agreeing priors: bits with one
    side only stay at +-127."""
    rng = random.Random(48)
    bench = Bench(dut)
    await bench.start()
    for _ in range(120):
        num_streams = rng.randint(1, 4)
        vec = Vector(rng, num_streams=num_streams, codes=[3] * num_streams, counter_hyp=0,
                     cand_style=rng.choice(["corner", "corner", "model"]), prior_style=["agree", "rails"])
        await bench.vector(vec, period=4)
    await bench.drain()
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert bench.seen["prior_empty"] > 200, bench.seen


@cocotb.test(**WATCHDOG)
async def priors_with_wide_metrics(dut):
    """D' over its whole 46-bit range and at its rails, with priors at the rails and at random."""
    rng = random.Random(49)
    bench = Bench(dut)
    await bench.start()
    for metric_style in ("wide", "near", "ties"):
        for _ in range(80):
            vec = Vector(rng, metric_style=metric_style, prior_style=["rails", "random", "agree", "disagree"])
            await bench.vector(vec, period=4)
    await bench.drain()
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert bench.seen["saturated"] > 50 and bench.seen["tie"] > 20, bench.seen


# PAIR STIMULUS
def layer_set(rng, style):
    """(z_3, g_3, z_2, g_2, rho_23) of a pair rotation; a corner puts both estimates far outside."""
    g3 = rng.randint(1 << 12, 1 << 20)
    g2 = rng.randint(1 << 12, 1 << 20)
    rho23 = (rng.randint(-g2, g2), rng.randint(-g2, g2))
    if style == "corner":
        z3 = tuple(rng.choice([-1, 1]) * min(Z_MAX, g3 * rng.randint(7, 40)) for _ in range(2))
        z2 = tuple(rng.choice([-1, 1]) * min(Z_MAX, g2 * rng.randint(9, 40)) for _ in range(2))
    else:
        z3 = tuple(rng.randint(-9 * g3, 9 * g3) for _ in range(2))
        z2 = tuple(rng.randint(-9 * g2, 9 * g2) for _ in range(2))
    return z3, g3, z2, g2, rho23


def pair_set(rng, code_b, code_a, counter_hyp, style):
    """Candidate pairs of a rotation in the generator's order."""
    if style == "random":
        points = [(x_b, x_a) for x_b in drsd.all_points(code_b) for x_a in drsd.all_points(code_a)]
        return rng.sample(points, rng.randint(1, min(PAIR_SLICES * MAX_CANDS, len(points))))
    return drsd_pair.candidate_pairs(layer_set(rng, style), code_b, code_a, counter_hyp)[0]


def stream_llrs(points, metrics, code, lambda_inv, llr_scale, priors):
    """LLRs of one soft stream of a pair rotation by the model, extrinsic with priors."""
    return drsd.rotation_llrs(None, points, metrics, code, lambda_inv, llr_scale, priors or None)


class PairVector:
    """A pair vector on the metric bus with the model's record.

    Each rotation holds its slices and the LLRs of both soft streams. Stream s takes the LLRs of
    the first rotation in which it is soft (drsd_pair.soft_rotation).
    """

    def __init__(self, rng, num_streams=None, codes=None, counter_hyp=None, cand_style=None, metric_style=None,
                 prior_style=None, spread=None):
        self.num_streams = num_streams or rng.randint(2, ROTATIONS)
        self.codes = codes or [rng.randint(1, 3) for _ in range(self.num_streams)]
        self.counter_hyp = rng.getrandbits(1) if counter_hyp is None else counter_hyp
        self.llr_scale = rng.choice([16, 16, 1, 255, 0, rng.randint(0, 255)])
        if prior_style is not None:
            self.llr_scale = rng.choice([16, 1, 255, rng.randint(1, 255)])
        self.lambda_inv = (rng.randint(1 << 15, (1 << 16) - 1),
                           rng.choice([rng.randint(-32, 31), rng.randint(-8, 8)]))
        self.order = rng.sample(range(self.num_streams), self.num_streams)
        count = drsd_pair.pair_rotations(self.num_streams)
        self.ills = [rng.getrandbits(1) if rng.random() < 0.3 else 0 for _ in range(count)]
        self.ill = int(any(self.ills))
        values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
        values.update(num_streams=self.num_streams, qam=list(self.codes) + [0] * (8 - self.num_streams),
                      counter_hyp=self.counter_hyp, llr_scale=self.llr_scale, erasure=0, pair=1)
        self.tag = pack_fields(TAG_FIELDS, values)
        self.rotations = []
        for index in range(count):
            perm = drsd_pair.pair_layer_perm(self.order, self.num_streams, index)
            code_b, code_a = self.codes[perm[3]], self.codes[perm[2]]
            pairs = pair_set(rng, code_b, code_a, self.counter_hyp,
                             cand_style or rng.choice(["model", "model", "corner", "random"]))
            metrics = metric_set(rng, len(pairs), self.lambda_inv, self.llr_scale,
                                 metric_style or rng.choice(["near", "near", "ties", "full", "rails"]))
            points_b = [x_b for x_b, _ in pairs]
            points_a = [x_a for _, x_a in pairs]
            priors = {perm[3]: [], perm[2]: []}
            if prior_style is not None:
                best = min(range(len(pairs)), key=lambda k: metrics[k])
                style = rng.choice(prior_style)
                priors[perm[3]] = prior_values(rng, style, drsd.point_bits(points_b[best], code_b))
                priors[perm[2]] = prior_values(rng, style, drsd.point_bits(points_a[best], code_a))
            llrs = {perm[3]: stream_llrs(points_b, metrics, code_b, self.lambda_inv, self.llr_scale, priors[perm[3]]),
                    perm[2]: stream_llrs(points_a, metrics, code_a, self.lambda_inv, self.llr_scale, priors[perm[2]])}
            plain = {perm[3]: stream_llrs(points_b, metrics, code_b, self.lambda_inv, self.llr_scale, None),
                     perm[2]: stream_llrs(points_a, metrics, code_a, self.lambda_inv, self.llr_scale, None)}
            if prior_style == ["zero"]:
                assert llrs == plain, "zero priors changed the model's LLRs"
            slices = []
            first = 0
            for size in split_slices(rng, len(pairs), spread or rng.choice(["even", "front", "random"])):
                chosen = range(first, first + size)
                first += size
                cand_valid, cand_word = cand_words([points_b[k] for k in chosen], random_points(rng))
                _, cand2_word = cand_words([points_a[k] for k in chosen], random_points(rng))
                junk = [rng.randint(DP_MIN, DP_MAX) for _ in range(MAX_CANDS - size)]
                slices.append(dict(cand_valid=cand_valid, cand_word=cand_word, cand2_word=cand2_word,
                                   metric_word=pack_lanes([metrics[k] for k in chosen] + junk, DP_W)))
            self.rotations.append(dict(perm=perm, codes=(code_b, code_a), pairs=pairs, metrics=metrics, llrs=llrs,
                                       plain=plain, priors=priors, slices=slices,
                                       prior_words=[junk_prior_word(rng, priors[perm[3]]) if prior_style else 0,
                                                    junk_prior_word(rng, priors[perm[2]]) if prior_style else 0]))
        self.stream_llrs = {}
        for stream, (index, _) in drsd_pair.soft_rotation(self.num_streams, self.order).items():
            if stream < self.num_streams:
                self.stream_llrs[stream] = self.rotations[index]["llrs"][stream]

    def halves(self, lanes):
        return record_halves(self.stream_llrs, lanes)

    def kinds(self):
        seen = Counter()
        for rot in self.rotations:
            for layer, points, code in ((3, [b for b, _ in rot["pairs"]], rot["codes"][0]),
                                        (2, [a for _, a in rot["pairs"]], rot["codes"][1])):
                stream = rot["perm"][layer]
                bits = [drsd.point_bits(point, code) for point in points]
                for bit, value in enumerate(rot["llrs"][stream]):
                    zero = [m for row, m in zip(bits, rot["metrics"]) if row[bit] == 0]
                    one = [m for row, m in zip(bits, rot["metrics"]) if row[bit] == 1]
                    if rot["priors"][stream] and rot["priors"][stream][bit] and value != rot["plain"][stream][bit]:
                        seen["extrinsic_moved"] += 1
                    if not zero or not one:
                        seen["empty" if layer == 3 else "empty_second"] += 1
                    elif abs(value) == LLR_MAX:
                        seen["saturated"] += 1
                    elif value == 0:
                        seen["zero"] += 1
                    else:
                        seen["inner"] += 1
                    if zero and one and min(zero) == min(one):
                        seen["tie"] += 1
            seen["empty_slice"] += sum(1 for part in rot["slices"] if part["cand_valid"] == 0)
        seen[f"streams_{self.num_streams}"] += 1
        return seen


def junk_prior_word(rng, priors):
    """slot_prior_t of a stream's priors with junk in the slots past 2c. A pass without priors has
    zero in every slot instead."""
    return pack_lanes(list(priors) + [rng.randint(-128, 127) for _ in range(PRIOR_SLOTS - len(priors))], LLR_W)


def record_halves(stream_llrs, lanes):
    streams = []
    for s in range(2 * lanes):
        row = [0] * MAX_SYM_BITS
        llrs = stream_llrs.get(s, [])
        row[:len(llrs)] = llrs
        streams.append(row)
    return [pack_lanes([v for row in streams[h * lanes:(h + 1) * lanes] for v in row], LLR_W) for h in range(2)]


class ModelPairVector:
    """A pair vector of a preprocessed packet: metrics from drsd_pair.pair_lane and the record from
    drsd_pair.detect_pair on the same state, vector and priors."""

    def __init__(self, rng, state, y, desc, priors, spread=None):
        self.num_streams = desc.num_streams
        self.codes = list(desc.qam[:self.num_streams])
        self.llr_scale = desc.llr_scale
        self.lambda_inv = state["lambda_inv"]
        self.ills = None
        self.ill = state["ill"]
        values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
        values.update(num_streams=self.num_streams, qam=list(desc.qam), counter_hyp=desc.counter_hyp,
                      llr_scale=self.llr_scale, erasure=0, pair=1)
        self.tag = pack_fields(TAG_FIELDS, values)
        llrs, details = drsd_pair.detect_pair(state, y, desc, priors, details=True)
        self.stream_llrs = {}
        first = 0
        for stream in range(self.num_streams):
            self.stream_llrs[stream] = llrs[first:first + 2 * self.codes[stream]]
            first += 2 * self.codes[stream]
        streams = None if priors is None else drsd.stream_priors(priors, desc.qam, self.num_streams)
        self.rotations = []
        for coef, detail in zip(drsd_pair.front_pair(state, y, desc.qam, self.num_streams), details):
            perm = coef["perm"]
            pairs, metrics = detail["pairs"], detail["metrics"]
            slices = []
            start = 0
            for size in split_slices(rng, len(pairs), spread or rng.choice(["even", "front", "random"])):
                chosen = range(start, start + size)
                start += size
                cand_valid, cand_word = cand_words([pairs[k][0] for k in chosen], random_points(rng))
                _, cand2_word = cand_words([pairs[k][1] for k in chosen], random_points(rng))
                junk = [rng.randint(DP_MIN, DP_MAX) for _ in range(MAX_CANDS - size)]
                slices.append(dict(cand_valid=cand_valid, cand_word=cand_word, cand2_word=cand2_word,
                                   metric_word=pack_lanes([metrics[k] for k in chosen] + junk, DP_W)))
            words = [junk_prior_word(rng, streams[perm[layer]]) if streams else 0 for layer in (3, 2)]
            self.rotations.append(dict(perm=perm, codes=(coef["layer_qam"][3], coef["layer_qam"][2]), slices=slices,
                                       prior_words=words))

    def halves(self, lanes):
        return record_halves(self.stream_llrs, lanes)

    def kinds(self):
        return Counter({f"streams_{self.num_streams}": 1})


async def send_pair_vector(bench, vec, period=None):
    """Every slice of every rotation on consecutive cycles, then idle up to period cycles."""
    dut = bench.dut
    start = bench.cycle
    count = len(vec.rotations)
    for index, rot in enumerate(vec.rotations):
        last = index == count - 1
        for slice_index, part in enumerate(rot["slices"]):
            dut.metric_valid.value = 1
            dut.metric_rot.value = index
            dut.metric_last_rot.value = int(last)
            dut.metric_qam.value = rot["codes"][0]
            dut.metric_qam2.value = rot["codes"][1]
            dut.metric_lambda_inv.value = ufloat_pack(*vec.lambda_inv)
            dut.metric_ill.value = vec.ills[index] if vec.ills else vec.ill
            dut.metric_tag.value = vec.tag
            dut.metric_perm.value = perm_word(rot["perm"])
            dut.metric_slice.value = slice_index
            dut.metric_last_slice.value = int(slice_index == PAIR_SLICES - 1)
            dut.metric_cand_valid.value = part["cand_valid"]
            dut.metric_cand.value = part["cand_word"]
            dut.metric_cand2.value = part["cand2_word"]
            dut.metric_metric.value = part["metric_word"]
            dut.metric_prior.value = rot["prior_words"][0]
            dut.metric_prior2.value = rot["prior_words"][1]
            if last and slice_index == PAIR_SLICES - 1:
                bench.record_cycle = bench.cycle
                words = vec.halves(bench.lanes)
                first = max(bench.cycle + LATENCY, bench.free_cycle)
                for half in range(2):
                    bench.expected.append(dict(cycle=first + half, half=half, word=words[half], vec=vec))
                bench.free_cycle = first + 2
            await bench.step()
            bench.idle()
    bench.seen.update(vec.kinds())
    while period is not None and bench.cycle - start < period:
        await bench.step()


def model_pair_vectors(rng, name, num_streams, qam, counter_hyp, prior_styles=None, num_sc=4, snr_db=20.0, rho=0.0):
    link = channels.make_link(name, 4, num_streams, qam, num_sc, 2, snr_db, rho=rho)
    scale = rng.choice([1, 16, 255, rng.randint(1, 255)])
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=4, qam=list(link.qam), num_sc=num_sc, num_sym=2,
                      mode=1, counter_hyp=counter_hyp, pair=1, llr_scale=scale,
                      prior=int(prior_styles is not None))
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    vectors = []
    for sym in range(2):
        for sc in range(num_sc):
            state = drsd.unpack_state(*pre.words[sc], LARGE.num_rx)
            y = np.zeros((LARGE.num_rx, 2), dtype=np.int64)
            y[:4] = link.y_port[sym, sc]
            priors = None
            if prior_styles is not None:
                style = rng.choice(prior_styles)
                count = sum(2 * code for code in qam)
                if style == "zero":
                    priors = [0] * count
                elif style == "rails":
                    priors = [rng.choice([-128, -127, 127]) for _ in range(count)]
                else:
                    priors = [rng.randint(-128, 127) for _ in range(count)]
            vectors.append(ModelPairVector(rng, state, y, desc, priors))
    return vectors


# PAIR TESTS
@cocotb.test(**WATCHDOG)
async def pair_vectors_full_rate(dut):
    """One pair vector every 8 cycles, 2 to 4 streams of mixed constellations, every LLR case."""
    rng = random.Random(61)
    bench = Bench(dut)
    await bench.start()
    for _ in range(300):
        await send_pair_vector(bench, PairVector(rng), period=8)
    await bench.drain()
    assert bench.checked == 600
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert all(bench.seen[kind] > 20 for kind in ("empty", "empty_second", "saturated", "zero", "inner", "tie",
                                                   "empty_slice")), bench.seen
    assert all(bench.seen[f"streams_{n}"] > 50 for n in (2, 3, 4)), bench.seen


@cocotb.test(**WATCHDOG)
async def pair_priors_random_and_decisive(dut):
    """Pair vectors with random, rail, agreeing and disagreeing priors on both soft streams."""
    rng = random.Random(62)
    bench = Bench(dut)
    await bench.start()
    for _ in range(300):
        vec = PairVector(rng, prior_style=["random", "rails", "agree", "disagree", "small"])
        await send_pair_vector(bench, vec, period=8)
    await bench.drain()
    assert bench.checked == 600
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert all(bench.seen[kind] > 20 for kind in ("saturated", "zero", "inner", "extrinsic_moved")), bench.seen


@cocotb.test(**WATCHDOG)
async def pair_zero_priors_equal_none(dut):
    """Zero priors on pair vectors give the LLRs without priors."""
    rng = random.Random(63)
    bench = Bench(dut)
    await bench.start()
    for _ in range(150):
        await send_pair_vector(bench, PairVector(rng, prior_style=["zero"]), period=8)
    await bench.drain()
    assert bench.checked == 300


@cocotb.test(**WATCHDOG)
async def pair_empty_partitions(dut):
    """64-QAM and 16-QAM pairs without counter-hypotheses on corner estimates, with and without priors."""
    rng = random.Random(64)
    bench = Bench(dut)
    await bench.start()
    for index in range(160):
        num_streams = rng.randint(2, 4)
        vec = PairVector(rng, num_streams=num_streams, codes=[rng.choice([2, 3, 3]) for _ in range(num_streams)],
                         counter_hyp=0, cand_style=rng.choice(["corner", "corner", "model"]),
                         prior_style=["agree", "rails"] if index % 2 else None)
        await send_pair_vector(bench, vec, period=8)
    await bench.drain()
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert bench.seen["empty"] > 100 and bench.seen["empty_second"] > 100, bench.seen


@cocotb.test(**WATCHDOG)
async def pair_model_packets(dut):
    """Pair metrics of preprocessed packets from the model's lanes, records against detect_pair."""
    rng = random.Random(65)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for case_index, num_streams in enumerate((2, 3, 4, 2, 3, 4, 4, 3)):
        qam = [rng.randint(1, 3) for _ in range(num_streams)]
        styles = None if case_index < 3 else ["random", "rails", "zero"]
        for vec in model_pair_vectors(rng, f"tracker pair {case_index}", num_streams, qam, case_index % 2, styles,
                                      snr_db=rng.choice([8.0, 20.0, 35.0]), rho=rng.choice([0.0, 0.7])):
            await send_pair_vector(bench, vec, period=8)
            total += 1
    await bench.drain()
    assert bench.checked == 2 * total


@cocotb.test(**WATCHDOG)
async def pair_wide_metrics_and_extremes(dut):
    """D' over its whole range, at its rails and tied, on pair vectors with and without priors."""
    rng = random.Random(66)
    bench = Bench(dut)
    await bench.start()
    for metric_style in ("wide", "rails", "ties", "full"):
        for index in range(50):
            vec = PairVector(rng, metric_style=metric_style,
                             prior_style=["rails", "random"] if index % 2 else None)
            await send_pair_vector(bench, vec, period=8)
    await bench.drain()
    dut._log.info("LLR cases: %s", dict(bench.seen))
    assert bench.seen["saturated"] > 50 and bench.seen["tie"] > 20, bench.seen


@cocotb.test(**WATCHDOG)
async def form_changes_after_drain(dut):
    """One-stream and pair vectors in turn, the tracker drained before each change of form."""
    rng = random.Random(67)
    bench = Bench(dut)
    await bench.start()
    count = 0
    for round_index in range(8):
        for _ in range(rng.randint(1, 6)):
            if round_index % 2:
                await send_pair_vector(bench, PairVector(rng), period=8)
            else:
                await bench.vector(Vector(rng), period=4)
            count += 1
        await bench.drain()
    assert bench.checked == 2 * count


@cocotb.test(**WATCHDOG)
async def pair_reset_in_traffic(dut):
    """Reset in the middle of a pair rotation, with records pending and between vectors, then a pair
    vector from the first cycle after it."""
    rng = random.Random(68)
    bench = Bench(dut)
    await bench.start()
    for stop in (None, LATENCY - 1, 2):
        for _ in range(2):
            await send_pair_vector(bench, PairVector(rng, num_streams=4), period=8)
        if stop is None:
            # Two slices of a rotation, cut by the reset in the next cycle.
            vec = PairVector(rng, num_streams=4)
            rot = vec.rotations[0]
            for slice_index in range(2):
                part = rot["slices"][slice_index]
                bench.dut.metric_valid.value = 1
                bench.dut.metric_rot.value = 0
                bench.dut.metric_last_rot.value = 0
                bench.dut.metric_tag.value = vec.tag
                bench.dut.metric_perm.value = perm_word(rot["perm"])
                bench.dut.metric_slice.value = slice_index
                bench.dut.metric_last_slice.value = 0
                bench.dut.metric_cand_valid.value = part["cand_valid"]
                bench.dut.metric_metric.value = part["metric_word"]
                await bench.step()
            bench.idle()
        else:
            for _ in range(stop):
                await bench.step()
        bench.dut.rst_n.value = 0
        bench.expected.clear()
        bench.free_cycle = 0
        await bench.step()
        bench.dut.rst_n.value = 1
        checked = bench.checked
        for _ in range(3):
            await send_pair_vector(bench, PairVector(rng), period=8)
        await bench.drain()
        assert bench.checked == checked + 6


@pytest.mark.parametrize("num_streams", [8, 4])
def test_min_tracker(num_streams):
    run(f"min_tracker_{num_streams}", "gmd_min_tracker_tb", SOURCES, "test_min_tracker",
        Path(__file__).parent, parameters={"NUM_STREAMS": num_streams},
        plusargs=(f"+num_streams={num_streams}",))
