import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import lib_files, run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import drsd  # noqa: E402
from unit.drsd_front.rot_fields import MAX_CANDS, ROT_W, pack_rot, unpack_points, unpack_rot  # noqa: E402
from unit.llr_assembler.tags import TAG_FIELDS, pack_fields  # noqa: E402

LATENCY = 8
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    *lib_files(),
    "rtl/if/gmd_rot_if.sv",
    "rtl/if/gmd_cand_if.sv",
    "rtl/units/drsd/gmd_cand_gen_axis.sv",
    "rtl/units/drsd/gmd_cand_gen_member.sv",
    "rtl/units/drsd/gmd_cand_pair_shape.sv",
    "rtl/units/drsd/gmd_cand_pair_near.sv",
    "rtl/units/drsd/gmd_cand_pair_counter.sv",
    "rtl/units/drsd/gmd_cand_pair_est.sv",
    "rtl/units/drsd/gmd_cand_pair.sv",
    "rtl/units/drsd/gmd_cand_gen.sv",
    "dv/checkers/gmd_cand_gen_chk.sv",
    "dv/unit/cand_gen/gmd_cand_gen_tb.sv",
]
Z_MAX = (1 << 25) - 1
G_MAX = (1 << 22) - 1


# STIMULUS
def random_rotation(rng, z3, g3, code):
    """rot_t with random fields around the soft layer's z, g and constellation."""
    fields = unpack_rot(rng.getrandbits(ROT_W))
    fields["z"][3] = z3
    fields["g"][3] = g3
    fields["layer_qam"][3] = code
    return pack_rot(fields)


def random_tag(rng, counter_hyp):
    values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
    values.update(counter_hyp=counter_hyp, pair=0, qam=[rng.randint(0, 7) for _ in range(8)])
    return pack_fields(TAG_FIELDS, values)


