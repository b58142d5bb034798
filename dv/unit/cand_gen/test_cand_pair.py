import random
import re
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import REPO, run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import channels, drsd, drsd_pair, packet  # noqa: E402
from gmd_model.descriptor import LARGE, Descriptor  # noqa: E402
from gmd_model.formats import MODE_DRSD  # noqa: E402
from unit.cand_gen.test_cand_gen import SOURCES  # noqa: E402
from unit.drsd_front.rot_fields import ROT_W, pack_rot, unpack_points, unpack_rot  # noqa: E402
from unit.llr_assembler.tags import TAG_FIELDS, pack_fields  # noqa: E402

PACKAGE = (REPO / "rtl/units/drsd/gmd_drsd_pkg.sv").read_text()
PAIR_LATENCY = int(re.search(r"CAND_PAIR_LATENCY = (\d+);", PACKAGE).group(1))
SLICES = 4
SLICE_CANDS = 18
PERIOD = 4
RHO_INDEX = drsd.PAIR_INDEX[(2, 3)]
Z_MAX = (1 << 25) - 1
G_MAX = (1 << 22) - 1
CODES = (1, 2, 3)
MIXES = [(code_b, code_a) for code_b in CODES for code_a in CODES]


# STIMULUS
def pair_tag(rng, counter_hyp):
    values = {name: rng.getrandbits(width) for name, width in TAG_FIELDS}
    values.update(counter_hyp=counter_hyp, pair=1, erasure=0, qam=[rng.randint(0, 7) for _ in range(8)])
    return pack_fields(TAG_FIELDS, values)


def clamp(value, top):
    return max(-top - 1, min(top, value))


def random_layers(rng, code_b, code_a, z3=None, g3=None):
    """rot_t fields with random soft-layer values, z_3 and g_3 when given."""
    fields = unpack_rot(rng.getrandbits(ROT_W))
    g3 = rng.choice([0, 1, 5, rng.randint(0, 1 << 12), rng.randint(0, G_MAX)]) if g3 is None else g3
    g2 = rng.choice([0, 1, 3, rng.randint(0, 1 << 14), rng.randint(0, G_MAX)])
    if z3 is None:
        z3 = tuple(rng.randint(-Z_MAX - 1, Z_MAX) >> rng.randint(0, 24) for _ in range(2))
    fields["z"][3] = z3
    fields["z"][2] = tuple(rng.randint(-Z_MAX - 1, Z_MAX) >> rng.randint(0, 24) for _ in range(2))
    fields["g"][3] = g3
    fields["g"][2] = g2
    fields["rho"][RHO_INDEX] = tuple(rng.randint(-G_MAX - 1, G_MAX) >> rng.randint(0, 22) for _ in range(2))
    fields["layer_qam"][3] = code_b
    fields["layer_qam"][2] = code_a
    return fields


def real_rotations(name, num_streams, qam, counter_hyp, num_sc=16, snr_db=20.0):
    """rot_t fields of every pair rotation of a packet preprocessed and detected by the model."""
    link = channels.make_link(name, 8, num_streams, qam, num_sc, 1, snr_db)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=8, qam=qam, num_sc=num_sc, num_sym=1,
                      mode=MODE_DRSD, pair=1, counter_hyp=counter_hyp)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    out = []
    for sc in range(num_sc):
        words = pre.words[sc]
        y = [tuple(map(int, v)) for v in link.y_port[0][sc]]
        state = drsd.unpack_state(words[0], words[1], 8)
        entries = drsd_pair.front_pair(state, y, qam, num_streams)
        for rot, entry in enumerate(entries):
            out.append({
                "ill": state["ill"], "lambda_inv": state["lambda_inv"], "mu": entry["mu"], "rho": entry["rho"],
                "s": entry["s"], "g": entry["g"], "z": entry["z"], "layer_qam": entry["layer_qam"],
                "layer_used": [int(u) for u in entry["layer_used"]], "last_rot": int(rot == len(entries) - 1),
                "rot": rot, "perm": entry["perm"]})
    return out


