import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common.watchdog import WATCHDOG
from common.runner import lib_files, run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import ingest as model  # noqa: E402
from gmd_model.formats import CPLX_W, IQ_W, NOISE_W, SC_PERIOD  # noqa: E402

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/if/gmd_pre_ctrl_if.sv",
    "rtl/if/gmd_row_if.sv",
    *lib_files(),
    "rtl/units/gmd_rsqrt_seed.sv",
    "rtl/units/gmd_rsqrt.sv",
    "rtl/units/gmd_chan_whiten.sv",
    "rtl/units/gmd_chan_ingest.sv",
    "dv/checkers/gmd_chan_ingest_chk.sv",
    "dv/unit/ingest/gmd_chan_ingest_tb.sv",
]

ROW_LATENCY = model.ROW_LATENCY
ABORT_TAIL = 4  # cycles after an abort in which an already started subcarrier can still issue
REG_FLOOR_RESET = 1 << 10  # 2^-20 in U2.30


def build_size():
    return int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"])


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


# STIMULUS
class Packet:
    def __init__(self, pkt_id, num_rx, num_streams, noise, h, floor, ill_shift):
        self.pkt_id = pkt_id
        self.num_rx = num_rx
        self.num_streams = num_streams
        self.noise = noise  # (NUM_RX,) U0.32, antennas at or above num_rx hold junk
        self.h = h  # (num_sc, NUM_RX, NUM_STREAMS, 2), unused streams hold junk
        self.floor = floor
        self.ill_shift = ill_shift
        self.drsd = 0
        self.pair = 0
        self.bank = None
        self.start_cycle = None
        self.aborted_at = None

    @property
    def num_sc(self):
        return self.h.shape[0]

    def expected(self):
        """Rows, e and lambda of every subcarrier from the reference model."""
        return model.ingest(self.noise, self.h, self.num_rx, self.num_streams, self.floor)


def random_noise(rng, width, kind="random"):
    if kind == "equal":
        return [rng.randint(1 << 10, 1 << 28)] * width
    if kind == "floor":
        return [rng.randint(0, 40) for _ in range(width)]
    if kind == "spread":
        return [rng.choice([0, 1, 15, 16, 17, (1 << 32) - 1, rng.getrandbits(32),
                            rng.getrandbits(rng.randint(1, 32))]) for _ in range(width)]
    return [rng.getrandbits(rng.randint(5, 32)) for _ in range(width)]


def random_h(rng, num_sc, rx_total, stream_total, kind="random"):
    """Channel rows; kinds give a peak of 1, 0.2 or 0.01 of full scale or one loud antenna."""
    h = np.zeros((num_sc, rx_total, stream_total, 2), dtype=np.int64)
    for sc in range(num_sc):
        pick = kind if kind != "random" else rng.choice(["full", "fifth", "hundredth", "loud_row",
                                                          "tiny", "zero_mix"])
        if pick == "full":
            top = 32768
        elif pick == "fifth":
            top = int(0.2 * 32768)
        elif pick == "hundredth":
            top = int(0.01 * 32768)
        elif pick == "tiny":
            top = rng.randint(1, 4)
        else:
            top = rng.choice([32768, 1 << rng.randint(2, 15)])
        values = np.array([[[rng.randint(-top, top - 1) for _ in range(2)] for _ in range(stream_total)]
                           for _ in range(rx_total)], dtype=np.int64)
        if pick == "full" and rng.random() < 0.3:
            values[rng.randrange(rx_total), rng.randrange(stream_total), rng.randrange(2)] = -32768
        if pick == "loud_row":
            values = np.array([[[rng.randint(-3, 3) for _ in range(2)] for _ in range(stream_total)]
                               for _ in range(rx_total)], dtype=np.int64)
            values[rng.randrange(rx_total)] = [[rng.choice([-32768, 32767, rng.randint(-32768, 32767)])
                                                for _ in range(2)] for _ in range(stream_total)]
        if pick == "zero_mix":
            values[:, rng.randrange(stream_total)] = 0
        h[sc] = values
    return h


