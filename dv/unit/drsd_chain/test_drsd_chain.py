import random
from collections import Counter, deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.runner import lib_files, run
from common.watchdog import WATCHDOG
from unit.llr_assembler.tags import MAX_SYM_BITS, TAG_FIELDS, pack_fields

from gmd_model import channels, drsd, packet, priors  # noqa: E402  (path set up by tags)
from gmd_model.descriptor import LARGE, Descriptor  # noqa: E402
from gmd_model.formats import CPLX_W, IQ_W, LLR_MAX, LLR_W, MODE_DRSD, pack_complex, pack_lanes  # noqa: E402

NUM_RX = 8
LANES = 4
# Half 0 in to half 0 out: front end 35 + N - 1, candidate generator 8, SIC array 17, tracker 9
CHAIN_LATENCY = 68
SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    *lib_files(),
    "rtl/units/drsd/gmd_sic_pkg.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_rot_if.sv",
    "rtl/if/gmd_cand_if.sv",
    "rtl/if/gmd_metric_if.sv",
    "rtl/if/gmd_llr_if.sv",
    "rtl/units/gmd_lindet_round.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/drsd/gmd_drsd_front_mf.sv",
    "rtl/units/drsd/gmd_drsd_front_rot.sv",
    "rtl/units/drsd/gmd_drsd_front.sv",
    "rtl/units/drsd/gmd_cand_gen_axis.sv",
    "rtl/units/drsd/gmd_cand_gen_member.sv",
    "rtl/units/drsd/gmd_cand_pair_shape.sv",
    "rtl/units/drsd/gmd_cand_pair_near.sv",
    "rtl/units/drsd/gmd_cand_pair_counter.sv",
    "rtl/units/drsd/gmd_cand_pair_est.sv",
    "rtl/units/drsd/gmd_cand_pair.sv",
    "rtl/units/drsd/gmd_cand_gen.sv",
    "rtl/units/drsd/gmd_sic_layer.sv",
    "rtl/units/drsd/gmd_sic_lane.sv",
    "rtl/units/drsd/gmd_sic_coef.sv",
    "rtl/units/drsd/gmd_sic_array.sv",
    "rtl/units/drsd/gmd_min_tracker_tree.sv",
    "rtl/units/drsd/gmd_min_tracker.sv",
    "dv/checkers/gmd_drsd_front_chk.sv",
    "dv/checkers/gmd_cand_gen_chk.sv",
    "dv/checkers/gmd_sic_array_chk.sv",
    "dv/checkers/gmd_min_tracker_chk.sv",
    "dv/unit/drsd_chain/gmd_drsd_chain_tb.sv",
]


# STIMULUS
class Vector:
    """One DRSD vector with its prior record and the model's record, stream-major lanes."""

    def __init__(self, words, y, desc, tag, prior):
        self.words = words
        self.y = y
        self.tag = tag
        self.prior = prior
        self.num_streams = desc.num_streams
        state = drsd.unpack_state(words[0], words[1], NUM_RX)
        self.ill = int(state["ill"])
        self.llrs = drsd.detect(state, np.asarray(y, dtype=np.int64), desc,
                                None if prior is None else list(prior))
        self.moved = 0
        if prior is not None:
            plain = drsd.detect(state, np.asarray(y, dtype=np.int64), desc)
            self.moved = sum(1 for a, b in zip(self.llrs, plain) if a != b)
            assert any(prior) or self.moved == 0, "zero priors changed the model's record"
        lanes = [[0] * MAX_SYM_BITS for _ in range(2 * LANES)]
        first = 0
        for stream in range(desc.num_streams):
            size = 2 * desc.qam[stream]
            lanes[stream][:size] = self.llrs[first:first + size]
            first += size
        self.halves = [pack_lanes([v for row in lanes[h * LANES:(h + 1) * LANES] for v in row], LLR_W)
                       for h in range(2)]
        self.prior_word = 0
        if prior is not None:
            # The sequencer reads -128 as -127 before the detector sees it.
            self.prior_word = priors.prior_rec_word(np.maximum(prior, -LLR_MAX), desc.qam, desc.num_streams)


def packet_vectors(rng, name, num_streams, qam, counter_hyp, style, num_sc=12, snr_db=15.0, rho=0.0):
    link = channels.make_link(name, NUM_RX, num_streams, qam, num_sc, 2, snr_db, rho=rho)
    scale = rng.choice([1, 16, 255, rng.randint(1, 255)])
    desc = Descriptor(pkt_id=rng.getrandbits(8), num_streams=num_streams, num_rx=NUM_RX, qam=list(qam),
                      num_sc=num_sc, num_sym=2, mode=MODE_DRSD, counter_hyp=counter_hyp, llr_scale=scale,
                      prior=int(style != "none"))
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    bits = priors.transmitted_bits(link)
    count = bits.shape[-1]
    seed = f"{name} priors"
    if style == "random":
        values = priors.random_priors(seed, bits.shape)
    elif style == "agree":
        values = priors.agreeing_priors(bits, seed)
    elif style == "disagree":
        values = priors.disagreeing_priors(bits, seed)
    elif style == "saturated":
        values = priors.saturated_priors(seed, bits.shape, bits, agree=rng.random() < 0.5)
    else:
        values = np.zeros(bits.shape, dtype=np.int64)
    vectors = []
    for sym in range(2):
        for sc in range(num_sc):
            tag_values = {field: rng.getrandbits(width) for field, width in TAG_FIELDS}
            tag_values.update(num_streams=num_streams, qam=list(qam) + [0] * (8 - num_streams), pair=0,
                              counter_hyp=counter_hyp, erasure=0, llr_scale=scale, rec_llrs=count)
            tag = pack_fields(TAG_FIELDS, tag_values)
            y = [tuple(map(int, v)) for v in link.y_port[sym][sc]]
            prior = None if style == "none" else [int(v) for v in values[sym, sc]]
            vectors.append(Vector(pre.words[sc], y, desc, tag, prior))
    return vectors


