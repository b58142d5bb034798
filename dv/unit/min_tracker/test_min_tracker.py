import random
from collections import Counter, deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.runner import run
from common.watchdog import WATCHDOG
from unit.llr_assembler.tags import MAX_SYM_BITS, TAG_FIELDS, pack_fields
from unit.sic.rot_bus import D_W, DP_W, MAX_CANDS, cand_words

from gmd_model import drsd  # noqa: E402  (path set up by rot_bus)
from gmd_model.formats import LLR_MAX, LLR_W, pack_lanes, ufloat_pack, unpack_lanes  # noqa: E402

LATENCY = 9  # last rotation in to half 0 out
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
                      llr_scale=self.llr_scale, erasure=0)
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

    async def vector(self, vec, rng=None, gap_chance=0.0, period=None):
        dut = self.dut
        start = self.cycle
        for index, rot in enumerate(vec.rotations):
            last = index == vec.num_streams - 1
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


@pytest.mark.parametrize("num_streams", [8, 4])
def test_min_tracker(num_streams):
    run(f"min_tracker_{num_streams}", "gmd_min_tracker_tb", SOURCES, "test_min_tracker",
        Path(__file__).parent, parameters={"NUM_STREAMS": num_streams},
        plusargs=(f"+num_streams={num_streams}",))
