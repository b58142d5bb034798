from collections import deque
from dataclasses import dataclass, field

import numpy as np

LANES = 40
LLR_W = 8

# TUSER FIELDS (low bit, width)
TUSER = {
    "pkt_id": (0, 8),
    "sym": (8, 12),
    "sc": (20, 10),
    "ill": (30, 1),
    "erasure": (31, 1),
    "first": (32, 1),
    "last": (33, 1),
}


def pack_user(**fields):
    word = 0
    for name, value in fields.items():
        low, width = TUSER[name]
        word |= (int(value) & ((1 << width) - 1)) << low
    return word


def unpack_user(word):
    return {name: (int(word) >> low) & ((1 << width) - 1) for name, (low, width) in TUSER.items()}


@dataclass
class Record:
    pkt_id: int
    sym: int
    sc: int
    llrs: tuple
    ill: bool = False
    erasure: bool = False
    first: bool = False
    last: bool = False
    erasable: bool = False  # an abort may replace this record by an erasure

    def user(self):
        return pack_user(pkt_id=self.pkt_id, sym=self.sym, sc=self.sc, ill=self.ill,
                         erasure=self.erasure, first=self.first, last=self.last)

    def erased(self):
        """The erasure record that replaces this one: same length and indices, zero LLRs."""
        return Record(self.pkt_id, self.sym, self.sc, (0,) * len(self.llrs), ill=False,
                      erasure=True, first=self.first, last=self.last)

    def key(self):
        return (self.pkt_id, self.sym, self.sc)


def beats_of(record):
    """(tdata, tkeep, tlast) of every beat of a record as the port carries it."""
    beats = []
    count = len(record.llrs)
    for start in range(0, max(count, 1), LANES):
        lanes = record.llrs[start:start + LANES]
        data = 0
        for lane, value in enumerate(lanes):
            data |= (int(value) & 0xFF) << (lane * LLR_W)
        keep = (1 << len(lanes)) - 1
        beats.append((data, keep, start + LANES >= count))
    return beats


def decode_frame(frame):
    """Record carried by an uncompacted AxiStreamFrame, and any shape errors found."""
    errors = []
    data = bytes(frame.tdata)
    keep = list(frame.tkeep) if frame.tkeep else [1] * len(data)
    users = list(frame.tuser) if isinstance(frame.tuser, list) else [frame.tuser] * len(data)
    if len(data) % LANES:
        errors.append(f"frame of {len(data)} bytes is not whole beats")
    beats = len(data) // LANES
    llrs = []
    for beat in range(beats):
        lanes = slice(beat * LANES, (beat + 1) * LANES)
        beat_keep = keep[lanes]
        used = sum(beat_keep)
        if beat_keep != [1] * used + [0] * (LANES - used) or used == 0:
            errors.append(f"beat {beat}: tkeep {beat_keep} is not a run from lane 0")
        if beat < beats - 1 and used != LANES:
            errors.append(f"beat {beat}: tkeep not full on a beat without tlast")
        for lane in range(LANES):
            value = data[beat * LANES + lane]
            if beat_keep[lane]:
                llrs.append(value - 256 if value > 127 else value)
            elif value:
                errors.append(f"beat {beat} lane {lane}: unused lane carries {value:#04x}")
    if len(set(users)) > 1:
        errors.append("tuser changes within a record")
    user = unpack_user(users[0] if users else 0)
    record = Record(user["pkt_id"], user["sym"], user["sc"], tuple(llrs), ill=bool(user["ill"]),
                    erasure=bool(user["erasure"]), first=bool(user["first"]),
                    last=bool(user["last"]))
    if beats > 2:
        errors.append(f"record of {beats} beats")
    if any(value == -128 for value in llrs):
        errors.append("LLR -128 outside the symmetric range")
    return record, errors


@dataclass
class PacketTally:
    records: int = 0
    erasures: int = 0


@dataclass
class Scoreboard:
    """Expected records in vector order, checked one by one as the sink delivers them."""

    log: object = None
    max_reports: int = 10
    expected: deque = field(default_factory=deque)
    errors: list = field(default_factory=list)
    received: int = 0
    mismatched: int = 0
    tally: dict = field(default_factory=dict)
    erasing: set = field(default_factory=set)  # packets whose records have turned to erasures
    keep: bool = False  # keep every received record, by packet
    kept: dict = field(default_factory=dict)

    def expect(self, records):
        self.expected.extend(records)

    def error(self, text):
        if len(self.errors) < self.max_reports and self.log is not None:
            self.log.error(text)
        self.errors.append(text)

    def check_frame(self, frame):
        record, shape_errors = decode_frame(frame)
        for text in shape_errors:
            self.error(f"record {self.received} {record.key()}: {text}")
        self.check(record)

    def check(self, record):
        index = self.received
        self.received += 1
        tally = self.tally.setdefault(record.pkt_id, PacketTally())
        tally.records += 1
        tally.erasures += record.erasure
        if self.keep:
            self.kept.setdefault(record.pkt_id, []).append(record)
        if not self.expected:
            self.mismatched += 1
            self.error(f"record {index} {record.key()}: no record expected")
            return
        want = self.expected.popleft()
        if want.erasable and (record.erasure or want.pkt_id in self.erasing):
            self.erasing.add(want.pkt_id)
            want = want.erased()
        problems = []
        if record.key() != want.key():
            problems.append(f"indices {record.key()}, expected {want.key()}")
        for name in ("ill", "erasure", "first", "last"):
            if getattr(record, name) != getattr(want, name):
                problems.append(f"{name} {int(getattr(record, name))}, expected "
                                f"{int(getattr(want, name))}")
        if len(record.llrs) != len(want.llrs):
            problems.append(f"{len(record.llrs)} LLRs, expected {len(want.llrs)}")
        else:
            lanes = [n for n, (a, b) in enumerate(zip(record.llrs, want.llrs)) if a != b]
            if lanes:
                shown = ", ".join(f"llr {n}: {record.llrs[n]} expected {want.llrs[n]}"
                                  for n in lanes[:4])
                problems.append(f"{len(lanes)} LLRs differ ({shown})")
        if problems:
            self.mismatched += 1
            self.error(f"record {index} {want.key()}: " + "; ".join(problems))

    @property
    def pending(self):
        return len(self.expected)

    def kept_llrs(self, pkt_id):
        """LLRs of a packet's kept records as one array (records, bits), in arrival order."""
        records = self.kept.get(pkt_id, [])
        assert records, f"no records kept for packet {pkt_id}"
        return np.array([record.llrs for record in records], dtype=np.int64)

    def summary(self):
        return (f"{self.received} records received, {self.mismatched} mismatched, "
                f"{self.pending} still expected, {len(self.errors)} errors")

    def assert_clean(self):
        assert not self.errors, f"scoreboard: {self.summary()}; first: {self.errors[0]}"
        assert not self.expected, f"scoreboard: {self.summary()}"
