"""Detection side (sequencer, state memory, LLR assembler) with job control, inverter and
datapath stand-ins: counting, record order, drains, ABORT.DET, paths, credits, priors and reset."""

import random
import re
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common.watchdog import WATCHDOG
from common.runner import REPO, rtl_files, run
from unit.llr_assembler.tags import DESC_FIELDS, MAX_SYM_BITS, TAG_FIELDS, pack_fields, pad_qam

from gmd_model import demapper, record  # noqa: E402  (path set up by tags)
from gmd_model.constellation import axis_bits  # noqa: E402
from gmd_model.formats import LLR_W, pack_lanes  # noqa: E402
from gmd_model.record import Beat  # noqa: E402


def rtl_constant(path, name):
    """A parameter's value as the RTL source sets it."""
    text = (REPO / path).read_text()
    return int(re.search(rf"\b{name}\s*=\s*(\d+)", text).group(1))


FREE, FILLING, READY, DRAINING = range(4)
CREDITS = rtl_constant("rtl/units/gmd_det_seq.sv", "CREDITS")
MMSE_LATENCY = rtl_constant("rtl/gmd_pkg.sv", "LIN_LATENCY") + demapper.LATENCY  # det to demap
FULL_RATE_LATENCY = CREDITS - 14  # longest det-to-demap latency whose credit loop, 14 + L, fits the credits
TAKE_TO_DET = 4
MMSE, DRSD, ERASE = range(3)  # path_e
VEC_PERIOD = 4
PAIR_VEC_PERIOD = rtl_constant("rtl/units/drsd/gmd_drsd_pkg.sv", "PAIR_VEC_PERIOD")
SPACING = {"mmse": 2, "erase": 2, "drsd": VEC_PERIOD, "pair": PAIR_VEC_PERIOD}  # to the next take
PAIR_BIT = sum(width for name, width in TAG_FIELDS[:[name for name, _ in TAG_FIELDS].index("pair")])
DRSD_MAX_STREAMS = 4
LLR_LANES = 40


@dataclass
class Packet:
    pkt_id: int
    num_streams: int
    qam: list
    num_sc: int
    num_sym: int
    llr_scale: int
    mode: int = MMSE
    counter_hyp: int = 0
    pair: int = 0  # DRSD pair form
    pre_abort: bool = False  # squashed while filling, becomes a drain
    bad_tlast: int = -1  # vector index carrying a wrong tlast, -1 for none
    prior: bool = False
    prior_fault: str = ""  # "early", "early_partial" or "missing"
    prior_fault_at: int = 0  # record cut by an early tlast
    prior_extra: int = 1  # records sent past the count with a missing tlast
    priors: dict = field(default_factory=dict)  # vector index -> expected prior word
    entry_cycle: dict = field(default_factory=dict)  # vector index -> cycle its entry closed
    prior_err_held: bool = False  # fault seen before the packet started
    bank: int = 0
    drain: bool = False
    ready: bool = False
    hit: bool = False
    taken: int = 0
    states: dict = field(default_factory=dict)

    @property
    def vectors(self):
        return self.num_sc * self.num_sym

    @property
    def rec_llrs(self):
        return record.record_llr_count(self.qam, self.num_streams)

    def desc_word(self):
        return pack_fields(DESC_FIELDS, dict(pkt_id=self.pkt_id, mode=self.mode,
                                             counter_hyp=self.counter_hyp,
                                             num_streams=self.num_streams,
                                             num_rx=self.num_streams, qam=self.qam,
                                             num_sc=self.num_sc, num_sym=self.num_sym,
                                             llr_scale=self.llr_scale, prior=int(self.prior),
                                             pair=self.pair))

    @property
    def form(self):
        """Label of the path and DRSD form its vectors take while not erased."""
        if self.mode == DRSD:
            return "pair" if self.pair else "drsd"
        return "mmse"


def signed_llr(byte):
    value = byte - 256 if byte >= 128 else byte
    return max(value, -127)


def prior_word(llrs, qam, num_streams):
    """prior_rec_t of one record: stream s, slot j at bits 8 (10 s + j), -128 read as -127, and
    zero past each stream's 2c LLRs."""
    word = 0
    offset = 0
    for s in range(num_streams):
        count = 2 * axis_bits(qam[s])
        for j in range(count):
            value = max(llrs[offset + j], -127)
            word |= (value & 0xFF) << (8 * (s * MAX_SYM_BITS + j))
        offset += count
    return word


def prior_beats(llrs, rng):
    """Beats of one prior record in the LLR record's layout, with junk in the unused lanes."""
    count = record.record_beats(len(llrs))
    lanes = list(llrs) + [rng.randint(-128, 127) for _ in range(count * LLR_LANES - len(llrs))]
    return [pack_lanes(lanes[b * LLR_LANES:(b + 1) * LLR_LANES], LLR_W) for b in range(count)]


def datapath_lanes(word, y, y_bytes, half, streams_per_half):
    """The demapper stand-in's LLR lanes of one half, a fixed function of its state word and y."""
    lanes = []
    for i in range(streams_per_half):
        stream = []
        for j in range(MAX_SYM_BITS):
            index = i * MAX_SYM_BITS + j
            byte = ((word >> (8 * index)) ^ (y >> (8 * (index % y_bytes))) ^ (half * 0x5B)) & 0xFF
            stream.append(signed_llr(byte))
        lanes.append(stream)
    return lanes


def drsd_lanes(word0, word1, y, y_bytes, half, streams_per_half):
    """The DRSD stand-in's lanes of one half, a fixed function of both state words and y."""
    mix = word1 if half == 0 else word0
    word = (word0 if half == 0 else word1) ^ (mix >> 5) ^ (0xC3 << (8 * MAX_SYM_BITS))
    return datapath_lanes(word, y, y_bytes, half, streams_per_half)


