"""Job-control rules for chains, repasses, releases and completions, stepped once per clock."""

from dataclasses import dataclass, field

from gmd_model.descriptor import Build, Descriptor, descriptor_error

OK, ABORTED, DRAINED = 0, 1, 2
MODE_MMSE = 0
SHAPE_FIELDS = ("mode", "pair", "num_streams", "num_rx", "qam", "num_sc")

# STATUS bits the model predicts
ST_DESC_ERR = 1 << 0
ST_OVERFLOW = 1 << 1
ST_ABORT_MISS = 1 << 2
ST_ABORTED = 1 << 3
ST_PRIOR_FRAME = 1 << 8
ST_CHAIN_ERR = 1 << 9
ST_RELEASED = 1 << 10
ST_RELEASE_MISS = 1 << 11
ST_CHAIN_CLOSED = 1 << 12
MODEL_STATUS = (ST_DESC_ERR | ST_OVERFLOW | ST_ABORT_MISS | ST_ABORTED | ST_PRIOR_FRAME | ST_CHAIN_ERR
                | ST_RELEASED | ST_RELEASE_MISS | ST_CHAIN_CLOSED)


@dataclass
class Pass:
    pkt_id: int
    mode: int
    keep: bool
    prior: bool
    repass: bool
    num_sc: int
    num_sym: int
    member: bool = False
    slot: int = 0
    bank: int = None
    drain: bool = False
    aborted: bool = False
    retained: bool = False
    prior_frame: bool = False
    taken: bool = False

    @property
    def records(self):
        return self.num_sc * self.num_sym


@dataclass
class Slot:
    open: bool = False
    released: bool = False
    end: bool = False
    started: bool = False
    bank: int = 0
    name: int = 0
    shape: dict = field(default_factory=dict)
    queued: int = 0
    running: int = 0


def pair_error(staged):
    """The registers' rule for PAIR: DRSD only, and at least 2 streams."""
    return bool(staged["pair"]) and (staged["mode"] == MODE_MMSE or staged["num_streams"] < 2)


def unpack_staging(desc0, desc1, desc2):
    return {
        "pkt_id": desc0 & 0xFF, "mode": (desc0 >> 8) & 1, "counter_hyp": (desc0 >> 9) & 1,
        "keep": bool((desc0 >> 10) & 1), "prior": bool((desc0 >> 11) & 1),
        "repass": bool((desc0 >> 12) & 1), "pair": (desc0 >> 13) & 1,
        "num_streams": (desc0 >> 16) & 0xF,
        "num_rx": (desc0 >> 20) & 0xF, "llr_scale": (desc0 >> 24) & 0xFF,
        "qam": [(desc1 >> (3 * s)) & 7 for s in range(8)], "source_id": (desc1 >> 24) & 0xFF,
        "num_sc": desc2 & 0x7FF, "num_sym": (desc2 >> 16) & 0xFFF,
    }


def check_shape(desc, p):
    """The queue entry's shape, as unpacked from desc_t, against the pass's own or its chain's."""
    qam = sum((code & 7) << (3 * s) for s, code in enumerate(p.shape["qam"][:8]))
    want = dict(p.shape, qam=qam)
    got = {key: desc[key] for key in SHAPE_FIELDS}
    assert got == want, f"queue entry of {p.pkt_id:#x} has shape {got}, expected {want}"


