"""gmd_llr_assembler: packing against the model's record packer, credits and backpressure."""

import random
import re
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import REPO, rtl_files, run
from unit.llr_assembler.tags import MAX_SYM_BITS, expected_beats, half_word, random_llrs, random_qam, tag_word

from gmd_model import record  # noqa: E402  (path set up by tags)
from gmd_model.record import Beat  # noqa: E402

DEPTH = int(re.search(r"\bDEPTH\s*=\s*(\d+)",
                      (REPO / "rtl/units/gmd_llr_assembler.sv").read_text()).group(1))
PATH_MMSE, PATH_DRSD, PATH_ERASE = range(3)
PORTS = {PATH_MMSE: "demap", PATH_DRSD: "drsd", PATH_ERASE: "erase"}


class Harness:
    """Sequencer and demapper stand-ins on the inputs, a sink with a tready pattern on the output."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.streams = len(dut.demap_llr) // (MAX_SYM_BITS * 8) * 2
        self.credits = DEPTH
        self.pending = deque()  # halves still to drive: (path, half, llr word, ill, tag)
        self.expected = deque()  # beats in output order
        self.events = deque()  # (pkt_id, path, last) per record
        self.beats_out = 0
        self.returns = 0
        self.records = 0
        self.stall_cycles = 0
        self.sent = 0

    def idle(self):
        for port in PORTS.values():
            getattr(self.dut, f"{port}_valid").value = 0
            getattr(self.dut, f"{port}_half").value = 0
            getattr(self.dut, f"{port}_llr").value = 0
            getattr(self.dut, f"{port}_ill").value = 0
            getattr(self.dut, f"{port}_tag").value = 0
        self.dut.m_axis_llr_tready.value = 0

    def queue_vector(self, pkt_id, sym, sc, qam, num_streams, erasure, first=0, last=0, gap=False,
                     drsd=False):
        """Spend the record's credits and queue its two halves, with an optional idle cycle between."""
        path = PATH_ERASE if erasure else PATH_DRSD if drsd else PATH_MMSE
        count = record.record_llr_count(qam, num_streams)
        beats = record.record_beats(count)
        assert self.credits >= beats
        self.credits -= beats
        lanes = random_llrs(self.rng, qam, num_streams)
        if erasure:
            lanes = [[0] * MAX_SYM_BITS for _ in lanes]
        ills = (0, 0) if erasure else (self.rng.getrandbits(1), self.rng.getrandbits(1))
        tag = tag_word(pkt_id=pkt_id, sym=sym, sc=sc, first=first, last=last, erasure=erasure,
                       num_streams=num_streams, qam=qam, llr_scale=self.rng.getrandbits(8),
                       rec_llrs=count)
        half = self.streams // 2
        self.pending.append((path, 0, half_word(lanes, 0, half), ills[0], tag))
        if gap:
            self.pending.append(None)
        self.pending.append((path, 1, half_word(lanes, 1, half), ills[1], tag))
        self.expected.extend(expected_beats(lanes, qam, num_streams, pkt_id, sym, sc,
                                            ill=ills[0] | ills[1], erasure=erasure, first=first,
                                            last=last))
        self.events.append((pkt_id, path, last))
        self.sent += 1

    def drive_input(self):
        dut = self.dut
        for port in PORTS.values():
            getattr(dut, f"{port}_valid").value = 0
        if not self.pending:
            return
        item = self.pending.popleft()
        if item is None:
            return
        path, half, llr, ill, tag = item
        port = PORTS[path]
        getattr(dut, f"{port}_valid").value = 1
        getattr(dut, f"{port}_half").value = half
        getattr(dut, f"{port}_llr").value = llr
        getattr(dut, f"{port}_ill").value = ill
        getattr(dut, f"{port}_tag").value = tag

    def check_outputs(self, ready):
        """Check this cycle's outputs and set tready for the coming edge."""
        dut = self.dut
        if int(dut.beat_return.value):
            self.returns += 1
            self.credits += 1
        if int(dut.rec_done.value):
            pkt_id, path, last = self.events.popleft()
            assert int(dut.rec_path.value) == path
            assert int(dut.cmpl_rec.value) == 1
            assert int(dut.cmpl_rec_id.value) == pkt_id
            assert int(dut.cmpl_rec_erasure.value) == int(path == PATH_ERASE)
            assert int(dut.cmpl_rec_last.value) == last
            self.records += 1
        else:
            assert int(dut.cmpl_rec.value) == 0
        valid = int(dut.m_axis_llr_tvalid.value)
        dut.m_axis_llr_tready.value = int(ready)
        if valid and ready:
            got = Beat(tdata=int(dut.m_axis_llr_tdata.value), tkeep=int(dut.m_axis_llr_tkeep.value),
                       tuser=int(dut.m_axis_llr_tuser.value), tlast=int(dut.m_axis_llr_tlast.value))
            want = self.expected.popleft()
            assert got == want, f"beat {self.beats_out}: got {got}, expected {want}"
            self.beats_out += 1
        return valid