# HARNESS
class PairBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.expected = deque()
        self.current = None
        self.checked = 0
        self.slices = 0
        self.mixes = Counter()
        self.estimates = Counter()
        self.counter_pairs = 0
        self.last_valid_cycle = None
        self.gaps = 0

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
        want = self.current
        if want is None and self.expected and self.expected[0]["cycle"] == self.cycle:
            want = self.current = self.expected.popleft()
            want["got"] = []
        due = want is not None
        assert valid == due, f"cycle {self.cycle}: cand valid {valid}, expected {due}"
        if not valid:
            return
        if self.last_valid_cycle is not None and self.last_valid_cycle != self.cycle - 1:
            self.gaps += 1
        self.last_valid_cycle = self.cycle
        slice_index = self.cycle - want["cycle"]
        context = f"cycle {self.cycle}, slice {slice_index}, {want['context']}"
        assert int(dut.cand_slice.value) == slice_index, f"{context}: slice {int(dut.cand_slice.value)}"
        assert int(dut.cand_last_slice.value) == (slice_index == SLICES - 1), f"{context}: last_slice"
        assert int(dut.cand_rot.value) == want["rot"], f"{context}: rot_t not passed through"
        assert int(dut.cand_tag.value) == want["tag"], f"{context}: tag not passed through"
        flags = int(dut.cand_cand_valid.value)
        count = bin(flags).count("1")
        assert flags == (1 << count) - 1, f"{context}: cand_valid {flags:#x} not packed"
        points_b = unpack_points(int(dut.cand_cand.value))[:count]
        points_a = unpack_points(int(dut.cand_cand2.value))[:count]
        want["got"] += list(zip(points_b, points_a))
        self.slices += 1
        if slice_index < SLICES - 1:
            return

        # The pairs are compared with the model as sets with their counts, because their order and
        # spread over the slices are the unit's own.
        got = want["got"]
        model = want["pairs"]
        assert len(got) == len(set(got)), f"{context}: a pair listed twice in {got}"
        assert len(got) == len(model), f"{context}: {len(got)} pairs, model {len(model)}"
        assert set(got) == set(model), (f"{context}: missing {sorted(set(model) - set(got))}, "
                                        f"extra {sorted(set(got) - set(model))}")
        self.checked += 1
        self.mixes[want["mix"] + (want["ch"],)] += 1
        self.estimates[want["estimates"]] += 1
        base = min(8, 4 ** want["mix"][0]) * min(8, 4 ** want["mix"][1])
        self.counter_pairs += len(model) - (base if want["mix"] != (1, 1) else 16)
        self.current = None

    def drive(self, fields, counter_hyp, rng, context=""):
        rot = pack_rot(fields)
        tag = pair_tag(rng, counter_hyp)
        code_b, code_a = fields["layer_qam"][3], fields["layer_qam"][2]
        pairs, estimates = drsd_pair.candidate_pairs(
            (tuple(fields["z"][3]), fields["g"][3], tuple(fields["z"][2]), fields["g"][2],
             tuple(fields["rho"][RHO_INDEX])), code_b, code_a, counter_hyp)
        self.dut.rot_valid.value = 1
        self.dut.rot_rot.value = rot
        self.dut.rot_tag.value = tag
        self.expected.append({
            "cycle": self.cycle + PAIR_LATENCY, "rot": rot, "tag": tag, "mix": (code_b, code_a), "ch": counter_hyp,
            "pairs": [(tuple(b), tuple(a)) for b, a in pairs], "estimates": estimates,
            "context": (f"z3 {fields['z'][3]} g3 {fields['g'][3]} z2 {fields['z'][2]} g2 {fields['g'][2]} "
                        f"rho {fields['rho'][RHO_INDEX]} codes {code_b}/{code_a} ch {counter_hyp} {context}")})

    def idle(self):
        self.dut.rot_valid.value = 0

    async def send(self, fields, counter_hyp, rng, gap=0, context=""):
        """One pair rotation, then idle so that the next one comes PERIOD + gap cycles later."""
        self.drive(fields, counter_hyp, rng, context)
        await self.step()
        self.idle()
        for _ in range(PERIOD - 1 + gap):
            await self.step()

    async def drain(self):
        self.idle()
        for _ in range(PAIR_LATENCY + SLICES + 2):
            await self.step()
        assert not self.expected and self.current is None