def random_packet(rng, pkt_id, rx_total, stream_total, num_sc=None, h_kind="random", noise_kind=None,
                  num_rx=None, num_streams=None):
    num_rx = num_rx or rng.randint(1, rx_total)
    num_streams = num_streams or rng.randint(1, stream_total)
    num_sc = num_sc or rng.randint(1, 6)
    noise_kind = noise_kind or rng.choice(["random", "equal", "floor", "spread"])
    floor = rng.choice([REG_FLOOR_RESET, 0, rng.getrandbits(32), rng.getrandbits(20)])
    return Packet(pkt_id, num_rx, num_streams, random_noise(rng, rx_total, noise_kind),
                  random_h(rng, num_sc, rx_total, stream_total, h_kind), floor, rng.randint(0, 15))


def beats_of(packet, stream_total, width_lanes):
    """(tdata, expected tlast) of every channel beat of a packet."""
    noise = 0
    for k, value in enumerate(packet.noise):
        noise |= to_unsigned(value, NOISE_W) << (NOISE_W * k)
    beats = [(noise, False)]
    for sc in range(packet.num_sc):
        for k in range(packet.num_rx):
            word = 0
            for s in range(stream_total):
                re, im = packet.h[sc, k, s]
                word |= (to_unsigned(int(im), IQ_W) << IQ_W | to_unsigned(int(re), IQ_W)) << (CPLX_W * s)
            beats.append((word, sc == packet.num_sc - 1 and k == packet.num_rx - 1))
    assert len(beats) == 1 + packet.num_sc * packet.num_rx
    return beats


