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
    listeners: list = field(default_factory=list)  # called with every record after its check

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
            for listener in self.listeners:
                listener(record)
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
        for listener in self.listeners:
            listener(record)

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


# CHAIN RULES
BANK_FREE = 0
BANK_FILLING = 1
BANK_READY = 2
BANK_DRAINING = 3
BANK_RETAINED = 4  # LEVELS shows it as ready, with its RETAINED bit set

OUTCOME_OK = 0
OUTCOME_ABORTED = 1
OUTCOME_DRAINED = 2

QUEUED, STARTED, RUNNING, DONE = "queued", "started", "running", "done"


@dataclass
class Pass:
    pkt_id: int
    repass: bool
    keep: bool
    prior: bool
    vectors: int
    chan_start: int = 0
    chan_end: int = 0
    vec_start: int = 0
    vec_end: int = 0
    slot: object = None  # chain slot while the pass belongs to a chain
    state: str = QUEUED
    bank: int = None
    drain: bool = False
    aborted: bool = False
    drained: bool = False  # made a drain by a release of its chain
    squashed: bool = False
    retired: bool = False
    hit: bool = False  # ABORT.DET passed to the sequencer
    ended: bool = False  # the sequencer has released the bank after the pass
    retained: bool = False
    prior_frame: bool = False
    ill_count: int = None
    erasures: int = 0


@dataclass
class Slot:
    name: int
    shape: dict
    released: bool = False
    end: bool = False
    bank: int = 0
    started: bool = False
    queued: int = 0
    running: int = 0


@dataclass
class Shape:
    mode: int
    num_streams: int
    num_rx: int
    qam: tuple
    num_sc: int
    pair: int = 0