def grid_estimate(g, steps_i, steps_q, divisor):
    """z on the grid of steps g / divisor."""
    return (steps_i * g // divisor, steps_q * g // divisor)


# TESTS
@cocotb.test(**WATCHDOG)
async def pair_random_mixes(dut):
    """Random soft-layer fields in every stream mix, counter_hyp set and clear, random gaps."""
    rng = random.Random(41)
    bench = PairBench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for index in range(1200):
        code_b, code_a = MIXES[index % len(MIXES)]
        fields = random_layers(rng, code_b, code_a)
        if rng.random() < 0.4 and fields["g"][3]:
            g3 = fields["g"][3]
            fields["z"][3] = tuple(clamp(rng.randint(-80, 80) * g3 // 8 + rng.choice([0, 0, 1, -1]), Z_MAX)
                                   for _ in range(2))
        await bench.send(fields, (index // len(MIXES)) % 2, rng, gap=rng.choice([0, 0, 0, 1, 3]))
        sent += 1
    await bench.drain()
    assert bench.checked == sent
    assert all(bench.mixes[mix + (ch,)] > 0 for mix in MIXES for ch in (0, 1)), bench.mixes
    assert bench.counter_pairs > 0


@cocotb.test(**WATCHDOG)
async def pair_real_rotations(dut):
    """Pair rotations of packets preprocessed by the model on random channels, 2 to 4 streams."""
    rng = random.Random(43)
    bench = PairBench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for index in range(36):
        num_streams = 2 + index % 3
        qam = [rng.choice(CODES) for _ in range(num_streams)]
        counter_hyp = (index // 3) % 2
        for fields in real_rotations(f"cand_pair_{index}", num_streams, qam, counter_hyp,
                                     snr_db=rng.choice([5.0, 15.0, 30.0])):
            await bench.send(fields, counter_hyp, rng, gap=rng.choice([0, 0, 2]))
            sent += 1
    await bench.drain()
    assert bench.checked == sent


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def pair_dense_grid(dut):
    """z_3 on a grid from -10 g_3 to 10 g_3 (steps of g_3 / 2, or 5 g_3 / 4 for small g_3) and at far
    points, rho_23 near a level step so that the estimates of a cross its cells, g small and g = 0."""
    rng = random.Random(47)
    bench = PairBench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    cases = [(3, 3, 1 << 12, 1 << 12), (2, 3, 3, 5), (3, 2, 1, 1), (3, 3, 0, 7), (3, 1, 5, 0)]
    for code_b, code_a, g3, g2 in cases:
        steps = range(-40, 41, 2 if g3 > 16 else 5)
        for step_i in steps:
            for step_q in steps:
                fields = random_layers(rng, code_b, code_a, g3=g3)
                fields["g"][2] = g2
                fields["z"][3] = grid_estimate(max(g3, 1), step_i, step_q, 4)
                fields["z"][2] = grid_estimate(max(g2, 1), rng.randint(-40, 40), rng.randint(-40, 40), 4)
                # rho of about a level step moves the estimates of a across its cells
                fields["rho"][RHO_INDEX] = (rng.randint(-2, 2) * max(g2, 1) // 2 + rng.choice([0, 1, -1]),
                                            rng.randint(-2, 2) * max(g2, 1) // 2)
                await bench.send(fields, (step_i + step_q) % 2, rng)
                sent += 1
        # Far outside, on the axis and the diagonal
        for far in ((19, 0), (0, -19), (-19, -19), (40, 3), (-100, 100)):
            fields = random_layers(rng, code_b, code_a, g3=g3)
            fields["g"][2] = g2
            fields["z"][3] = (far[0] * max(g3, 1), far[1] * max(g3, 1))
            fields["z"][2] = (far[1] * max(g2, 1), far[0] * max(g2, 1))
            await bench.send(fields, 1, rng, context=f"far {far}")
            sent += 1
    await bench.drain()
    assert bench.checked == sent


@cocotb.test(**WATCHDOG)
async def pair_back_to_back(dut):
    """Pair rotations every 4 cycles with z_3 near edges and corners, so most need 11 conditional
    estimates, and no gap between their slices."""
    rng = random.Random(53)
    bench = PairBench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for index in range(600):
        code_b, code_a = rng.choice([(3, 3), (3, 3), (3, 2), (3, 1), (2, 3)])
        g3 = rng.choice([1, 7, 1 << 10, rng.randint(1, G_MAX)])
        fields = random_layers(rng, code_b, code_a, g3=g3)
        top = (1 << code_b) - 1
        edge = rng.choice([top + 1, top + 3, 19, 4 * top])
        z_i = rng.choice([-1, 1]) * edge * g3 + rng.randint(-g3 // 2, g3 // 2)
        z_q = rng.randint(-top, top) * g3 + rng.randint(-g3, g3)
        fields["z"][3] = (clamp(z_i, Z_MAX), clamp(z_q, Z_MAX)) if index % 2 else (clamp(z_q, Z_MAX), clamp(z_i, Z_MAX))
        await bench.send(fields, 1, rng)
        sent += 1
    await bench.drain()
    assert bench.checked == sent
    assert bench.gaps == 0, f"{bench.gaps} gaps between the slices of back-to-back rotations"
    assert bench.slices == SLICES * sent
    assert bench.estimates[11] > 0, bench.estimates


@cocotb.test(**WATCHDOG)
async def pair_reset_in_traffic(dut):
    """Reset drops pair rotations in flight, and a rotation in the first cycle after reset is exact."""
    rng = random.Random(59)
    bench = PairBench(dut)
    await bench.start()
    await bench.step()
    sent = 0
    for cut in (3, 11, 26):
        for _ in range(4):
            await bench.send(random_layers(rng, *rng.choice(MIXES)), 1, rng)
            sent += 1
        for _ in range(cut % PERIOD):
            await bench.step()
        dut.rst_n.value = 0
        dropped = [e for e in bench.expected if e["cycle"] > bench.cycle]
        sent -= len(dropped) + (1 if bench.current is not None else 0)
        bench.expected = deque(e for e in bench.expected if e["cycle"] <= bench.cycle)
        bench.current = None
        await bench.step()
        dut.rst_n.value = 1
        for _ in range(3):
            await bench.send(random_layers(rng, *rng.choice(MIXES)), 1, rng)
            sent += 1
        await bench.drain()
    assert bench.checked == sent


def test_cand_pair():
    run("cand_gen", "gmd_cand_gen_tb", SOURCES, "test_cand_pair", Path(__file__).parent)