# BENCH
class Bench:
    """Drives the channel stream and a job control stand-in, and collects everything ingest says."""

    def __init__(self, dut, rng, gap=0.0, start_delay=(0, 3)):
        self.dut = dut
        self.rng = rng
        self.rx_total, self.stream_total = build_size()
        self.lanes = max(self.rx_total, self.stream_total)
        self.gap = gap
        self.start_delay = start_delay
        self.cycle = 0
        self.queue = []  # descriptors not yet started
        self.started = []
        self.beats = []  # (packet, index, tdata, tlast)
        self.current = None
        self.taken = []  # (cycle, packet, index)
        self.abort_plan = None  # (packet, beats taken before the abort)
        self.abort_cycles = []
        self.start_wait = None
        self.starts = 0
        self.rows = []  # (cycle, row, last_row, h_norm, h_fold, tag, noise_var)
        self.issues = []  # (cycle, bank)
        self.done_cycles = []
        self.frame_errors = []  # (cycle, pkt_id)
        self.noise_ready_rise = []
        self.noise_ready_prev = 0
        self.in_reset = False

    async def reset(self, cycles=4):
        for name in ("rst_n", "start", "abort_pre", "head_valid", "head_drsd", "head_pair",
                     "s_axis_chan_tvalid"):
            getattr(self.dut, name).value = 0
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.apply_reset(cycles)

    async def apply_reset(self, cycles):
        self.in_reset = True
        self.queue = []
        self.beats = []
        self.current = None
        self.start_wait = None
        for _ in range(cycles):
            await self.step()
        self.in_reset = False

    def push(self, packet, claim=True):
        if claim:
            self.queue.append(packet)
        for index, (tdata, tlast) in enumerate(beats_of(packet, self.stream_total, self.lanes)):
            self.beats.append([packet, index, tdata, tlast])

    # One clock cycle: sample registered outputs, drive inputs, then see whether a beat is taken.
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        dut.rst_n.value = int(not self.in_reset)
        if not self.in_reset:
            self.sample()

        # job control stand-in
        dut.start.value = 0
        dut.abort_pre.value = 0
        noise_ready = int(dut.noise_ready.value) if not self.in_reset else 0
        if noise_ready and self.queue and not self.in_reset:
            if self.start_wait is None:
                self.start_wait = self.rng.randint(*self.start_delay)
            if self.start_wait == 0:
                packet = self.queue.pop(0)
                packet.bank = self.starts % 2
                packet.start_cycle = self.cycle
                self.starts += 1
                self.started.append(packet)
                dut.start.value = 1
                dut.start_bank.value = packet.bank
                dut.start_floor.value = packet.floor
                dut.start_ill_shift.value = packet.ill_shift
                self.start_wait = None
            else:
                self.start_wait -= 1
        head = self.queue[0] if self.queue else None
        dut.head_valid.value = int(head is not None)
        if head is not None:
            dut.head_pkt_id.value = head.pkt_id
            dut.head_num_rx.value = head.num_rx
            dut.head_num_streams.value = head.num_streams
            dut.head_num_sc.value = head.num_sc
            dut.head_drsd.value = head.drsd
            dut.head_pair.value = head.pair
        else:
            dut.head_pkt_id.value = self.rng.getrandbits(8)
        if self.abort_plan is not None and not self.in_reset:
            packet, count = self.abort_plan
            taken = sum(1 for _, p, _ in self.taken if p is packet)
            if packet.start_cycle is not None and packet.start_cycle < self.cycle and taken >= count:
                dut.abort_pre.value = 1
                packet.aborted_at = self.cycle
                self.abort_cycles.append(self.cycle)
                self.abort_plan = None

        # channel stream, a beat stays offered until it is taken
        if self.current is None and self.beats and self.rng.random() >= self.gap:
            self.current = self.beats.pop(0)
        if self.current is not None:
            _, _, tdata, tlast = self.current
            dut.s_axis_chan_tvalid.value = 1
            dut.s_axis_chan_tdata.value = tdata
            dut.s_axis_chan_tlast.value = int(tlast)
        else:
            dut.s_axis_chan_tvalid.value = 0
            dut.s_axis_chan_tdata.value = self.rng.getrandbits(self.lanes * 32)
            dut.s_axis_chan_tlast.value = self.rng.getrandbits(1)

        await ReadOnly()
        ready = int(dut.s_axis_chan_tready.value)
        if self.in_reset:
            assert not ready, f"cycle {self.cycle}: tready high in reset"
        elif ready and self.current is not None:
            packet, index, _, _ = self.current
            self.taken.append((self.cycle, packet, index))
            self.current = None

    def sample(self):
        dut = self.dut
        if int(dut.row_valid.value):
            tag = {name: int(getattr(dut, f"tag_{name}").value)
                   for name in ("bank", "sc", "last", "e", "lambda", "num_streams", "ill_shift", "drsd",
                                "pair")}
            self.rows.append((self.cycle, int(dut.row_index.value), int(dut.row_last.value),
                              int(dut.row_h_norm.value), int(dut.row_h_fold.value), tag,
                              int(dut.row_noise_var.value)))
        if int(dut.sc_issue.value):
            self.issues.append((self.cycle, int(dut.sc_issue_bank.value)))
        if int(dut.chan_done.value):
            self.done_cycles.append(self.cycle)
        if int(dut.frame_err.value):
            self.frame_errors.append((self.cycle, int(dut.frame_err_id.value)))
        ready = int(dut.noise_ready.value)
        if ready and not self.noise_ready_prev:
            self.noise_ready_rise.append(self.cycle)
        self.noise_ready_prev = ready

    async def run_until_idle(self, limit=20000, tail=60):
        quiet = 0
        for _ in range(limit):
            await self.step()
            busy = self.beats or self.current is not None or self.queue
            quiet = 0 if busy else quiet + 1
            if quiet >= tail:
                return
        raise AssertionError("channel stream did not drain")

    # CHECKS
    def subcarriers(self, since=0):
        """Rows grouped per subcarrier: list of (cycle of row 0, rows)."""
        groups = []
        rows = [r for r in self.rows if r[0] >= since]
        i = 0
        while i < len(rows):
            group = rows[i:i + self.rx_total]
            assert len(group) == self.rx_total, "partial subcarrier at the end"
            for k, (cycle, row, last, *_rest) in enumerate(group):
                assert cycle == group[0][0] + k, f"rows of a subcarrier not consecutive at {cycle}"
                assert row == k and last == int(k == self.rx_total - 1)
            groups.append((group[0][0], group))
            i += self.rx_total
        return groups

    def pack_rows(self, values):
        word = 0
        for s in range(self.stream_total):
            re, im = values[s]
            word |= (to_unsigned(int(im), IQ_W) << IQ_W | to_unsigned(int(re), IQ_W)) << (CPLX_W * s)
        return word

    def check_subcarrier(self, packet, sc, group, expected):
        for k, (cycle, _, _, h_norm, h_fold, tag, noise_var) in enumerate(group):
            want = {"bank": packet.bank, "sc": sc, "last": int(sc == packet.num_sc - 1),
                    "e": int(expected["e"][sc]), "lambda": int(expected["lambda"][sc]),
                    "num_streams": packet.num_streams, "ill_shift": packet.ill_shift,
                    "drsd": packet.drsd, "pair": packet.pair}
            assert tag == want, f"packet {packet.pkt_id} sc {sc} row {k}: tag {tag}, expected {want}"
            norm = self.pack_rows(expected["h_norm"][sc][k])
            fold = self.pack_rows(expected["h_fold"][sc][k])
            assert h_norm == norm, (f"packet {packet.pkt_id} sc {sc} row {k}: h_norm {h_norm:#x}, "
                                    f"expected {norm:#x} (e {want['e']})")
            assert h_fold == fold, (f"packet {packet.pkt_id} sc {sc} row {k}: h_fold {h_fold:#x}, "
                                    f"expected {fold:#x}")
            want_var = int(expected["noise_var"][sc][k])
            assert noise_var == want_var, (f"packet {packet.pkt_id} sc {sc} row {k}: noise_var {noise_var:#x}, "
                                           f"expected {want_var:#x}")

    def check_packets(self, packets, since=0):
        """Every subcarrier of every packet in order, an aborted packet's only up to its abort."""
        groups = self.subcarriers(since)
        position = 0
        for packet in packets:
            expected = packet.expected()
            count = packet.num_sc
            if packet.aborted_at is not None:
                count = 0
                while (position + count < len(groups) and count < packet.num_sc
                       and groups[position + count][1][0][5]["bank"] == packet.bank
                       and groups[position + count][1][0][5]["sc"] == count):
                    assert groups[position + count][0] <= packet.aborted_at + ABORT_TAIL, (
                        f"packet {packet.pkt_id} sc {count} issued after its abort")
                    count += 1
            for sc in range(count):
                assert position < len(groups), f"packet {packet.pkt_id}: sc {sc} missing"
                self.check_subcarrier(packet, sc, groups[position][1], expected)
                position += 1
        assert position == len(groups), f"{len(groups) - position} unexpected subcarriers"
        issue_cycles = [c for c, _ in self.issues if c >= since]
        assert issue_cycles == [g[0] for g in groups], "sc_issue does not match the first rows"
        for (cycle, bank), group in zip([i for i in self.issues if i[0] >= since], groups):
            assert bank == group[1][0][5]["bank"]
        return groups

    def check_done(self, packets):
        expected = []
        for packet in packets:
            last = [c for c, p, i in self.taken if p is packet and i == len(beats_of(packet, 0, 0)) - 1]
            assert last, f"packet {packet.pkt_id}: last beat never taken"
            expected.append(last[0] + 1)
        assert self.done_cycles == expected, f"chan_done at {self.done_cycles}, expected {expected}"