class Env:
    def __init__(self, dut, rng, latency=8, drsd_latency=60, ready="random", valid_rate=0.8,
                 fill_rate=0.7, prior_rate=0.8, pair_latency=None):
        self.dut = dut
        self.rng = rng
        self.latency = latency
        self.drsd_latency = drsd_latency
        self.pair_latency = drsd_latency if pair_latency is None else pair_latency
        self.ready_mode = ready
        self.valid_rate = valid_rate
        self.fill_rate = fill_rate
        self.prior_rate = prior_rate
        self.num_rx = len(dut.det_y) // 32
        self.streams = len(dut.demap_llr) // (MAX_SYM_BITS * 8) * 2
        self.word_w = len(dut.wr_data)
        self.axis_w = len(dut.s_axis_vec_tdata)
        self.cycle = 0
        self.reset_state()

    def reset_state(self):
        # job control and inverter stand-ins
        self.pushed = deque()  # packets waiting for a bank
        self.order = deque()  # detection order
        self.bank_state = [FREE, FREE]
        self.squash = [0, 0]
        self.free_next = []
        self.release_seen = []
        self.fill = None  # [packet, next word index]
        self.retires = deque()
        self.abort_at = {}  # cycle -> packet ID
        self.expect_answer = None
        # sequencer reference
        self.active = None
        self.expect_release = {}  # cycle -> bank
        self.expect_vec_done = set()
        self.expect_frame_err = {}
        # vector source
        self.vectors = deque()  # (packet, index, y, tlast)
        self.offer = None
        # prior source: (tdata, tlast, packet, vector index whose entry the beat closes, fault)
        self.prior_stream = deque()
        self.prior_offer = None
        self.prior_takes = []
        self.expect_prior_err = {}
        self.prior_errs = 0
        self.prior_errs_held = 0  # faults of packets not started yet
        self.prior_checked = 0
        # datapath stand-ins
        self.det_expect = deque()
        self.demap_due = deque()
        self.drsd_expect = deque()
        self.drsd_half0 = None  # (cycle, word 0) of the DRSD vector being read
        self.drsd_due = deque()
        # scoreboard
        self.beats = deque()
        self.taken_beats = 0
        self.beats_out = 0
        self.taken_path = {MMSE: 0, DRSD: 0, ERASE: 0}
        self.entered_path = {MMSE: 0, DRSD: 0, ERASE: 0}
        self.record_paths = deque()  # path of every record, in take order
        self.path_wait_cycles = 0  # a vector offered while another path has records in flight
        self.drsd_forms = deque()  # pair flag of every DRSD record in flight, in take order
        self.form_wait_cycles = 0  # a DRSD vector offered while the other form is in flight
        self.take_forms = []
        self.records_out = 0
        self.takes = []
        self.take_paths = []
        self.valid_cycles = []
        self.hits = 0
        self.misses = 0
        self.frame_errs = 0
        self.drained = 0

    # STIMULUS
    def push(self, packet):
        self.pushed.append(packet)
        for index in range(packet.vectors):
            y = self.rng.getrandbits(self.axis_w)
            tlast = int(index == packet.vectors - 1)
            if index == packet.bad_tlast:
                tlast ^= 1
            self.vectors.append((packet, index, y, tlast))
        if packet.prior:
            self.push_priors(packet)

    def push_priors(self, packet):
        """The pass's prior beats as the upstream sends them, faults included, and the priors
        each vector must be detected with."""
        count = packet.rec_llrs
        fault = packet.prior_fault
        records = packet.vectors
        if fault == "early":
            records = packet.prior_fault_at + 1
        elif fault == "early_partial":
            assert record.record_beats(count) == 2
            records = packet.prior_fault_at + 1
        elif fault == "missing":
            records = packet.vectors + packet.prior_extra
        beats = []
        for index in range(records):
            llrs = [self.rng.randint(-128, 127) for _ in range(count)]
            if index % 5 == 0:
                llrs[self.rng.randrange(count)] = -128
            words = prior_beats(llrs, self.rng)
            if fault == "early_partial" and index == packet.prior_fault_at:
                words = words[:1]
            elif index < packet.vectors:
                packet.priors[index] = prior_word(llrs, packet.qam, packet.num_streams)
            owner = index if index < packet.vectors else None
            for number, word in enumerate(words):
                beats.append([word, 0, packet if owner is not None else None,
                              owner if number == len(words) - 1 else None, False])
        last_by_count = (packet.vectors * record.record_beats(count)) - 1
        if fault == "missing":
            beats[last_by_count][4] = True
        elif fault:
            beats[-1][4] = True
        beats[-1][1] = 1
        for beat in beats:
            self.prior_stream.append(tuple(beat))

    def random_packet(self, pkt_id, max_sc=12, max_sym=3, mode=MMSE, pair=0):
        if mode == DRSD:
            low = 2 if pair else 1
            num_streams = self.rng.randint(low, max(low, min(self.streams, DRSD_MAX_STREAMS)))
            qam = pad_qam([self.rng.randint(1, 3) for _ in range(num_streams)])
            return Packet(pkt_id, num_streams, qam, self.rng.randint(1, max_sc),
                          self.rng.randint(1, max_sym), self.rng.getrandbits(8), mode=DRSD,
                          counter_hyp=self.rng.getrandbits(1), pair=pair)
        num_streams = self.rng.randint(1, self.streams)
        if self.rng.random() < 0.5:
            qam = pad_qam([self.rng.choice((1, 5)) for _ in range(num_streams)])
        else:
            qam = pad_qam([self.rng.randint(1, 5) for _ in range(num_streams)])
        return Packet(pkt_id, num_streams, qam, self.rng.randint(1, max_sc),
                      self.rng.randint(1, max_sym), self.rng.getrandbits(8))

    # JOB CONTROL AND INVERTER STAND-INS
    def job_control(self):
        dut = self.dut
        # job control frees a bank in the cycle after its release
        for bank in self.free_next:
            self.bank_state[bank] = FREE
        self.free_next = self.release_seen
        self.release_seen = []

        # retire events
        if int(dut.retire.value):
            bank, last, dropped = self.retires.popleft()
            assert int(dut.retire_bank.value) == bank
            assert int(dut.retire_last.value) == last
            assert int(dut.retire_dropped.value) == dropped
            if last:
                packet = self.fill_done
                if dropped:
                    packet.drain = True
                    self.squash[bank] = 0
                    self.bank_state[bank] = FREE
                else:
                    self.bank_state[bank] = READY
                packet.ready = True
        else:
            assert not self.retires

        # start preprocessing of the next pushed packet
        if self.fill is None and self.pushed:
            free = [b for b in (0, 1) if self.bank_state[b] == FREE]
            if free:
                packet = self.pushed.popleft()
                packet.bank = free[0]
                self.bank_state[packet.bank] = FILLING
                self.order.append(packet)
                self.fill = [packet, 0]

        # one state word per cycle at most
        dut.wr_valid.value = 0
        if self.fill is not None and self.rng.random() < self.fill_rate:
            packet, index = self.fill
            sc, word = divmod(index, 2)
            if packet.pre_abort and index == packet.vectors // packet.num_sym:
                self.squash[packet.bank] = 1
            data = self.rng.getrandbits(self.word_w)
            last = int(sc == packet.num_sc - 1)
            dut.wr_valid.value = 1
            dut.wr_bank.value = packet.bank
            dut.wr_sc.value = sc
            dut.wr_word.value = word
            dut.wr_data.value = data
            dut.wr_last_sc.value = last
            dut.wr_ill.value = 0
            if not self.squash[packet.bank]:
                packet.states[(sc, word)] = data
            if word:
                self.retires.append((packet.bank, last, self.squash[packet.bank]))
            self.fill[1] += 1
            if self.fill[1] == 2 * packet.num_sc:
                self.fill_done = packet
                self.fill = None

        # head of the detection order
        head = self.order[0] if self.order else None
        dut.head_valid.value = int(head is not None)
        if head is not None:
            dut.head_desc.value = head.desc_word()
            dut.head_bank.value = head.bank
            dut.head_drain.value = int(head.drain)
            dut.head_ready.value = int(head.ready)
        else:
            dut.head_ready.value = 0

        # ABORT.DET
        dut.abort_det.value = 0
        if self.cycle in self.abort_at:
            dut.abort_det.value = 1
            dut.abort_id.value = self.abort_at[self.cycle]

        dut.bank_state.value = self.bank_state[0] | (self.bank_state[1] << 2)
        dut.bank_squash.value = self.squash[0] | (self.squash[1] << 1)

    # SEQUENCER OUTPUTS
    def check_control(self):
        dut = self.dut
        release = int(dut.bank_release.value)
        want = self.expect_release.pop(self.cycle, None)
        assert release == int(want is not None), f"cycle {self.cycle}: bank_release {release}"
        if release:
            assert int(dut.release_bank.value) == want
            self.release_seen.append(want)
        assert int(dut.vec_done.value) == int(self.cycle in self.expect_vec_done), \
            f"cycle {self.cycle}: vec_done"
        self.expect_vec_done.discard(self.cycle)
        prior_id = self.expect_prior_err.pop(self.cycle, None)
        assert int(dut.prior_frame_err.value) == int(prior_id is not None), \
            f"cycle {self.cycle}: prior_frame_err"
        if prior_id is not None:
            assert int(dut.prior_frame_err_id.value) == prior_id
            self.prior_errs += 1
        frame_id = self.expect_frame_err.pop(self.cycle, None)
        assert int(dut.frame_err.value) == int(frame_id is not None), f"cycle {self.cycle}: frame_err"
        if frame_id is not None:
            assert int(dut.frame_err_id.value) == frame_id
            self.frame_errs += 1
        if self.expect_answer is not None:
            hit = self.expect_answer
            assert int(dut.abort_hit.value) == int(hit), f"cycle {self.cycle}: abort_hit"
            assert int(dut.abort_miss.value) == int(not hit), f"cycle {self.cycle}: abort_miss"
            self.expect_answer = None
        else:
            assert int(dut.abort_hit.value) == 0 and int(dut.abort_miss.value) == 0

    # DATAPATH STAND-IN
    def datapath(self):
        dut = self.dut
        if int(dut.det_valid.value):
            half = int(dut.det_half.value)
            tag = int(dut.det_tag.value)
            y = int(dut.det_y.value)
            word = int(dut.det_state.value)
            prior = int(dut.det_prior.value)
            want = self.det_expect.popleft()
            assert (half, tag, y, word) == want[:4], f"cycle {self.cycle}: det half {half} differs"
            assert prior == want[4], f"cycle {self.cycle}: det half {half} priors differ"
            self.prior_checked += 1
            lanes = datapath_lanes(word, y, self.num_rx * 4, half, self.streams // 2)
            flat = pack_lanes([v for stream in lanes for v in stream], LLR_W)
            self.demap_due.append((self.cycle + self.latency, half, flat, tag))
        dut.demap_valid.value = 0
        if self.demap_due and self.demap_due[0][0] == self.cycle:
            _, half, flat, tag = self.demap_due.popleft()
            dut.demap_valid.value = 1
            dut.demap_half.value = half
            dut.demap_llr.value = flat
            dut.demap_ill.value = 0
            dut.demap_tag.value = tag

    def drsd_datapath(self):
        """DRSD stand-in: both halves in, then one record out as two halves a fixed time later, the
        time of the vector's form. A record due no later than the one before it would meet it in the
        lanes or overtake it."""
        dut = self.dut
        if int(dut.drsd_det_valid.value):
            half = int(dut.drsd_det_half.value)
            tag = int(dut.drsd_det_tag.value)
            y = int(dut.drsd_det_y.value)
            word = int(dut.drsd_det_state.value)
            prior = int(dut.drsd_det_prior.value)
            want = self.drsd_expect.popleft()
            assert (half, tag, y, word) == want[:4], f"cycle {self.cycle}: DRSD half {half} differs"
            assert prior == want[4], f"cycle {self.cycle}: DRSD half {half} priors differ"
            self.prior_checked += 1
            if half == 0:
                self.drsd_half0 = (self.cycle, word)
            else:
                assert self.drsd_half0 is not None and self.drsd_half0[0] == self.cycle - 1, \
                    f"cycle {self.cycle}: DRSD word 1 not in the cycle after word 0"
                word0 = self.drsd_half0[1]
                self.drsd_half0 = None
                latency = self.pair_latency if (tag >> PAIR_BIT) & 1 else self.drsd_latency
                due = self.cycle + latency
                assert not self.drsd_due or self.drsd_due[-1][0] < due, \
                    f"cycle {self.cycle}: DRSD record due at {due}, not after the one before it"
                for out_half in (0, 1):
                    lanes = drsd_lanes(word0, word, y, self.num_rx * 4, out_half, self.streams // 2)
                    flat = pack_lanes([v for stream in lanes for v in stream], LLR_W)
                    self.drsd_due.append((due + out_half, out_half, flat, tag))
        dut.drsd_valid.value = 0
        if self.drsd_due and self.drsd_due[0][0] == self.cycle:
            _, half, flat, tag = self.drsd_due.popleft()
            dut.drsd_valid.value = 1
            dut.drsd_half.value = half
            dut.drsd_llr.value = flat
            dut.drsd_ill.value = 0
            dut.drsd_tag.value = tag

    # VECTOR SOURCE
    def drive_vector(self):
        dut = self.dut
        if self.offer is None and self.vectors and self.rng.random() < self.valid_rate:
            self.offer = self.vectors.popleft()
        dut.s_axis_vec_tvalid.value = int(self.offer is not None)
        if self.offer is not None:
            dut.s_axis_vec_tdata.value = self.offer[2]
            dut.s_axis_vec_tlast.value = self.offer[3]

    def drive_prior(self):
        dut = self.dut
        if self.prior_offer is None and self.prior_stream and self.rng.random() < self.prior_rate:
            self.prior_offer = self.prior_stream.popleft()
        dut.s_axis_prior_tvalid.value = int(self.prior_offer is not None)
        if self.prior_offer is not None:
            dut.s_axis_prior_tdata.value = self.prior_offer[0]
            dut.s_axis_prior_tlast.value = self.prior_offer[1]

    def take_prior(self):
        _, _, packet, index, fault = self.prior_offer
        self.prior_offer = None
        self.prior_takes.append(self.cycle)
        if index is not None:
            packet.entry_cycle[index] = self.cycle
        if fault and packet is self.active:
            self.expect_prior_err[self.cycle + 1] = packet.pkt_id
        elif fault:
            packet.prior_err_held = True
            self.prior_errs_held += 1

    def ready_now(self):
        if self.ready_mode == "always":
            return 1
        phase = (self.cycle // 400) % 4
        if phase == 1:
            return int((self.cycle % 150) >= 120)
        return int(self.rng.random() < (0.8 if phase == 0 else 0.35))

    # EVENTS AT THE COMING EDGE
    def on_edge(self):
        dut = self.dut
        if int(dut.head_take.value):
            packet = self.order.popleft()
            assert packet.ready
            assert self.active is None, "head_take while a packet is active"
            self.active = packet
            if packet.prior_err_held:
                self.expect_prior_err[self.cycle + 1] = packet.pkt_id
            if not packet.drain:
                self.bank_state[packet.bank] = DRAINING
        if self.prior_offer is not None and int(dut.s_axis_prior_tready.value):
            self.take_prior()
        take = self.offer is not None and int(dut.s_axis_vec_tready.value)
        if take:
            self.take_vector()
        elif self.offer is not None and self.active is self.offer[0]:
            packet = self.active
            path = ERASE if packet.drain or packet.hit else packet.mode
            if any(self.taken_path[p] != self.entered_path[p] for p in (MMSE, DRSD, ERASE)
                   if p != path):
                self.path_wait_cycles += 1
            elif path == DRSD and any(form != packet.pair for form in self.drsd_forms):
                self.form_wait_cycles += 1
        if self.cycle in self.abort_at:
            packet = self.active
            pkt_id = self.abort_at[self.cycle]
            hit = (packet is not None and packet.pkt_id == pkt_id and not packet.drain and
                   not packet.hit and packet.taken < packet.vectors)
            if hit:
                packet.hit = True
                self.expect_release[self.cycle + 2] = packet.bank
                self.hits += 1
            else:
                self.misses += 1
            self.expect_answer = hit
        if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
            got = Beat(tdata=int(dut.m_axis_llr_tdata.value), tkeep=int(dut.m_axis_llr_tkeep.value),
                       tuser=int(dut.m_axis_llr_tuser.value), tlast=int(dut.m_axis_llr_tlast.value))
            want = self.beats.popleft()
            assert got == want, f"cycle {self.cycle}: beat {self.beats_out} got {got} want {want}"
            self.beats_out += 1
            self.valid_cycles.append(self.cycle)

    def take_vector(self):
        packet, index, y, tlast = self.offer
        self.offer = None
        active = self.active
        assert active is packet, f"cycle {self.cycle}: vector of packet {packet.pkt_id} taken " \
            f"while {active.pkt_id if active else None} is active"
        assert index == packet.taken
        sym, sc = divmod(index, packet.num_sc)
        first = int(index == 0)
        last = int(index == packet.vectors - 1)
        erasure = packet.drain or packet.hit
        path = ERASE if erasure else packet.mode
        for other in (MMSE, DRSD, ERASE):
            if other != path:
                assert self.taken_path[other] == self.entered_path[other], \
                    f"cycle {self.cycle}: path change while records are in flight"
        if path == DRSD:
            assert all(form == packet.pair for form in self.drsd_forms), \
                f"cycle {self.cycle}: change of DRSD form while DRSD records are in flight"
            self.drsd_forms.append(packet.pair)
        if self.takes:
            spacing = SPACING[self.take_forms[-1]]
            assert self.cycle - self.takes[-1] >= spacing, \
                f"cycle {self.cycle}: take {self.cycle - self.takes[-1]} cycles after the last"
        self.take_forms.append("erase" if erasure else packet.form)
        # a vector of a pass with priors waits for its record, or for the entry an early tlast closed
        prior = packet.priors.get(index, 0) if packet.prior else 0
        if packet.prior and index in packet.entry_cycle:
            assert packet.entry_cycle[index] < self.cycle, \
                f"cycle {self.cycle}: vector taken with its prior record"
        elif packet.prior:
            assert packet.prior_fault in ("early", "early_partial"), \
                f"cycle {self.cycle}: vector {index} of {packet.pkt_id} taken without its priors"
            assert index > packet.prior_fault_at or packet.prior_fault == "early_partial"
            prior = 0
        if packet.prior_fault == "early_partial" and index >= packet.prior_fault_at:
            prior = 0
        self.taken_path[path] += 1
        self.record_paths.append(path)
        self.take_paths.append(path)
        count = packet.rec_llrs
        beats = record.record_beats(count)
        self.taken_beats += beats
        assert self.taken_beats - self.beats_out <= CREDITS, "more beats in flight than credits"
        packet.taken += 1
        self.takes.append(self.cycle)
        tag = pack_fields(TAG_FIELDS, dict(pkt_id=packet.pkt_id, sym=sym, sc=sc, first=first,
                                           last=last, erasure=int(erasure),
                                           counter_hyp=packet.counter_hyp, pair=packet.pair,
                                           num_streams=packet.num_streams, qam=packet.qam,
                                           llr_scale=packet.llr_scale, rec_llrs=count))
        if erasure:
            llrs = [0] * count
            self.drained += 1
        elif packet.mode == DRSD:
            y_low = y & ((1 << (32 * self.num_rx)) - 1)
            words = [packet.states[(sc, half)] for half in (0, 1)]
            halves = []
            for half in (0, 1):
                self.drsd_expect.append((half, tag, y_low, words[half], prior))
                halves += drsd_lanes(words[0], words[1], y_low, self.num_rx * 4, half,
                                     self.streams // 2)
            llrs = []
            for s in range(packet.num_streams):
                llrs += halves[s][:2 * axis_bits(packet.qam[s])]
            if last:
                self.expect_release[self.cycle + 2] = packet.bank
        else:
            y_low = y & ((1 << (32 * self.num_rx)) - 1)
            halves = []
            for half in (0, 1):
                word = packet.states[(sc, half)]
                self.det_expect.append((half, tag, y_low, word, prior))
                halves += datapath_lanes(word, y_low, self.num_rx * 4, half, self.streams // 2)
            llrs = []
            for s in range(packet.num_streams):
                llrs += halves[s][:2 * axis_bits(packet.qam[s])]
            if last:
                self.expect_release[self.cycle + 2] = packet.bank
        self.beats.extend(record.pack_record(llrs, pkt_id=packet.pkt_id, sym=sym, sc=sc,
                                             erasure=int(erasure), first=first, last=last))
        if tlast != last:
            self.expect_frame_err[self.cycle + 1] = packet.pkt_id
        if last:
            self.expect_vec_done.add(self.cycle + 1)
            self.active = None

    def count_records(self):
        dut = self.dut
        done = int(dut.rec_done.value)
        assert int(dut.cmpl_rec.value) == done, f"cycle {self.cycle}: cmpl.rec without rec_done"
        if done:
            path = int(dut.rec_path.value)
            want = self.record_paths.popleft()
            assert path == want, f"cycle {self.cycle}: rec_path {path}, expected {want}"
            assert int(dut.cmpl_rec_erasure.value) == int(path == ERASE)
            self.entered_path[path] += 1
            if path == DRSD:
                self.drsd_forms.popleft()

    # ONE CYCLE
    async def step(self):
        self.count_records()
        self.check_control()
        self.datapath()
        self.drsd_datapath()
        self.job_control()
        self.drive_vector()
        self.drive_prior()
        self.dut.m_axis_llr_tready.value = self.ready_now()
        await ReadOnly()
        self.on_edge()
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axis_vec_tvalid", "s_axis_vec_tlast", "s_axis_prior_tvalid",
                     "s_axis_prior_tlast", "head_valid", "head_ready",
                     "head_drain", "head_bank", "abort_det", "wr_valid", "demap_valid",
                     "drsd_valid",
                     "bank_squash", "bank_state", "m_axis_llr_tready"):
            getattr(dut, name).value = 0
        dut.head_desc.value = 0
        dut.s_axis_vec_tdata.value = 0
        dut.s_axis_prior_tdata.value = 0
        dut.abort_id.value = 0

    def idle(self):
        return not (self.vectors or self.offer or self.beats or self.pushed or self.order or
                    self.active or self.demap_due or self.drsd_due or self.drsd_expect or
                    self.prior_stream or self.prior_offer or self.expect_prior_err)


async def start(dut, rng, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = Env(dut, rng, **kwargs)
    env.idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return env


async def run_until_idle(env, limit):
    for _ in range(limit):
        await env.step()
        if env.idle():
            break
    for _ in range(4):
        await env.step()
    assert env.idle(), f"not idle after {limit} cycles: {len(env.beats)} beats outstanding"


@cocotb.test(**WATCHDOG)
async def packets_in_order(dut):
    """Random packets, constellations and stream counts under random and held backpressure."""
    env = await start(dut, random.Random(1))
    packets = [env.random_packet(pkt_id) for pkt_id in range(48)]
    for packet in packets:
        env.push(packet)
    await run_until_idle(env, 12000)
    assert len(env.takes) == sum(packet.vectors for packet in packets)
    assert env.entered_path[0] == len(env.takes) and env.drained == 0


@cocotb.test(**WATCHDOG)
async def drains_and_framing(dut):
    """Packets squashed while filling become drains, and a wrong tlast only raises frame_err."""
    env = await start(dut, random.Random(2))
    plan = [False, True, False, True, True, False]
    for pkt_id, pre_abort in enumerate(plan):
        packet = env.random_packet(0x40 + pkt_id)
        packet.pre_abort = pre_abort
        if pkt_id == 2:
            packet.bad_tlast = 0 if packet.vectors > 1 else -1
        if pkt_id == 5:
            packet.bad_tlast = packet.vectors - 1
        env.push(packet)
    await run_until_idle(env, 8000)
    assert env.drained > 0
    assert env.frame_errs >= 1


@cocotb.test(**WATCHDOG)
async def abort_det_hits_and_misses(dut):
    """ABORT.DET in mid-packet, on the last vector, on another ID and on a drain."""
    rng = random.Random(3)
    env = await start(dut, rng, latency=20)
    packets = []
    for pkt_id in range(6):
        packet = env.random_packet(0x80 + pkt_id, max_sc=10, max_sym=3)
        packet.num_sc = max(packet.num_sc, 4)
        packet.num_sym = max(packet.num_sym, 2)
        packets.append(packet)
        env.push(packet)
    packets[4].pre_abort = True

    # aborts are placed on the fly: after a few takes of each packet, or on its last vector
    plan = {0: "middle", 1: "last", 2: "other", 3: "twice", 4: "drain", 5: "middle"}
    done = set()
    for _ in range(12000):
        active = env.active
        if active is not None and active.pkt_id not in done:
            kind = plan[active.pkt_id - 0x80]
            nxt = env.cycle + 1
            if kind == "middle" and active.taken >= 2:
                env.abort_at[nxt] = active.pkt_id
                done.add(active.pkt_id)
            elif (kind == "last" and active.taken == active.vectors - 1 and
                  env.offer is not None and int(dut.s_axis_vec_tready.value)):
                env.abort_at[env.cycle] = active.pkt_id
                done.add(active.pkt_id)
            elif kind == "other" and active.taken >= 1:
                env.abort_at[nxt] = 0x33
                done.add(active.pkt_id)
            elif kind == "twice" and active.taken >= 1:
                env.abort_at[nxt] = active.pkt_id
                env.abort_at[nxt + 3] = active.pkt_id
                done.add(active.pkt_id)
            elif kind == "drain":
                env.abort_at[nxt] = active.pkt_id
                done.add(active.pkt_id)
        await env.step()
        if env.idle() and len(done) == len(plan):
            break
    for _ in range(4):
        await env.step()
    assert env.idle()
    assert env.hits == 3, env.hits
    assert env.misses == 4, env.misses


@cocotb.test(**WATCHDOG)
async def same_cycle_abort_on_last_vector(dut):
    """An abort in the cycle the last vector is taken misses, and the vector is detected."""
    env = await start(dut, random.Random(4), latency=6, valid_rate=1.0)
    packet = Packet(0x21, env.streams, pad_qam([5] + [1] * (env.streams - 1)), 3, 1, 0x10)
    env.push(packet)
    env.push(Packet(0x22, env.streams, pad_qam([2] * env.streams), 2, 1, 0x10))
    placed = False
    for _ in range(3000):
        if not placed and env.active is packet and packet.taken == packet.vectors - 1:
            if env.offer is not None and int(dut.s_axis_vec_tready.value):
                env.abort_at[env.cycle] = packet.pkt_id
                placed = True
        await env.step()
        if env.idle() and placed:
            break
    for _ in range(4):
        await env.step()
    assert placed and env.idle()
    assert env.misses == 1 and env.hits == 0
    assert env.drained == 0


@cocotb.test(**WATCHDOG)
async def full_rate_never_stalls(dut):
    """Back-to-back 5-symbol packets, every stream 1024-QAM, tready high: one take every two
    cycles and no gap on the output, at the largest datapath latency the credits cover."""
    assert MMSE_LATENCY <= FULL_RATE_LATENCY, (MMSE_LATENCY, FULL_RATE_LATENCY)
    env = await start(dut, random.Random(5), latency=FULL_RATE_LATENCY, ready="always",
                      valid_rate=1.0, fill_rate=1.0)
    qam = pad_qam([5] * env.streams)
    for pkt_id in range(4):
        env.push(Packet(pkt_id, env.streams, qam, 24, 5, 0x10))
    await run_until_idle(env, 4000)
    takes = env.takes
    assert len(takes) == 4 * 24 * 5
    assert all(b - a == 2 for a, b in zip(takes, takes[1:])), "input stalled"
    beats = record.record_beats(record.record_llr_count(qam, env.streams))
    cycles = env.valid_cycles
    assert len(cycles) == len(takes) * beats
    assert cycles[-1] - cycles[0] == 2 * (len(takes) - 1) + beats - 1, "output stalled"


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset in mid-packet, then a vector offered in the first cycle after reset."""
    env = await start(dut, random.Random(6))
    for pkt_id in range(3):
        env.push(env.random_packet(pkt_id, max_sc=16, max_sym=4))
    for _ in range(150):
        await env.step()
    assert env.takes, "no vector taken before the reset"
    dut.rst_n.value = 0
    env.idle_inputs()
    dut.s_axis_vec_tvalid.value = 1
    dut.m_axis_llr_tready.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_vec_tready.value) == 0
        assert int(dut.m_axis_llr_tvalid.value) == 0
    env.reset_state()
    env.cycle += 3

    # job control has a ready drain at the head, so tready can rise right after reset
    packet = Packet(0x55, env.streams, pad_qam([3] * env.streams), 2, 1, 0x20)
    packet.drain = True
    packet.ready = True
    env.order.append(packet)
    for index in range(packet.vectors):
        env.vectors.append((packet, index, 0, int(index == packet.vectors - 1)))
    env.offer = env.vectors.popleft()
    dut.rst_n.value = 1
    env.valid_rate = 1.0
    await env.step()
    assert env.active is packet
    await run_until_idle(env, 500)
    assert env.drained == packet.vectors


@cocotb.test(**WATCHDOG)
async def drsd_packets_in_order(dut):
    """DRSD packets read both words of their subcarrier per vector, take a vector at most every
    VEC_PERIOD cycles and report their records on PATH_DRSD."""
    env = await start(dut, random.Random(7), drsd_latency=45)
    packets = [env.random_packet(0x60 + pkt_id, mode=DRSD) for pkt_id in range(16)]
    for packet in packets:
        env.push(packet)
    await run_until_idle(env, 12000)
    vectors = sum(packet.vectors for packet in packets)
    assert env.taken_path[DRSD] == env.entered_path[DRSD] == vectors
    assert env.drained == 0
    gaps = [b - a for a, b in zip(env.takes, env.takes[1:])]
    assert min(gaps) == VEC_PERIOD, f"closest takes {min(gaps)} cycles apart"


@cocotb.test(**WATCHDOG)
async def drsd_full_rate_never_stalls(dut):
    """Back-to-back 5-symbol DRSD packets of 64-QAM on up to 4 streams with tready high: one take
    every VEC_PERIOD cycles and one record every VEC_PERIOD cycles on the output."""
    env = await start(dut, random.Random(8), drsd_latency=200, ready="always", valid_rate=1.0,
                      fill_rate=1.0)
    streams = min(env.streams, DRSD_MAX_STREAMS)
    qam = pad_qam([3] * streams)
    for pkt_id in range(4):
        env.push(Packet(pkt_id, streams, qam, 24, 5, 0x10, mode=DRSD, counter_hyp=1))
    await run_until_idle(env, 4000)
    takes = env.takes
    assert len(takes) == 4 * 24 * 5
    assert all(b - a == VEC_PERIOD for a, b in zip(takes, takes[1:])), "input stalled"
    cycles = env.valid_cycles
    assert len(cycles) == len(takes)
    assert all(b - a == VEC_PERIOD for a, b in zip(cycles, cycles[1:])), "output stalled"


@cocotb.test(**WATCHDOG)
async def path_changes_keep_order(dut):
    """MMSE, DRSD and erasure packets in turn, with the DRSD datapath far slower than the MMSE
    one: every path change waits for the old path to retire and records keep vector order."""
    env = await start(dut, random.Random(9), latency=8, drsd_latency=70)
    plan = [(MMSE, ""), (DRSD, ""), (MMSE, ""), (DRSD, "drain"), (MMSE, ""), (DRSD, "abort"),
            (DRSD, ""), (MMSE, ""), (DRSD, "")]
    packets = []
    for index, (mode, kind) in enumerate(plan):
        packet = env.random_packet(0x10 + index, max_sc=10, max_sym=2, mode=mode)
        if kind == "abort":
            packet.num_sc = max(packet.num_sc, 6)
        packet.pre_abort = kind == "drain"
        packets.append((packet, kind))
        env.push(packet)

    aborted = None
    for _ in range(12000):
        active = env.active
        if aborted is None and active is not None and active.taken >= 3:
            if any(packet is active and kind == "abort" for packet, kind in packets):
                env.abort_at[env.cycle + 1] = active.pkt_id
                aborted = active
        await env.step()
        if env.idle() and aborted is not None:
            break
    await run_until_idle(env, 100)
    assert env.hits == 1 and env.misses == 0
    assert aborted.taken == aborted.vectors
    assert env.drained > 0 and env.path_wait_cycles > 0
    changes = {(a, b) for a, b in zip(env.take_paths, env.take_paths[1:]) if a != b}
    assert {(MMSE, DRSD), (DRSD, MMSE), (DRSD, ERASE), (ERASE, MMSE)} <= changes, changes


@cocotb.test(**WATCHDOG)
async def drsd_abort_mid_packet(dut):
    """ABORT.DET in the middle of a DRSD packet: the vectors after the hit become erasures once
    the DRSD records in flight have retired, and the bank is released two cycles after the hit."""
    env = await start(dut, random.Random(10), drsd_latency=90, valid_rate=1.0)
    streams = min(env.streams, DRSD_MAX_STREAMS)
    packet = Packet(0x70, streams, pad_qam([2] * streams), 8, 2, 0x18, mode=DRSD)
    after = Packet(0x71, env.streams, pad_qam([4] * env.streams), 4, 1, 0x18)
    env.push(packet)
    env.push(after)
    placed = False
    for _ in range(6000):
        if not placed and env.active is packet and packet.taken == 5:
            env.abort_at[env.cycle + 1] = packet.pkt_id
            placed = True
        await env.step()
        if placed and env.idle():
            break
    await run_until_idle(env, 100)
    assert env.hits == 1
    first_erasure = env.take_paths.index(ERASE)
    assert env.take_paths[:first_erasure] == [DRSD] * first_erasure and first_erasure >= 5
    assert env.drained == packet.vectors - first_erasure
    assert env.takes[first_erasure] - env.takes[first_erasure - 1] > env.drsd_latency
    assert env.path_wait_cycles > 0


@cocotb.test(**WATCHDOG)
async def reset_in_drsd_traffic(dut):
    """Reset while DRSD records are in flight clears the DRSD count, so an MMSE packet after it
    is not held back, and a DRSD packet after it runs normally."""
    env = await start(dut, random.Random(11), drsd_latency=80, valid_rate=1.0)
    for pkt_id in range(2):
        env.push(env.random_packet(0x30 + pkt_id, max_sc=16, max_sym=3, mode=DRSD))
    for _ in range(400):
        await env.step()
        if env.taken_path[DRSD] - env.entered_path[DRSD] >= 4:
            break
    assert env.taken_path[DRSD] - env.entered_path[DRSD] >= 4, "no DRSD records in flight"
    dut.rst_n.value = 0
    env.idle_inputs()
    dut.s_axis_vec_tvalid.value = 1
    dut.m_axis_llr_tready.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_vec_tready.value) == 0
        assert int(dut.m_axis_llr_tvalid.value) == 0
        assert int(dut.drsd_det_valid.value) == 0
    env.reset_state()
    env.cycle += 3
    dut.rst_n.value = 1
    env.push(env.random_packet(0x40, max_sc=6, max_sym=2, mode=MMSE))
    env.push(env.random_packet(0x41, max_sc=6, max_sym=2, mode=DRSD))
    await run_until_idle(env, 3000)
    assert env.taken_path[MMSE] > 0 and env.taken_path[DRSD] > 0
    assert env.take_paths[0] == MMSE


@cocotb.test(**WATCHDOG)
async def prior_passes_random_gaps(dut):
    """Passes with and without priors on both paths, gaps on the vector and prior streams and
    random backpressure: every vector is taken with its own record and carries it on both halves."""
    env = await start(dut, random.Random(12), valid_rate=0.7, prior_rate=0.5, drsd_latency=40)
    packets = []
    for pkt_id in range(24):
        mode = DRSD if pkt_id % 3 == 1 else MMSE
        packet = env.random_packet(0x90 + pkt_id, max_sc=10, max_sym=3, mode=mode)
        packet.prior = pkt_id % 4 != 3
        packets.append(packet)
        env.push(packet)
    await run_until_idle(env, 20000)
    with_priors = [packet for packet in packets if packet.prior]
    assert all(len(packet.entry_cycle) == packet.vectors for packet in with_priors)
    beats = sum(packet.vectors * record.record_beats(packet.rec_llrs) for packet in with_priors)
    assert len(env.prior_takes) == beats
    assert env.prior_errs == 0 and env.prior_checked == 2 * len(env.takes)


@cocotb.test(**WATCHDOG)
async def prior_full_rate_mmse(dut):
    """Back-to-back passes with priors, every stream 1024-QAM, both streams and tready always
    ready: a take every 2 cycles across pass boundaries, and with two-beat records (8 streams) a
    prior beat in every cycle from the first take on, at the MMSE datapath's own latency."""
    env = await start(dut, random.Random(13), latency=MMSE_LATENCY, ready="always", valid_rate=1.0,
                      fill_rate=1.0, prior_rate=1.0)
    qam = pad_qam([5] * env.streams)
    for pkt_id in range(4):
        packet = Packet(pkt_id, env.streams, qam, 24, 5, 0x10)
        packet.prior = True
        env.push(packet)
    await run_until_idle(env, 4000)
    takes = env.takes
    assert len(takes) == 4 * 24 * 5
    assert all(b - a == 2 for a, b in zip(takes, takes[1:])), "input stalled"
    beats = record.record_beats(record.record_llr_count(qam, env.streams))
    assert len(env.prior_takes) == len(takes) * beats
    if beats == 2:
        after = [cycle for cycle in env.prior_takes if cycle > takes[0]]
        assert all(b - a == 1 for a, b in zip(after, after[1:])), "prior stream stalled"
    cycles = env.valid_cycles
    assert cycles[-1] - cycles[0] == 2 * (len(takes) - 1) + beats - 1, "output stalled"


@cocotb.test(**WATCHDOG)
async def prior_full_rate_drsd(dut):
    """Back-to-back DRSD passes with one-beat prior records at full rate: a take and an output
    record every VEC_PERIOD cycles."""
    env = await start(dut, random.Random(14), drsd_latency=200, ready="always", valid_rate=1.0,
                      fill_rate=1.0, prior_rate=1.0)
    streams = min(env.streams, DRSD_MAX_STREAMS)
    qam = pad_qam([3] * streams)
    for pkt_id in range(4):
        packet = Packet(pkt_id, streams, qam, 24, 5, 0x10, mode=DRSD, counter_hyp=1)
        packet.prior = True
        env.push(packet)
    await run_until_idle(env, 4000)
    takes = env.takes
    assert len(takes) == 4 * 24 * 5 and len(env.prior_takes) == len(takes)
    assert all(b - a == VEC_PERIOD for a, b in zip(takes, takes[1:])), "input stalled"
    cycles = env.valid_cycles
    assert all(b - a == VEC_PERIOD for a, b in zip(cycles, cycles[1:])), "output stalled"


@cocotb.test(**WATCHDOG)
async def prior_drains_and_abort(dut):
    """Drains and the remainder of a pass hit by ABORT.DET take their priors by count, so the
    passes after them stay aligned."""
    env = await start(dut, random.Random(15), latency=12, drsd_latency=50)
    plan = [(MMSE, ""), (MMSE, "drain"), (DRSD, ""), (DRSD, "abort"), (MMSE, "abort"),
            (DRSD, "drain"), (MMSE, ""), (DRSD, "")]
    packets = []
    for index, (mode, kind) in enumerate(plan):
        packet = env.random_packet(0xA0 + index, max_sc=8, max_sym=2, mode=mode)
        packet.num_sc = max(packet.num_sc, 6)
        packet.prior = True
        packet.pre_abort = kind == "drain"
        packets.append((packet, kind))
        env.push(packet)
    aborted = set()
    for _ in range(20000):
        active = env.active
        if active is not None and active.pkt_id not in aborted and active.taken >= 3:
            if any(packet is active and kind == "abort" for packet, kind in packets):
                env.abort_at[env.cycle + 1] = active.pkt_id
                aborted.add(active.pkt_id)
        await env.step()
        if env.idle() and len(aborted) == 2:
            break
    await run_until_idle(env, 100)
    assert env.hits == 2 and env.drained > 0
    assert all(len(packet.entry_cycle) == packet.vectors for packet, _ in packets)
    assert env.prior_errs == 0


@cocotb.test(**WATCHDOG)
async def prior_tlast_faults(dut):
    """An early prior tlast gives the rest of its pass zero priors, a missing one drops the beats
    up to the next tlast, each sets prior_frame_err once with the pass's ID (after the packet's
    head_take when its priors were taken ahead), and the following passes with priors are
    aligned."""
    env = await start(dut, random.Random(16), drsd_latency=40, prior_rate=0.7)
    plan = [("", MMSE), ("early", MMSE), ("", DRSD), ("missing", MMSE), ("", MMSE),
            ("missing", DRSD), ("none", MMSE), ("", DRSD), ("early", DRSD), ("", MMSE)]
    if env.streams == 8:
        plan += [("early_partial", MMSE), ("", MMSE)]
    packets = []
    for index, (fault, mode) in enumerate(plan):
        packet = env.random_packet(0xC0 + index, max_sc=8, max_sym=2, mode=mode)
        packet.num_sc = max(packet.num_sc, 4)
        packet.prior = fault != "none"
        if fault in ("early", "early_partial"):
            packet.prior_fault = fault
            packet.prior_fault_at = packet.vectors // 2
        elif fault == "missing":
            packet.prior_fault = fault
            packet.prior_extra = 1 + index % 3
        if fault == "early_partial":
            packet.num_streams = 8
            packet.qam = pad_qam([5] * 8)
        packets.append(packet)
        env.push(packet)

    # faults taken ahead: short prior streams behind long packets without priors
    for index, (fault, mode) in enumerate([("early", MMSE), ("missing", DRSD)]):
        ahead = env.random_packet(0xD0 + 2 * index, max_sc=8, max_sym=2, mode=mode)
        ahead.num_sc, ahead.num_sym = 12, 3
        packet = env.random_packet(0xD1 + 2 * index, max_sc=8, max_sym=2, mode=mode)
        packet.num_sc, packet.num_sym = (4, 1) if fault == "early" else (2, 1)
        packet.prior = True
        packet.prior_fault = fault
        packet.prior_fault_at = 0
        packets += [ahead, packet]
        env.push(ahead)
        env.push(packet)
    await run_until_idle(env, 20000)
    faults = [packet for packet in packets if packet.prior_fault]
    assert env.prior_errs == len(faults)
    assert 0 < env.prior_errs_held < len(faults), env.prior_errs_held
    cut = [packet for packet in faults if packet.prior_fault.startswith("early")]
    assert all(len(packet.entry_cycle) == packet.prior_fault_at + 1 for packet in cut)
    clean = [packet for packet in packets if packet.prior and not packet.prior_fault.startswith("early")]
    assert all(len(packet.entry_cycle) == packet.vectors for packet in clean)


@cocotb.test(**WATCHDOG)
async def prior_reset_partial_record(dut):
    """Reset with part of a prior record taken: tready is low in reset and in the first cycle
    after it, and the next pass with priors starts on its own first beat."""
    env = await start(dut, random.Random(17), prior_rate=0.6)
    qam = pad_qam([5] * env.streams)
    beats = record.record_beats(record.record_llr_count(qam, env.streams))
    for pkt_id in range(2):
        packet = Packet(0xE0 + pkt_id, env.streams, qam, 12, 3, 0x20)
        packet.prior = True
        env.push(packet)
    for _ in range(3000):
        await env.step()
        if len(env.takes) >= 3 and len(env.prior_takes) % beats == 1 % beats:
            break
    assert len(env.takes) >= 3
    partial = len(env.prior_takes) % beats == 1
    dut.rst_n.value = 0
    env.idle_inputs()
    dut.s_axis_prior_tvalid.value = 1
    dut.s_axis_vec_tvalid.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_prior_tready.value) == 0
        assert int(dut.s_axis_vec_tready.value) == 0
    env.reset_state()
    env.cycle += 3

    # the new pass's first prior beat is offered in the first cycle after reset
    packet = Packet(0xE8, env.streams, qam, 6, 2, 0x20)
    packet.prior = True
    env.push(packet)
    env.prior_offer = env.prior_stream.popleft()
    env.prior_rate = 1.0
    dut.rst_n.value = 1
    await env.step()
    assert not env.prior_takes, "prior beat taken before any pass was open"
    await run_until_idle(env, 2000)
    assert len(packet.entry_cycle) == packet.vectors
    assert env.prior_errs == 0
    assert partial or beats == 1


# PAIR MODE
@cocotb.test(**WATCHDOG)
async def pair_full_rate_never_stalls(dut):
    """Back-to-back 5-symbol pair packets of 64-QAM at 2 to 4 streams, tready high, with the DRSD
    stand-in at a pair latency: one take and one record every PAIR_VEC_PERIOD cycles."""
    env = await start(dut, random.Random(20), drsd_latency=60, pair_latency=90, ready="always",
                      valid_rate=1.0, fill_rate=1.0)
    top = min(env.streams, DRSD_MAX_STREAMS)
    for pkt_id in range(4):
        streams = 2 + pkt_id % (top - 1)
        env.push(Packet(pkt_id, streams, pad_qam([3] * streams), 24, 5, 0x10, mode=DRSD,
                        counter_hyp=1, pair=1))
    await run_until_idle(env, 6000)
    takes = env.takes
    assert len(takes) == 4 * 24 * 5 and set(env.take_forms) == {"pair"}
    assert all(b - a == PAIR_VEC_PERIOD for a, b in zip(takes, takes[1:])), "input stalled"
    cycles = env.valid_cycles
    assert len(cycles) == len(takes)
    assert all(b - a == PAIR_VEC_PERIOD for a, b in zip(cycles, cycles[1:])), "output stalled"


FORM_PLAN = [("drsd", ""), ("pair", ""), ("drsd", ""), ("pair", ""), ("mmse", ""), ("pair", ""),
             ("pair", "drain"), ("drsd", ""), ("pair", "abort"), ("mmse", ""), ("pair", "prior"),
             ("drsd", "prior"), ("pair", "prior"), ("pair", "")]
FORM_CHANGES = {("drsd", "pair"), ("pair", "drsd"), ("pair", "mmse"), ("mmse", "pair"),
                ("pair", "erase"), ("erase", "drsd"), ("erase", "mmse")}


async def form_changes(dut, seed, drsd_latency, pair_latency):
    """Runs FORM_PLAN with the given stand-in latencies and checks that every change of form
    waited for the DRSD records in flight and that records kept vector order."""
    env = await start(dut, random.Random(seed), latency=8, drsd_latency=drsd_latency,
                      pair_latency=pair_latency)
    forms = {"drsd": (DRSD, 0), "pair": (DRSD, 1), "mmse": (MMSE, 0)}
    packets = []
    for index, (form, kind) in enumerate(FORM_PLAN):
        mode, pair = forms[form]
        packet = env.random_packet(0x10 + index, max_sc=8, max_sym=2, mode=mode, pair=pair)
        packet.num_sc = max(packet.num_sc, 4)
        packet.pre_abort = kind == "drain"
        packet.prior = kind == "prior"
        packets.append((packet, kind))
        env.push(packet)

    aborted = None
    for _ in range(20000):
        active = env.active
        if aborted is None and active is not None and active.taken >= 3:
            if any(packet is active and kind == "abort" for packet, kind in packets):
                env.abort_at[env.cycle + 1] = active.pkt_id
                aborted = active
        await env.step()
        if env.idle() and aborted is not None:
            break
    await run_until_idle(env, 100)
    assert env.hits == 1 and env.misses == 0
    assert aborted.taken == aborted.vectors and env.drained > 0
    assert len(env.takes) == sum(packet.vectors for packet, _ in packets)
    assert env.form_wait_cycles > 0 and env.path_wait_cycles > 0
    assert env.prior_errs == 0
    changes = {(a, b) for a, b in zip(env.take_forms, env.take_forms[1:]) if a != b}
    assert FORM_CHANGES <= changes, changes


@cocotb.test(**WATCHDOG)
async def pair_slower_form_changes(dut):
    """Changes of DRSD form and of mode with the pair form 30 cycles slower than the other, so a
    one-stream vector taken too early would overtake pair records."""
    await form_changes(dut, 21, drsd_latency=50, pair_latency=80)


@cocotb.test(**WATCHDOG)
async def pair_faster_form_changes(dut):
    """The same changes with the pair form 35 cycles faster, so a pair vector taken too early would
    overtake one-stream records."""
    await form_changes(dut, 22, drsd_latency=80, pair_latency=45)


@cocotb.test(**WATCHDOG)
async def pair_abort_mid_packet(dut):
    """ABORT.DET in the middle of a pair packet: its remaining vectors become erasures once its
    DRSD records have retired, and the one-stream DRSD packet after it waits for the erasures."""
    env = await start(dut, random.Random(23), drsd_latency=40, pair_latency=90, valid_rate=1.0)
    streams = min(env.streams, DRSD_MAX_STREAMS)
    packet = Packet(0x70, streams, pad_qam([2] * streams), 8, 2, 0x18, mode=DRSD, pair=1)
    after = Packet(0x71, streams, pad_qam([1] * streams), 4, 1, 0x18, mode=DRSD)
    env.push(packet)
    env.push(after)
    placed = False
    for _ in range(6000):
        if not placed and env.active is packet and packet.taken == 5:
            env.abort_at[env.cycle + 1] = packet.pkt_id
            placed = True
        await env.step()
        if placed and env.idle():
            break
    await run_until_idle(env, 100)
    assert env.hits == 1
    first_erasure = env.take_forms.index("erase")
    assert env.take_forms[:first_erasure] == ["pair"] * first_erasure and first_erasure >= 5
    assert env.take_forms[packet.vectors:] == ["drsd"] * after.vectors
    assert env.drained == packet.vectors - first_erasure
    assert env.takes[first_erasure] - env.takes[first_erasure - 1] > env.pair_latency
    assert env.path_wait_cycles > 0


# RAM wrappers and the behavioural models of the macros they tile onto
LIBRARY = [path for path in rtl_files() if path.parent.name in ("lib", "macros")]

SOURCES = LIBRARY + [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "rtl/if/gmd_state_wr_if.sv",
    "rtl/if/gmd_bank_if.sv",
    "rtl/if/gmd_det_ctrl_if.sv",
    "rtl/if/gmd_state_rd_if.sv",
    "rtl/if/gmd_det_if.sv",
    "rtl/if/gmd_llr_if.sv",
    "rtl/if/gmd_credit_if.sv",
    "rtl/if/gmd_cmpl_if.sv",
    "rtl/units/gmd_state_mem.sv",
    "rtl/units/gmd_det_prior.sv",
    "rtl/units/gmd_det_seq.sv",
    "rtl/units/gmd_llr_assembler.sv",
    "dv/checkers/gmd_state_mem_chk.sv",
    "dv/checkers/gmd_det_seq_chk.sv",
    "dv/checkers/gmd_llr_assembler_chk.sv",
    "dv/unit/det_seq/gmd_det_seq_tb.sv",
]


@pytest.mark.parametrize("size", [8, 4, 2])
def test_det_seq(size):
    run(f"det_seq_{size}", "gmd_det_seq_tb", SOURCES, "test_det_seq", Path(__file__).parent,
        parameters={"NUM_RX": size, "NUM_STREAMS": size, "MAX_SUBCARRIERS": 64})
