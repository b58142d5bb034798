import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import REPO, run
from unit.drsd_front.rot_fields import unpack_points

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "rtl/units/drsd/gmd_cand_pair_shape.sv",
    "rtl/units/drsd/gmd_cand_pair_near.sv",
    "dv/unit/cand_gen/gmd_cand_pair_near_tb.sv",
]
# The engine's stage count, read from the RTL
LATENCY = int(re.search(r"localparam int unsigned STAGES = (\d+);",
                        (REPO / "rtl/units/drsd/gmd_cand_pair_near.sv").read_text()).group(1))
IN_W = 28
Z_MAX = (1 << (IN_W - 1)) - 1
G_MAX = (1 << 22) - 1
BASE = 8


# BRUTE FORCE
# Every point of the constellation is ranked on the DRSD key, written out from its definition.
def levels_of(code):
    count = 1 << code
    return [2 * index - (count - 1) for index in range(count)]


def eight_nearest(z, g, code):
    levels = levels_of(code)
    points = [(a_i, a_q) for a_i in levels for a_q in levels]

    def key(n):
        off_i = z[0] - g * points[n][0]
        off_q = z[1] - g * points[n][1]
        return off_i * off_i + off_q * off_q, abs(off_i), n

    ranked = sorted(range(len(points)), key=key)
    return [points[n] for n in ranked[:min(BASE, len(points))]]


def axis_order(value, g, code):
    """Levels of one axis by distance, the lower level first on a tie."""
    return sorted(levels_of(code), key=lambda level: (abs(value - g * level), level))


def grid(level):
    return (level + 7) // 2


def shape_of(points, z, g, code):
    """Row lengths of the points in the rank grid, longest first."""
    order_i = axis_order(z[0], g, code)
    rows = [0] * len(order_i)
    for point in points:
        rows[order_i.index(point[0])] += 1
    return tuple(length for length in rows if length)


# Staircase shapes that dense_grid reaches, per constellation. A scan of estimates on steps of 1/8
# level out to 12 levels and on coarser steps out to 300 levels reached no others, and seven of the
# 22 staircases of 8 cells (such as rows of 6, 1 and 1) never occurred in it.
REACHED_SHAPES = {1: 1, 2: 7, 3: 15}


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.pending = deque()
        self.checked = 0
        self.shapes = {code: set() for code in (1, 2, 3)}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        for _ in range(2):
            await FallingEdge(self.dut.clk)

    async def send(self, z, g, code):
        self.dut.in_z_i.value = z[0]
        self.dut.in_z_q.value = z[1]
        self.dut.in_g.value = g
        self.dut.in_code.value = code
        self.pending.append((z, g, code))
        await FallingEdge(self.dut.clk)
        if len(self.pending) == LATENCY:
            self.check(*self.pending.popleft())

    def check(self, z, g, code):
        dut = self.dut
        context = f"z {z} g {g} code {code}"
        want = eight_nearest(z, g, code)
        self.shapes[code].add(shape_of(want, z, g, code))
        flags = int(dut.out_valid.value)
        count = bin(flags).count("1")
        assert flags == (1 << count) - 1, f"{context}: valid {flags:#x} not packed"
        got = unpack_points(int(dut.out_point.value), BASE)[:count]
        assert count == len(want), f"{context}: {count} points, expected {len(want)}"
        assert sorted(got) == sorted(want), f"{context}: {sorted(got)} != {sorted(want)}"
        assert got[0] == want[0], f"{context}: nearest {got[0]}, expected {want[0]}"
        for axis, name in ((0, "i"), (1, "q")):
            order = int(getattr(dut, f"out_order_{name}").value)
            levels = axis_order(z[axis], g, code)
            got_order = [(order >> (3 * p)) & 7 for p in range(len(levels))]
            assert got_order == [grid(level) for level in levels], f"{context}: {name} order {got_order}"
            used = int(getattr(dut, f"out_used_{name}").value)
            want_used = sum(1 << level for level in {grid(point[axis]) for point in want})
            assert used == want_used, f"{context}: {name} levels {used:#x}, expected {want_used:#x}"
        self.checked += 1


async def sweep(bench, estimates):
    sent = 0
    for z, g, code in estimates:
        await bench.send(z, g, code)
        sent += 1
    while bench.pending:
        await FallingEdge(bench.dut.clk)
        bench.check(*bench.pending.popleft())
    return sent


def clamp(value):
    return max(-Z_MAX - 1, min(Z_MAX, value))


# TESTS
@cocotb.test(timeout_time=4000, timeout_unit="us")
async def dense_grid(dut):
    """Estimates on quarter steps of g over and far past every constellation, every tie exact."""
    bench = Bench(dut)
    await bench.start()
    estimates = []
    g = 1 << 12
    steps = range(-44, 45)
    estimates += [((i * g // 4, q * g // 4), g, 3) for i in steps for q in steps]
    for code in (1, 2):
        estimates += [((i * g // 2, q * g // 2), g, code) for i in range(-16, 17) for q in range(-16, 17)]
    # Far outside, such as (19, 0), on the axes, the diagonals and at full scale
    for code in (1, 2, 3):
        for far in ((19, 0), (0, 19), (-19, 0), (0, -19), (19, 19), (-19, 19), (19, -1), (-1, 16), (16, 1),
                    (100, 3), (-1000, -7)):
            estimates.append(((far[0] * g, far[1] * g), g, code))
        for z in ((Z_MAX, 0), (-Z_MAX - 1, Z_MAX), (Z_MAX, Z_MAX), (-Z_MAX - 1, -Z_MAX - 1)):
            estimates += [(z, G_MAX, code), (z, 1, code), (z, 0, code)]
    sent = await sweep(bench, estimates)
    assert bench.checked == sent
    seen = {code: len(shapes) for code, shapes in bench.shapes.items()}
    assert seen == REACHED_SHAPES, f"staircase shapes seen {seen}, expected {REACHED_SHAPES}"


@cocotb.test(**WATCHDOG)
async def small_and_zero_gain(dut):
    """g of 0 to 3 with z on every integer near the grid, where most distances tie."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(61)
    estimates = []
    for code in (1, 2, 3):
        for g in (1, 2, 3):
            span = range(-(8 * g + 3), 8 * g + 4)
            estimates += [((i, q), g, code) for i in span for q in span]
        estimates += [((rng.randint(-Z_MAX - 1, Z_MAX), rng.randint(-Z_MAX - 1, Z_MAX)), 0, code)
                      for _ in range(100)]
        estimates += [((rng.randint(-5, 5), rng.randint(-5, 5)), 0, code) for _ in range(30)]
    sent = await sweep(bench, estimates)
    assert bench.checked == sent


@cocotb.test(**WATCHDOG)
async def random_estimates(dut):
    """Random estimates and gains over the whole input range, one per cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(67)
    estimates = []
    for _ in range(6000):
        g = rng.choice([rng.randint(0, G_MAX), rng.randint(0, 1 << 12), rng.randint(0, 64)])
        if g and rng.random() < 0.5:
            z = tuple(clamp(rng.randint(-80, 80) * g // 8 + rng.choice([0, 0, 1, -1])) for _ in range(2))
        else:
            z = tuple(rng.randint(-Z_MAX - 1, Z_MAX) >> rng.randint(0, 26) for _ in range(2))
        estimates.append((z, g, rng.choice((1, 2, 3))))
    sent = await sweep(bench, estimates)
    assert bench.checked == sent


def test_cand_pair_near():
    run("cand_pair_near", "gmd_cand_pair_near_tb", SOURCES, "test_cand_pair_near", Path(__file__).parent)