@cocotb.test(**WATCHDOG)
async def random_packets(dut):
    """Random shapes, gaps, scales and noise, every row bit for bit against the model."""
    rng = random.Random(31)
    bench = Bench(dut, rng, gap=0.3)
    await bench.reset()
    rx_total, stream_total = bench.rx_total, bench.stream_total

    packets = []
    for n in range(14):
        packet = random_packet(rng, 0x40 + n, rx_total, stream_total,
                               num_rx=rx_total if n == 0 else None,
                               num_streams=stream_total if n == 0 else None)
        # every form of the DRSD flags, whatever the shape, because ingest only carries them
        packet.drsd, packet.pair = [(0, 0), (1, 0), (1, 1), (0, 1)][n % 4]
        packets.append(packet)
        bench.push(packet, claim=n > 0)

    # the first noise beat waits for its descriptor
    bench.queue = []
    bench.gap = 0.0
    for _ in range(6):
        await bench.step()
        assert not bench.taken, "a beat was taken with no descriptor"
    assert int(dut.s_axis_chan_tvalid.value)
    bench.queue = list(packets)
    bench.gap = 0.3
    await bench.run_until_idle()
    bench.check_packets(packets)
    bench.check_done(packets)
    assert not bench.frame_errors, f"unexpected framing errors {bench.frame_errors}"
    for packet in packets:
        noise_beat = [c for c, p, i in bench.taken if p is packet and i == 0][0]
        assert noise_beat + model.noise_ready_latency(rx_total) in bench.noise_ready_rise