async def start(dut, rng):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    harness = Harness(dut, rng)
    harness.idle()
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return harness


def ready_pattern(rng, cycle):
    """Random tready with long-held low stretches."""
    phase = (cycle // 500) % 3
    if phase == 0:
        return rng.random() < 0.7
    if phase == 1:
        return (cycle % 200) >= 150
    return rng.random() < 0.3


@cocotb.test(**WATCHDOG)
async def random_records_under_backpressure(dut):
    """Mixed constellations, stream counts and erasures with random and long-held backpressure."""
    rng = random.Random(21)
    harness = await start(dut, rng)
    streams = harness.streams
    pkt_id = 0
    vector = 0
    qam = random_qam(rng, 1, streams)
    num_streams = streams
    erasure = 0
    drsd = False
    cycle = 0
    while cycle < 6000:
        if cycle < 5000 and not harness.pending and rng.random() < 0.6:
            if vector % 7 == 0:
                pkt_id = (pkt_id + 1) & 0xFF
                num_streams = rng.randint(1, streams)
                qam = random_qam(rng, num_streams, streams)
                erasure = int(rng.random() < 0.25)
                drsd = not erasure and rng.random() < 0.3
            needed = record.record_beats(record.record_llr_count(qam, num_streams))
            if harness.credits >= needed:
                harness.queue_vector(pkt_id, vector // 20, vector % 20, qam, num_streams, erasure,
                                     gap=rng.random() < 0.2, drsd=drsd)
                vector += 1
        harness.drive_input()
        harness.check_outputs(ready_pattern(rng, cycle))
        await FallingEdge(dut.clk)
        cycle += 1
    harness.check_outputs(True)
    assert not harness.expected, f"{len(harness.expected)} beats never came out"
    assert harness.sent > 300 and harness.records == harness.sent
    assert harness.returns == harness.beats_out


@cocotb.test(**WATCHDOG)
async def paths_interleaved_under_backpressure(dut):
    """Every record picks its port at random, the next record's half 0 often follows half 1 of
    another port in the next cycle, and tready is random and long-held low."""
    rng = random.Random(22)
    harness = await start(dut, rng)
    streams = harness.streams
    drsd_streams = min(streams, 4)
    vector = 0
    paths = []
    cycle = 0
    while cycle < 6000:
        if cycle < 5000 and len(harness.pending) < 2 and rng.random() < 0.8:
            path = rng.choice((PATH_MMSE, PATH_DRSD, PATH_ERASE))
            if path == PATH_DRSD:
                num_streams = rng.randint(1, drsd_streams)
                qam = [rng.randint(1, 3) for _ in range(num_streams)]
                qam += [0] * (8 - num_streams)
            else:
                num_streams = rng.randint(1, streams)
                qam = random_qam(rng, num_streams, streams)
            needed = record.record_beats(record.record_llr_count(qam, num_streams))
            if harness.credits >= needed:
                harness.queue_vector(0x90, vector // 16, vector % 16, qam, num_streams,
                                     int(path == PATH_ERASE), first=int(vector == 0),
                                     gap=rng.random() < 0.1, drsd=path == PATH_DRSD)
                paths.append(path)
                vector += 1
        harness.drive_input()
        harness.check_outputs(ready_pattern(rng, cycle))
        await FallingEdge(dut.clk)
        cycle += 1
    harness.check_outputs(True)
    assert not harness.expected, f"{len(harness.expected)} beats never came out"
    assert harness.records == harness.sent > 600
    assert harness.returns == harness.beats_out
    changes = sum(a != b for a, b in zip(paths, paths[1:]))
    assert changes > 300 and paths.count(PATH_DRSD) > 150


@cocotb.test(**WATCHDOG)
async def full_rate_never_stalls(dut):
    """Two beats every two cycles with tready high: once started, tvalid never drops."""
    rng = random.Random(3)
    harness = await start(dut, rng)
    streams = harness.streams
    qam = [5] * streams + [0] * (8 - streams)
    vectors = 400
    first_valid = None
    last_valid = None
    gaps = 0
    for cycle in range(2 * vectors + 100):
        if cycle % 2 == 0 and cycle // 2 < vectors:
            assert not harness.pending
            harness.queue_vector(1, cycle // 2 // 50, cycle // 2 % 50, qam, streams, 0)
        harness.drive_input()
        valid = harness.check_outputs(True)
        if valid:
            if first_valid is None:
                first_valid = cycle
            elif last_valid != cycle - 1:
                gaps += 1
            last_valid = cycle
        await FallingEdge(dut.clk)
    beats = record.record_beats(record.record_llr_count(qam, streams))
    assert harness.beats_out == vectors * beats
    if beats == 2:
        assert gaps == 0, f"output stalled {gaps} times"
        assert last_valid - first_valid + 1 == vectors * beats


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset in mid-record empties the unit, and a vector in the first cycle after it comes out."""
    rng = random.Random(9)
    harness = await start(dut, rng)
    streams = harness.streams
    qam = random_qam(rng, streams, streams)
    for index in range(30):
        harness.queue_vector(4, 0, index, qam, streams, index % 3 == 0)
    for _ in range(25):
        harness.drive_input()
        harness.check_outputs(rng.random() < 0.5)
        await FallingEdge(dut.clk)
    records_before = harness.records
    dut.rst_n.value = 0
    harness.idle()
    harness.pending.clear()
    harness.expected.clear()
    harness.events.clear()
    harness.credits = DEPTH
    # inputs offered during reset are not taken, and tvalid stays low
    harness.queue_vector(5, 0, 0, qam, streams, 0, first=1)
    harness.drive_input()
    dut.m_axis_llr_tready.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.m_axis_llr_tvalid.value) == 0
        assert int(dut.rec_done.value) == 0
    harness.pending.clear()
    harness.expected.clear()
    harness.events.clear()
    harness.credits = DEPTH
    dut.rst_n.value = 1
    harness.queue_vector(6, 0, 0, qam, streams, 0, first=1)
    for _ in range(20):
        harness.drive_input()
        harness.check_outputs(True)
        await FallingEdge(dut.clk)
    assert not harness.expected
    assert harness.records == records_before + 1


@cocotb.test(**WATCHDOG)
async def latencies(dut):
    """Record events and the first beat come at the stated cycles after half 1."""
    rng = random.Random(12)
    harness = await start(dut, rng)
    streams = harness.streams
    cases = [(qam, drsd) for drsd in (False, True) for qam in ([5] * streams, [1] * streams)]
    for sc, (qam, drsd) in enumerate(cases):
        qam = qam + [0] * (8 - streams)
        beats = record.record_beats(record.record_llr_count(qam, streams))
        harness.queue_vector(7, 0, sc + 1, qam, streams, 0, drsd=drsd)
        events = {}
        for cycle in range(16):
            if cycle == 1:
                half1_cycle = cycle
            harness.drive_input()
            if int(dut.rec_done.value):
                events.setdefault("rec_done", cycle)
            if int(dut.beat_return.value):
                events.setdefault("beat_return", cycle)
            valid = harness.check_outputs(True)
            if valid:
                events.setdefault("first_beat", cycle)
            await FallingEdge(dut.clk)
        assert events["rec_done"] == half1_cycle + 2 + beats, events
        assert events["first_beat"] == half1_cycle + 6, events
        assert events["beat_return"] == events["first_beat"] + 1, events
        assert not harness.expected


# RAM wrappers and the behavioural models of the macros they tile onto
LIBRARY = [path for path in rtl_files() if path.parent.name in ("lib", "macros")]

SOURCES = LIBRARY + [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_llr_if.sv",
    "rtl/if/gmd_credit_if.sv",
    "rtl/if/gmd_cmpl_if.sv",
    "rtl/units/gmd_llr_assembler.sv",
    "dv/checkers/gmd_llr_assembler_chk.sv",
    "dv/unit/llr_assembler/gmd_llr_assembler_tb.sv",
]


@pytest.mark.parametrize("streams", [8, 4, 2])
def test_llr_assembler(streams):
    run(f"llr_assembler_{streams}", "gmd_llr_assembler_tb", SOURCES, "test_llr_assembler",
        Path(__file__).parent, parameters={"NUM_STREAMS": streams})