# HARNESS
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.expected = deque()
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
        self.dut.det_valid.value = 0
        self.dut.det_half.value = 0
        self.dut.det_prior.value = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        if not int(dut.llr_valid.value):
            return
        assert self.expected, f"cycle {self.cycle}: a record half nobody sent"
        vec, half, due = self.expected.popleft()
        where = f"cycle {self.cycle} half {half}"
        assert self.cycle == due, f"{where}: expected in cycle {due}"
        assert int(dut.llr_half.value) == half, where
        assert int(dut.llr_tag.value) == vec.tag, where
        assert int(dut.llr_ill.value) == vec.ill, where
        got = int(dut.llr_llr.value)
        if got != vec.halves[half]:
            got_lanes = [(got >> (LLR_W * n)) & 0xFF for n in range(LANES * MAX_SYM_BITS)]
            want_lanes = [(vec.halves[half] >> (LLR_W * n)) & 0xFF for n in range(LANES * MAX_SYM_BITS)]
            bad = [(n // MAX_SYM_BITS, n % MAX_SYM_BITS, g, w) for n, (g, w) in enumerate(zip(got_lanes, want_lanes))
                   if g != w]
            raise AssertionError(f"{where}: (stream, lane, got, expected) {bad[:6]}")
        self.checked += 1

    async def vector(self, vec, gap):
        dut = self.dut
        y_word = pack_lanes([pack_complex(re, im, IQ_W) for re, im in vec.y], CPLX_W)
        start = self.cycle
        for half in range(2):
            dut.det_valid.value = 1
            dut.det_half.value = half
            dut.det_y.value = y_word
            dut.det_state.value = vec.words[half]
            dut.det_tag.value = vec.tag
            dut.det_prior.value = vec.prior_word
            self.expected.append((vec, half, start + CHAIN_LATENCY + vec.num_streams + half))
            await self.step()
        self.idle()
        for _ in range(gap):
            await self.step()
        saturated = sum(1 for v in vec.llrs if abs(v) == LLR_MAX)
        self.seen["llrs"] += len(vec.llrs)
        self.seen["saturated"] += saturated
        self.seen["moved_by_prior"] += vec.moved

    async def drain(self):
        for _ in range(120):
            await self.step()
        assert not self.expected, f"{len(self.expected)} halves never came"


CASES = [
    (4, [3, 3, 3, 3], 1, "agree"), (4, [3, 2, 1, 3], 0, "disagree"), (3, [2, 3, 1], 1, "random"),
    (2, [3, 3], 0, "saturated"), (1, [3], 1, "random"), (4, [1, 2, 3, 2], 1, "none"),
    (3, [3, 3, 3], 0, "agree"), (2, [2, 1], 1, "zero"), (4, [3, 3, 3, 3], 0, "saturated"),
]


# TESTS
@cocotb.test(**WATCHDOG)
async def packets_with_priors(dut):
    """Preprocessed packets of 1 to 4 streams through all four units, with random, agreeing,
    disagreeing, saturated and zero priors and without PRIOR, one vector every 4 cycles and with gaps.
    Every record must equal drsd.detect with the same priors, 68 + N cycles after its half 0. No
    stream count drops by 3 between neighbours, so no record waits in the tracker's queue."""
    rng = random.Random(51)
    bench = Bench(dut)
    await bench.start()
    total = 0
    for index, (num_streams, qam, counter_hyp, style) in enumerate(CASES):
        vectors = packet_vectors(rng, f"drsd chain {index}", num_streams, qam, counter_hyp, style,
                                 snr_db=rng.choice([5.0, 15.0, 30.0]), rho=rng.choice([0.0, 0.7]))
        for vec in vectors:
            await bench.vector(vec, rng.choice([2, 2, 2, 5]))
            total += 2
    await bench.drain()
    assert bench.checked == total
    dut._log.info("%d halves checked, %s", bench.checked, dict(bench.seen))
    assert bench.seen["saturated"] > 0 and bench.seen["moved_by_prior"] > 500, bench.seen


def test_drsd_chain():
    run("drsd_chain", "gmd_drsd_chain_tb", SOURCES, "test_drsd_chain", Path(__file__).parent,
        parameters={"NUM_RX": NUM_RX, "NUM_STREAMS": 2 * LANES})