class ChainModel:
    """Job control as software sees it: pushes, chain slots, banks, aborts, releases, completions.

    The model is driven by the testbench's writes and by the records that reach the output.
    A packet starts as soon as the model sees a free bank, and a first pass retires its
    last subcarrier when the testbench reports its channel stream taken, so the bank
    states and levels it gives hold once the streams are idle.
    """

    STICKY = ("DESC_ERR", "OVERFLOW", "ABORT_MISS", "ABORTED", "PRIOR_FRAME", "CHAIN_ERR",
              "RELEASED", "RELEASE_MISS", "CHAIN_CLOSED")

    def __init__(self, build, desc_depth=8, slots=2):
        self.build = build
        self.desc_depth = desc_depth
        self.slots = [None] * slots
        self.closed = [(0, 0)] * slots  # NAME and BANK that a closed slot keeps
        self.passes = []  # pushed and not completed, in push order
        self.banks = [BANK_FREE, BANK_FREE]
        self.bank_owner = [None, None]
        self.status = set()
        self.prior_id = 0
        self.completions = deque()
        self.chan_claimed = 0
        self.vec_claimed = 0

    # LOOK-UPS
    def open_slots(self):
        return [slot for slot in self.slots if slot is not None]

    def slot_named(self, name):
        for slot in self.open_slots():
            if slot.name == name:
                return slot
        return None

    def outstanding(self, pkt_id):
        for item in self.passes:
            if item.pkt_id == pkt_id:
                return item
        return None

    def queue_level(self):
        return sum(item.state == QUEUED for item in self.passes)

    # PUSH
    def push(self, desc):
        """Predict a push and apply it. Returns the STATUS bits it raises, in table order."""
        repass, keep, prior = bool(desc.repass), bool(desc.keep), bool(desc.prior)
        source = desc.source_id
        illegal, chain_rule = False, False

        if self.outstanding(desc.pkt_id) is not None:
            illegal = True
        if self.slot_named(desc.pkt_id) is not None:
            illegal = chain_rule = True
        if prior and desc.llr_scale == 0:
            illegal = True
        if desc.num_sym == 0:
            illegal = True

        if repass:
            slot = self.slot_named(source)
            if slot is None or slot.released or slot.end:
                illegal = chain_rule = True
            shape = slot.shape if slot is not None else None
        else:
            slot = None
            shape = Shape(desc.mode, desc.num_streams, desc.num_rx, tuple(desc.qam), desc.num_sc,
                          getattr(desc, "pair", 0))
            if field_error(desc, self.build):
                illegal = True
            opened = self.open_slots()
            if len(opened) == len(self.slots):
                if keep or not any(item.end or item.released for item in opened):
                    illegal = chain_rule = True

        if illegal:
            raised = ["DESC_ERR"] + (["CHAIN_ERR"] if chain_rule else [])
        elif self.queue_level() >= self.desc_depth:
            raised = ["OVERFLOW"]
        else:
            raised = []
        self.status.update(raised)
        if raised:
            return raised

        vectors = shape.num_sc * desc.num_sym
        item = Pass(desc.pkt_id, repass, keep, prior, vectors)
        item.vec_start, item.vec_end = self.vec_claimed, self.vec_claimed + vectors
        self.vec_claimed += vectors
        if not repass:
            beats = 1 + shape.num_sc * shape.num_rx
            item.chan_start, item.chan_end = self.chan_claimed, self.chan_claimed + beats
            self.chan_claimed += beats
        if repass:
            item.slot = slot
            slot.queued += 1
            slot.end |= not keep
        elif keep:
            index = self.slots.index(None)
            item.slot = self.slots[index] = Slot(desc.pkt_id, shape, queued=1)
        self.passes.append(item)
        self.settle()
        return raised

    # PROGRESS
    def settle(self):
        """Start queued passes in order while they can start."""
        for item in self.passes:
            if item.state != QUEUED:
                continue
            if not item.repass:
                if BANK_FREE not in self.banks:
                    return
                item.bank = self.banks.index(BANK_FREE)
                self.banks[item.bank] = BANK_FILLING
                self.bank_owner[item.bank] = item
                if item.slot is not None:
                    item.slot.bank, item.slot.started = item.bank, True
            elif item.slot is not None:
                item.bank = item.slot.bank
            item.state = STARTED

    def channel_taken(self, count):
        """Ingest has taken count channel beats, so every first pass within them has retired.

        A drained first pass may have completed before its bank goes free, so the banks'
        owners are looked at, not the outstanding passes.
        """
        for owner in list(self.bank_owner):
            if isinstance(owner, Pass) and not owner.retired and owner.chan_end <= count:
                self.retire(owner)

    def advance(self, vectors_taken):
        """Let the sequencer take every pass that it can by now.

        The sequencer takes the head of the detection order once the pass before it has all
        its vectors and the head is ready: a drain, a repass whose bank is retained, or a
        first pass whose bank is ready.
        """
        for item in list(self.passes):
            if item.state == RUNNING:
                if vectors_taken < item.vec_end:
                    return
                continue
            if item.state != STARTED:
                return
            if not item.drain:
                state = self.banks[item.bank] if item.bank is not None else None
                if item.repass and not (state == BANK_RETAINED
                                        and self.bank_owner[item.bank] is item.slot):
                    return
                if not item.repass and not (state == BANK_READY
                                            and self.bank_owner[item.bank] is item):
                    return
            self.take(item)
            if vectors_taken < item.vec_end:
                return

    def retire(self, item):
        item.retired = True
        if self.bank_owner[item.bank] is not item or self.banks[item.bank] != BANK_FILLING:
            return
        if item.drain:
            self.free(item.bank)
        else:
            self.banks[item.bank] = BANK_READY

    def free(self, bank):
        self.banks[bank] = BANK_FREE
        self.bank_owner[bank] = None
        self.settle()

    def take(self, item):
        """The sequencer takes the pass at the head of the detection order."""
        if not item.repass and not item.retired and not item.drain:
            self.retire(item)
        slot = item.slot
        item.state = RUNNING
        if item.drain:
            item.slot = None
            if slot is not None:
                slot.queued -= 1
                if not item.keep and not slot.released:
                    self.release_slot(slot)
            return
        if slot is not None:
            slot.queued -= 1
            slot.running += 1
        self.banks[item.bank] = BANK_DRAINING
        self.bank_owner[item.bank] = item

    def end(self, item):
        """The sequencer releases the bank after a pass it read (last state read or abort hit)."""
        slot = item.slot
        item.slot = None
        if slot is None:
            self.free(item.bank)
            return
        slot.running -= 1
        if not item.keep:
            self.close(slot)
        elif slot.released:
            if slot.running == 0:
                self.close(slot)
        else:
            item.retained = True
            self.banks[item.bank] = BANK_RETAINED
            self.bank_owner[item.bank] = slot

    def close(self, slot):
        index = self.slots.index(slot)
        self.slots[index] = None
        self.closed[index] = (slot.name, slot.bank if slot.started else 0)
        self.status.add("CHAIN_CLOSED")
        for item in self.passes:
            if item.slot is slot:
                item.slot = None
        # A first pass still filling or waiting frees its bank by the drain rules instead
        owner = self.bank_owner[slot.bank] if slot.started else None
        if owner is not None and not (isinstance(owner, Pass) and owner.state == STARTED):
            self.free(slot.bank)

    def release_slot(self, slot):
        """Release of an open chain that is not released: drain its queued passes."""
        slot.released = True
        for item in self.passes:
            if item.slot is slot and item.state in (QUEUED, STARTED):
                if not item.drain:
                    item.drained = True
                self.make_drain(item)
                item.slot = None
        slot.queued = 0
        if slot.running == 0:
            self.close(slot)

    def make_drain(self, item):
        """A drain never reads its bank, so a first pass that is ready frees it at once."""
        item.drain = True
        item.erasures = item.vectors
        if not item.repass and item.state == STARTED and self.bank_owner[item.bank] is item \
                and self.banks[item.bank] == BANK_READY:
            self.free(item.bank)

    # SOFTWARE WRITES
    def release(self, name):
        slot = self.slot_named(name)
        if slot is None or slot.released:
            self.status.add("RELEASE_MISS")
            return "RELEASE_MISS"
        self.status.add("RELEASED")
        self.release_slot(slot)
        return "RELEASED"

    def abort(self, pkt_id, stage, chan_taken, vectors_taken):
        """Predict an abort from the stream positions the testbench has seen."""
        item = self.outstanding(pkt_id)
        answer = "ABORT_MISS"
        if item is not None and not item.aborted:
            # A pass whose vectors are being taken has been taken by the sequencer
            if item.state == STARTED and vectors_taken > item.vec_start:
                self.take(item)
            if stage == "PRE":
                if not item.repass and item.state != QUEUED \
                        and item.chan_start < chan_taken < item.chan_end:
                    item.squashed = True
                    answer = self.abort_queued(item)
            elif item.state in (QUEUED, STARTED):
                answer = self.abort_queued(item)
            elif item.state == RUNNING and vectors_taken < item.vec_end:
                item.aborted = item.hit = True
                item.erasures = item.vectors if item.drain else None
                answer = "ABORTED"
                # The sequencer releases the bank at the hit, before the erasures of the
                # remaining vectors reach the output
                if not item.drain:
                    self.end(item)
                    item.ended = True
        self.status.add(answer)
        return answer

    def abort_queued(self, item):
        """An abort that acts before the sequencer takes the pass makes it a drain."""
        item.aborted = True
        slot = item.slot
        if not item.drain:
            self.make_drain(item)
        if slot is not None and not item.repass and not slot.released:
            self.release_slot(slot)
        return "ABORTED"

    def clear(self, names):
        self.status.difference_update(names)

    # OUTPUT
    def record(self, record):
        """A record reached the output: the first takes its pass, the last completes it."""
        item = self.outstanding(record.pkt_id)
        if item is None:
            return
        if record.first and item.state != RUNNING:
            if item.state == QUEUED:
                item.state = STARTED
            self.take(item)
        if record.last:
            if not item.drain and not item.ended:
                self.end(item)
            self.complete(item)

    def complete(self, item):
        if item.prior_frame:
            self.status.add("PRIOR_FRAME")
            self.prior_id = item.pkt_id
        outcome = OUTCOME_ABORTED if item.aborted else OUTCOME_DRAINED if item.drained \
            else OUTCOME_OK
        ill = 0 if item.repass else None if item.drain else item.ill_count
        self.completions.append({
            "PKT_ID": item.pkt_id, "OUTCOME": outcome, "RETAINED": int(item.retained),
            "REPASS": int(item.repass), "PRIOR_FRAME": int(item.prior_frame),
            "RECORDS": item.vectors, "ERASURES": item.erasures, "ILL_COUNT": ill})
        self.passes.remove(item)
        item.state = DONE
        self.settle()

    def chains_word(self):
        """CHAINS fields. A closed slot keeps the name and bank of its last chain."""
        fields = {}
        for index, slot in enumerate(self.slots):
            if slot is None:
                name, bank = self.closed[index]
                flags = (0, 0, 0, 0)
            else:
                name, bank = slot.name, slot.bank if slot.started else 0
                flags = (1, int(slot.released), int(slot.end), int(slot.started))
            fields.update({f"NAME{index}": name, f"BANK{index}": bank})
            fields.update({f"{field}{index}": flag for field, flag in
                           zip(("OPEN", "RELEASED", "END", "STARTED"), flags)})
        return fields

    def levels(self):
        shown = [BANK_READY if state == BANK_RETAINED else state for state in self.banks]
        retained = sum(1 << bank for bank, state in enumerate(self.banks)
                       if state == BANK_RETAINED)
        squash = sum(1 << bank for bank, owner in enumerate(self.bank_owner)
                     if isinstance(owner, Pass) and owner.squashed
                     and self.banks[bank] == BANK_FILLING)
        started = sum(item.state in (STARTED, RUNNING) for item in self.passes)
        return {"DESC_LEVEL": self.queue_level(), "STARTED": started, "BANK0": shown[0],
                "BANK1": shown[1], "SQUASH": squash, "RETAINED": retained}


def field_error(desc, build):
    """The descriptor rules on the fields alone, as for a packet without chain flags."""
    if desc.num_streams == 0 or desc.num_streams > build.num_streams:
        return True
    if desc.num_rx < desc.num_streams or desc.num_rx > build.num_rx:
        return True
    used = list(desc.qam[:desc.num_streams])
    if any(code < 1 or code > 5 for code in used):
        return True
    if desc.num_sc == 0 or desc.num_sc > build.max_sc or desc.num_sym == 0:
        return True
    if getattr(desc, "pair", 0) and (desc.mode == 0 or desc.num_streams < 2):
        return True
    return desc.mode == 1 and (desc.num_streams > 4 or any(code > 3 for code in used))