def random_soft(rng):
    g3 = rng.choice([0, 1, 3, rng.randint(0, 1 << 10), rng.randint(0, 1 << 18), rng.randint(0, G_MAX)])
    if g3 and rng.random() < 0.4:
        # On or next to a level, a midpoint or a quarter step
        z3 = tuple(rng.randint(-40, 40) * g3 // 4 + rng.choice([0, 0, 1, -1]) for _ in range(2))
        z3 = tuple(max(-Z_MAX - 1, min(Z_MAX, v)) for v in z3)
    else:
        z3 = tuple(rng.randint(-Z_MAX - 1, Z_MAX) >> rng.randint(0, 24) for _ in range(2))
    return z3, g3


def sweep_axis(g3):
    """z values over all cells of an axis and past the outer levels, every tie exactly."""
    values = {k * g3 // 4 for k in range(-40, 41)}
    values |= {k * g3 + d for k in range(-9, 10) for d in (-1, 1)}
    return sorted(v for v in values if -Z_MAX - 1 <= v <= Z_MAX)


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.expected = deque()
        self.checked = 0
        self.counter_seen = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rot_valid.value = 0
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        valid = int(dut.cand_valid.value)
        due = self.expected and self.expected[0]["cycle"] == self.cycle
        assert valid == bool(due), f"cycle {self.cycle}: cand valid {valid}, expected {bool(due)}"
        if not valid:
            return
        want = self.expected.popleft()
        assert int(dut.cand_rot.value) == want["rot"], f"cycle {self.cycle}: rot_t not passed through"
        assert int(dut.cand_tag.value) == want["tag"], f"cycle {self.cycle}: tag not passed through"
        flags = int(dut.cand_cand_valid.value)
        count = bin(flags).count("1")
        assert flags == (1 << count) - 1, f"cycle {self.cycle}: cand_valid {flags:#x} not packed"
        got = unpack_points(int(dut.cand_cand.value))[:count]
        model = want["cands"]

        # The detector takes the candidates in any order, so they are compared with the model as
        # a set plus a count. The order is still checked where the unit's fixed order agrees with
        # the model's: point index order below 64-QAM, and at 64-QAM the nearest point first and
        # the counter-hypotheses after the 16 in bit order.
        context = f"cycle {self.cycle}: z3 {want['z3']} g3 {want['g3']} code {want['code']} ch {want['ch']}"
        assert count == len(model), f"{context}: {count} candidates, model {len(model)}"
        assert sorted(got) == sorted(model), f"{context}: {got} != {model}"
        if want["code"] < 3:
            assert got == model, f"{context}: not in point index order"
        else:
            assert got[0] == model[0], f"{context}: nearest point not first"
            assert got[16:] == model[16:], f"{context}: counter-hypotheses out of bit order"
            self.counter_seen += count - 16
        self.checked += 1

    def drive(self, z3, g3, code, ch, rng):
        rot = random_rotation(rng, z3, g3, code)
        tag = random_tag(rng, ch)
        self.dut.rot_valid.value = 1
        self.dut.rot_rot.value = rot
        self.dut.rot_tag.value = tag
        self.expected.append({"cycle": self.cycle + LATENCY, "rot": rot, "tag": tag, "z3": z3, "g3": g3,
                              "code": code, "ch": ch,
                              "cands": [tuple(p) for p in drsd.candidates(z3, g3, code, ch)]})

    def idle(self):
        self.dut.rot_valid.value = 0

    async def drain(self):
        self.idle()
        for _ in range(LATENCY + 3):
            await self.step()
        assert not self.expected


# TESTS
@cocotb.test(**WATCHDOG)
async def random_rotations(dut):
    """Random z_3 and g_3 on all three constellations, counter-hypotheses set and clear, random gaps."""
    rng = random.Random(29)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for index in range(4000):
        z3, g3 = random_soft(rng)
        code = rng.choice([1, 2, 3, 3, 3])
        bench.drive(z3, g3, code, rng.randint(0, 1), rng)
        sent += 1
        await bench.step()
        bench.idle()
        while rng.random() < 0.2:
            await bench.step()
    await bench.drain()
    assert bench.checked == sent
    assert bench.counter_seen > 0


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def sweep_64qam(dut):
    """Every cell and edge class on a quarter-step grid with exact ties, then a finer grid of one quadrant."""
    rng = random.Random(31)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for g3 in (1 << 16, 3 * (1 << 12) + 4):
        axis = sweep_axis(g3)
        for z_i in axis:
            for z_q in axis:
                bench.drive((z_i, z_q), g3, 3, sent % 2 if g3 == 1 << 16 else 1, rng)
                sent += 1
                await bench.step()

    # Steps of g_3 / 16 from the centre to past the outer level, in one quadrant
    g3 = 1 << 14
    axis = [k * g3 // 16 for k in range(0, 137)]
    for z_i in axis:
        for z_q in axis:
            bench.drive((z_i, z_q), g3, 3, 1, rng)
            sent += 1
            await bench.step()
    await bench.drain()
    assert bench.checked == sent


@cocotb.test(**WATCHDOG)
async def full_scale(dut):
    """Full-scale z against the largest g, where the level weights are widest, and exact ties there."""
    rng = random.Random(41)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    edges = [-Z_MAX - 1, -Z_MAX, -(1 << 24), -1, 0, 1, 1 << 24, Z_MAX - 1, Z_MAX]
    for g3 in (G_MAX, G_MAX - 1, 3 << 12, 1, 0):
        for z_i in edges:
            for z_q in edges:
                bench.drive((z_i, z_q), g3, 3, sent % 2, rng)
                sent += 1
                await bench.step()

    # On and next to every level and midpoint at the largest gains
    for g3 in (G_MAX, G_MAX - 1):
        for k in range(-8, 9):
            for delta in (-1, 0, 1):
                z = max(-Z_MAX - 1, min(Z_MAX, k * g3 + delta))
                bench.drive((z, rng.choice(edges)), g3, 3, 1, rng)
                sent += 1
                await bench.step()
                bench.drive((rng.choice(edges), z), g3, 3, 1, rng)
                sent += 1
                await bench.step()
    await bench.drain()
    assert bench.checked == sent


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset drops rotations in flight, and a rotation in the first cycle after reset is exact."""
    rng = random.Random(37)
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for cut in (2, 5, 9):
        for _ in range(cut):
            z3, g3 = random_soft(rng)
            bench.drive(z3, g3, 3, 1, rng)
            sent += 1
            await bench.step()
        bench.idle()
        dut.rst_n.value = 0
        kept = deque(e for e in bench.expected if e["cycle"] <= bench.cycle)
        sent -= len(bench.expected) - len(kept)
        bench.expected = kept
        await bench.step()
        dut.rst_n.value = 1
        for _ in range(4):
            z3, g3 = random_soft(rng)
            bench.drive(z3, g3, rng.randint(1, 3), 1, rng)
            sent += 1
            await bench.step()
        await bench.drain()
    assert bench.checked == sent


def test_cand_gen():
    run("cand_gen", "gmd_cand_gen_tb", SOURCES, "test_cand_gen", Path(__file__).parent)