@cocotb.test(**WATCHDOG)
async def stream_counts(dut):
    """Every stream count from 1 to the build's and every antenna count, one packet each."""
    rng = random.Random(32)
    bench = Bench(dut, rng, gap=0.1)
    await bench.reset()
    packets = []
    n = 0
    for streams in range(1, bench.stream_total + 1):
        for antennas in sorted({1, streams, bench.rx_total}):
            packet = random_packet(rng, n, bench.rx_total, bench.stream_total, num_sc=2,
                                   num_rx=antennas, num_streams=streams)
            packets.append(packet)
            bench.push(packet)
            n += 1
    await bench.run_until_idle()
    bench.check_packets(packets)
    bench.check_done(packets)


@cocotb.test(**WATCHDOG)
async def whitening_sweep(dut):
    """Many noise beats with one full-scale subcarrier each, so every whitening factor shows in the rows."""
    rng = random.Random(39)
    bench = Bench(dut, rng, gap=0.05)
    await bench.reset()
    packets = []
    for n in range(60):
        kind = ["random", "equal", "floor", "spread"][n % 4]
        packet = random_packet(rng, n, bench.rx_total, bench.stream_total, num_sc=1, h_kind="full",
                               noise_kind=kind, num_rx=rng.randint(1, bench.rx_total),
                               num_streams=bench.stream_total)
        packets.append(packet)
        bench.push(packet)
    await bench.run_until_idle()
    bench.check_packets(packets)
    bench.check_done(packets)


@cocotb.test(**WATCHDOG)
async def sustained_rate(dut):
    """Back-to-back beats give one subcarrier every 8 cycles, and the first row comes 11 cycles after its beats."""
    rng = random.Random(33)
    bench = Bench(dut, rng, gap=0.0, start_delay=(0, 0))
    await bench.reset()
    rx, streams = bench.rx_total, bench.stream_total
    packets = [random_packet(rng, 7 + n, rx, streams, num_sc=40, h_kind="full", num_rx=rx,
                             num_streams=streams) for n in range(2)]
    for packet in packets:
        bench.push(packet)
    await bench.run_until_idle()
    groups = bench.check_packets(packets)
    bench.check_done(packets)

    first = groups[0][0]
    last_beat_sc0 = [c for c, p, i in bench.taken if p is packets[0] and i == rx][0]
    assert first == last_beat_sc0 + ROW_LATENCY, f"row 0 at {first}, last beat at {last_beat_sc0}"
    for packet in packets:
        cycles = [g[0] for g in groups if g[1][0][5]["bank"] == packet.bank]
        spacing = {b - a for a, b in zip(cycles, cycles[1:])}
        assert spacing == {SC_PERIOD}, f"packet {packet.pkt_id}: first rows {SC_PERIOD} apart, got {spacing}"
    if rx == SC_PERIOD:
        rows = [c for c, p, i in bench.taken if p is packets[0] and i > 0]
        assert rows[-1] - rows[0] == len(rows) - 1, "row beats stalled at full rate"


@cocotb.test(**WATCHDOG)
async def single_antenna_burst(dut):
    """One row per subcarrier fills both slots at once, and intake waits for a slot to free."""
    rng = random.Random(38)
    bench = Bench(dut, rng, gap=0.0, start_delay=(0, 0))
    await bench.reset()
    packets = [random_packet(rng, 20 + n, bench.rx_total, bench.stream_total, num_sc=24, num_rx=1)
               for n in range(2)]
    for packet in packets:
        bench.push(packet)
    await bench.run_until_idle()
    groups = bench.check_packets(packets)
    bench.check_done(packets)
    for packet in packets:
        cycles = [g[0] for g in groups if g[1][0][5]["bank"] == packet.bank]
        assert {b - a for a, b in zip(cycles, cycles[1:])} == {SC_PERIOD}