class JobModel:
    """Descriptor queue, detection order and chain slots as the register description defines them."""

    def __init__(self, build):
        self.build = Build(*build)
        self.reset()

    def reset(self):
        self.desc = []  # pushed, not started
        self.order = []  # started, not completed
        self.slots = [Slot(), Slot()]
        self.retained = [False, False]
        self.running_in = {}  # bank -> pass taken into it and not yet released
        self.cmpl = []  # completions written and not popped
        self.completions = []  # every completion, in order
        self.status = 0
        self.input = None  # first pass whose channel stream is open
        self.last_taken = None
        self.vec_done = True
        self.forwarded = None
        self.pre_hit = False
        self.closed = []  # names of closed chains, in order

    # PUSH
    def judge(self, staged):
        """(illegal, chain error, pass) for a push acting now, on the state at the start of the cycle."""
        slots = self.slots
        outstanding = {p.pkt_id for p in self.desc} | {p.pkt_id for p in self.order}
        names = {s.name for s in slots if s.open}
        chain_err = staged["pkt_id"] in names
        source = None
        if staged["repass"]:
            source = next((c for c, s in enumerate(slots) if s.open and s.name == staged["source_id"]),
                          None)
            if source is None or slots[source].released or slots[source].end:
                chain_err = True
        elif all(s.open for s in slots):
            way_out = any(s.end or s.released for s in slots)
            if staged["keep"] or not way_out:
                chain_err = True
        if staged["repass"] and source is not None:
            shape = dict(slots[source].shape)
        else:
            shape = {key: staged[key] for key in SHAPE_FIELDS}
        illegal = chain_err or staged["num_sym"] == 0 or staged["pkt_id"] in outstanding
        if not staged["repass"]:
            desc = Descriptor(pkt_id=staged["pkt_id"], num_streams=staged["num_streams"],
                              num_rx=staged["num_rx"], qam=staged["qam"], num_sc=staged["num_sc"],
                              num_sym=staged["num_sym"], mode=staged["mode"])
            illegal = illegal or descriptor_error(desc, self.build) or pair_error(staged)
        if staged["prior"] and staged["llr_scale"] == 0:
            illegal = True
        new = Pass(pkt_id=staged["pkt_id"], mode=shape["mode"], keep=staged["keep"],
                   prior=staged["prior"], repass=staged["repass"], num_sc=shape["num_sc"],
                   num_sym=staged["num_sym"])
        if staged["repass"]:
            new.member, new.slot = True, source if source is not None else 0
        elif staged["keep"]:
            new.member, new.slot = True, 0 if not slots[0].open else 1
        new.shape = shape
        return illegal, chain_err, new

    def accept(self, new):
        self.desc.append(new)
        if not new.member:
            return
        slot = self.slots[new.slot]
        if new.repass:
            slot.queued += 1
            if not new.keep:
                slot.end = True
        else:
            self.slots[new.slot] = Slot(open=True, name=new.pkt_id, shape=new.shape, queued=1)

    # RELEASES
    def release_slot(self, c):
        slot = self.slots[c]
        slot.released = True
        slot.queued = 0
        for p in self.desc + [p for p in self.order if not p.taken]:
            if p.member and p.slot == c:
                p.member = False
                p.drain = True

    def release(self, name):
        c = next((c for c, s in enumerate(self.slots) if s.open and not s.released and s.name == name),
                 None)
        if c is None:
            self.status |= ST_RELEASE_MISS
            return
        self.status |= ST_RELEASED
        self.release_slot(c)

    def close_idle(self):
        for c, slot in enumerate(self.slots):
            if slot.open and slot.released and slot.running == 0:
                self.close(c)

    def close(self, c):
        slot = self.slots[c]
        if slot.started and self.retained[slot.bank]:
            self.retained[slot.bank] = False
        self.closed.append(slot.name)
        self.slots[c] = Slot(name=slot.name, bank=slot.bank)
        self.status |= ST_CHAIN_CLOSED

    # ABORTS
    def abort(self, pkt_id, det, chan_done):
        """Returns True when the abort goes to the sequencer."""
        if not det:
            p = self.input
            self.pre_hit = p is not None and p.pkt_id == pkt_id and not chan_done and not p.aborted
            if self.pre_hit:
                self.hit(p)
            else:
                self.status |= ST_ABORT_MISS
            return False
        for p in self.desc + [p for p in self.order if not p.taken]:
            if p.pkt_id == pkt_id:
                if p.aborted:
                    break
                self.hit(p)
                return False
        else:
            p = self.last_taken
            if (p is not None and p.pkt_id == pkt_id and p in self.order and not p.aborted
                    and not self.vec_done):
                self.forwarded = p
                return True
        self.status |= ST_ABORT_MISS
        return False

    def hit(self, p):
        self.status |= ST_ABORTED
        first_member = p.member and not p.repass
        p.aborted = True
        p.drain = True
        if first_member:
            self.release_slot(p.slot)

    def answer(self, hit):
        p, self.forwarded = self.forwarded, None
        if hit:
            p.aborted = True
            self.status |= ST_ABORTED
        else:
            self.status |= ST_ABORT_MISS

    # DETECTION
    def start_due(self):
        return bool(self.desc) and self.desc[0].repass and len(self.order) + len(self.cmpl) < 8

    def start(self, pkt_id=None, bank=None, desc=None):
        p = self.desc.pop(0)
        if pkt_id is not None:
            assert not p.repass and p.pkt_id == pkt_id, f"start of {pkt_id:#x}, model head {p}"
            if desc is not None:
                check_shape(desc, p)
            p.bank = bank
            self.input = p
            if p.member:
                self.slots[p.slot].started = True
                self.slots[p.slot].bank = bank
        else:
            p.bank = self.slots[p.slot].bank
        self.order.append(p)

    def take(self, pkt_id, drain, bank, desc=None):
        p = next(p for p in self.order if not p.taken)
        assert (p.pkt_id, p.drain) == (pkt_id, bool(drain)), f"take of {pkt_id:#x} drain {drain}, model {p}"
        if desc is not None:
            check_shape(desc, p)
        if not p.drain:
            assert bank == p.bank, f"take of {pkt_id:#x} in bank {bank}, model {p}"
        p.taken = True
        self.last_taken = p
        self.vec_done = False
        if p.member:
            slot = self.slots[p.slot]
            slot.queued -= 1
            if p.drain and not p.keep:
                self.release_slot(p.slot)
            elif not p.drain:
                slot.running += 1
        if not p.drain:
            self.running_in[bank] = p
            if p.repass:
                assert self.retained[bank], f"repass {pkt_id:#x} taken from a bank not retained"
                self.retained[bank] = False

    def bank_release(self, bank):
        p = self.running_in.pop(bank)
        c = next((c for c, s in enumerate(self.slots) if s.open and s.started and s.bank == bank), None)
        if c is None:
            return
        slot = self.slots[c]
        slot.running -= 1
        if not p.keep:
            self.close(c)
        elif not slot.released:
            self.retained[bank] = True
            p.retained = True

    def complete(self, pkt_id, erasures, ill):
        p = self.order.pop(0)
        assert p.pkt_id == pkt_id, f"completion of {pkt_id:#x}, model head {p}"
        if self.input is p:
            self.input = None
        outcome = ABORTED if p.aborted else DRAINED if p.drain else OK
        entry = {"pkt_id": p.pkt_id, "outcome": outcome, "retained": int(p.retained),
                 "repass": int(p.repass), "prior_frame": int(p.prior_frame), "records": p.records,
                 "erasures": p.records if p.drain else erasures if p.aborted else 0,
                 "ill": 0 if p.repass else ill}
        self.cmpl.append(entry)
        self.completions.append(entry)

    # READOUT
    def chains_reg(self):
        value = 0
        for c, s in enumerate(self.slots):
            value |= (s.name | s.open << 8 | s.released << 9 | s.end << 10 | s.bank << 11
                      | s.started << 12) << (16 * c)
        return value