@cocotb.test(**WATCHDOG)
async def tlast_faults(dut):
    """Missing, early, late and noise-beat tlast raise a framing error with the right ID and nothing else."""
    rng = random.Random(34)
    bench = Bench(dut, rng, gap=0.2)
    await bench.reset()
    packets = [random_packet(rng, 0x10 + n, bench.rx_total, bench.stream_total, num_sc=3)
               for n in range(6)]
    for packet in packets:
        bench.push(packet)

    def beats(packet):
        return [b for b in bench.beats if b[0] is packet]

    beats(packets[0])[-1][3] = False  # missing
    middle = beats(packets[1])
    middle[len(middle) // 2][3] = True  # early, and the real one stays
    beats(packets[2])[0][3] = True  # on the noise beat
    beats(packets[3])[-1][3] = False  # late: moved to the next packet's noise beat
    beats(packets[4])[0][3] = True
    expected_ids = [0x10, 0x11, 0x12, 0x13, 0x14]

    await bench.run_until_idle()
    bench.check_packets(packets)
    bench.check_done(packets)
    assert [i for _, i in bench.frame_errors] == expected_ids, f"framing errors {bench.frame_errors}"
    for cycle, pkt_id in bench.frame_errors:
        taken = [c for c, p, i in bench.taken if c == cycle - 1]
        assert taken, f"framing error at {cycle} without a beat taken just before"


@cocotb.test(**WATCHDOG)
async def abort_mid_packet(dut):
    """An abort drops the rest of its packet by count, and the packets around it are untouched."""
    rng = random.Random(35)
    for trial in range(8):
        bench = Bench(dut, rng, gap=0.2 * (trial % 2))
        if trial == 0:
            await bench.reset()
        else:
            await bench.apply_reset(3)
        rx, streams = bench.rx_total, bench.stream_total
        before = random_packet(rng, 1, rx, streams, num_sc=3)
        victim = random_packet(rng, 2, rx, streams, num_sc=10)
        after = random_packet(rng, 3, rx, streams, num_sc=3)
        for packet in (before, victim, after):
            bench.push(packet)
        total = 1 + victim.num_sc * victim.num_rx
        counts = [2, total // 2, total - 1, total, 1, rng.randint(1, total), rng.randint(1, total),
                  rng.randint(1, 1 + 2 * victim.num_rx)]
        bench.abort_plan = (victim, counts[trial])
        await bench.run_until_idle()
        assert victim.aborted_at is not None, "abort was never applied"
        groups = bench.check_packets([before, victim, after])
        bench.check_done([before, victim, after])
        assert not bench.frame_errors
        emitted = sum(1 for g in groups if g[1][0][5]["bank"] == victim.bank)
        assert emitted < victim.num_sc or trial not in (0, 1, 4), f"trial {trial}: abort dropped nothing"


@cocotb.test(**WATCHDOG)
async def abort_when_finished(dut):
    """An abort after the packet has been emitted changes nothing."""
    rng = random.Random(36)
    bench = Bench(dut, rng)
    await bench.reset()
    rx, streams = bench.rx_total, bench.stream_total
    first = random_packet(rng, 5, rx, streams, num_sc=2)
    bench.push(first)
    await bench.run_until_idle()
    bench.abort_plan = (first, 0)
    await bench.step()
    assert first.aborted_at is not None
    first.aborted_at = None
    second = random_packet(rng, 6, rx, streams, num_sc=3)
    bench.push(second)
    await bench.run_until_idle()
    bench.check_packets([first, second])
    bench.check_done([first, second])


@cocotb.test(**WATCHDOG)
async def reset_mid_packet(dut):
    """Reset in the middle of a packet forgets it, and the next packets come out exact."""
    rng = random.Random(37)
    bench = Bench(dut, rng, gap=0.1)
    await bench.reset()
    rx, streams = bench.rx_total, bench.stream_total
    lost = random_packet(rng, 9, rx, streams, num_sc=8, num_rx=rx)
    bench.push(lost)
    while len([t for t in bench.taken if t[1] is lost]) < 1 + 3 * rx + rx // 2:
        await bench.step()
    await bench.apply_reset(3)
    restart = bench.cycle
    packets = [random_packet(rng, 10 + n, rx, streams, num_sc=3) for n in range(3)]
    for packet in packets:
        bench.push(packet)
    await bench.run_until_idle()
    assert not [r for r in bench.rows if restart - 3 < r[0] < restart + 5], "rows right after reset"
    bench.taken = [t for t in bench.taken if t[0] > restart]
    bench.done_cycles = [c for c in bench.done_cycles if c > restart]
    bench.issues = [i for i in bench.issues if i[0] > restart]
    bench.check_packets(packets, since=restart)
    bench.check_done(packets)


@pytest.mark.parametrize("num_rx, num_streams", [(8, 8), (4, 4), (2, 2)])
def test_ingest(num_rx, num_streams):
    run(f"ingest_{num_rx}x{num_streams}", "gmd_chan_ingest_tb", SOURCES, "test_ingest",
        Path(__file__).parent,
        parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams, "MAX_SUBCARRIERS": 1024},
        plusargs=(f"+num_rx={num_rx}", f"+num_streams={num_streams}"))
