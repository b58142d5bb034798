from dataclasses import dataclass

from . import constellation, record
from .formats import CPLX_W, IQ_W, MODE_DRSD, NOISE_W, OUTCOME_OK, pack_complex, unpack_complex


@dataclass(frozen=True)
class Build:
    num_rx: int
    num_streams: int
    max_sc: int

    @property
    def axis_w(self):
        return CPLX_W * max(self.num_rx, self.num_streams)


LARGE = Build(8, 8, 1024)
SMALL = Build(4, 4, 256)
PROOF = Build(2, 2, 16)


@dataclass
class Descriptor:
    pkt_id: int
    num_streams: int
    num_rx: int
    qam: list
    num_sc: int
    num_sym: int
    llr_scale: int = 16
    mode: int = 0
    counter_hyp: int = 0
    keep: int = 0
    prior: int = 0
    repass: int = 0
    source_id: int = 0
    pair: int = 0

    def __post_init__(self):
        self.qam = list(self.qam) + [0] * (8 - len(self.qam))

    def words(self):
        """DESC0, DESC1 and DESC2 as software writes them."""
        desc0 = (self.pkt_id & 0xFF) | (self.mode & 1) << 8 | (self.counter_hyp & 1) << 9 \
            | (self.keep & 1) << 10 | (self.prior & 1) << 11 | (self.repass & 1) << 12 \
            | (self.pair & 1) << 13 | (self.num_streams & 0xF) << 16 | (self.num_rx & 0xF) << 20 \
            | (self.llr_scale & 0xFF) << 24
        desc1 = (self.source_id & 0xFF) << 24
        for stream, code in enumerate(self.qam[:8]):
            desc1 |= (code & 7) << (3 * stream)
        desc2 = (self.num_sc & 0x7FF) | (self.num_sym & 0xFFF) << 16
        return desc0, desc1, desc2

    @classmethod
    def from_words(cls, desc0, desc1, desc2):
        return cls(pkt_id=desc0 & 0xFF, mode=(desc0 >> 8) & 1, counter_hyp=(desc0 >> 9) & 1,
                   keep=(desc0 >> 10) & 1, prior=(desc0 >> 11) & 1, repass=(desc0 >> 12) & 1,
                   pair=(desc0 >> 13) & 1,
                   source_id=(desc1 >> 24) & 0xFF, num_streams=(desc0 >> 16) & 0xF, num_rx=(desc0 >> 20) & 0xF,
                   llr_scale=(desc0 >> 24) & 0xFF, qam=[(desc1 >> (3 * s)) & 7 for s in range(8)],
                   num_sc=desc2 & 0x7FF, num_sym=(desc2 >> 16) & 0xFFF)

    def rec_llrs(self):
        return record.record_llr_count(self.qam, self.num_streams)


def descriptor_error(desc, build, outstanding_ids=()):
    """True when a push of desc is dropped with DESC_ERR, chain rules aside.

    For a repass, desc.mode and desc.pair must be the chain's, and the other fields it takes from
    the chain are not checked. outstanding_ids may include the names of open chains.
    """
    if desc.prior and desc.llr_scale == 0:
        return True
    if desc.repass:
        return desc.num_sym == 0 or desc.pkt_id in outstanding_ids
    if desc.num_streams == 0 or desc.num_streams > build.num_streams:
        return True
    if desc.num_rx < desc.num_streams or desc.num_rx > build.num_rx:
        return True
    if any(constellation.axis_bits(desc.qam[s]) == 0 for s in range(desc.num_streams)):
        return True
    if desc.num_sc == 0 or desc.num_sc > build.max_sc or desc.num_sym == 0:
        return True
    if desc.pair and (desc.mode != MODE_DRSD or desc.num_streams < 2):
        return True
    if desc.mode == MODE_DRSD:
        if desc.num_streams > 4:
            return True
        if any(constellation.axis_bits(desc.qam[s]) > 3 for s in range(desc.num_streams)):
            return True
    return desc.pkt_id in outstanding_ids


@dataclass
class Completion:
    pkt_id: int
    outcome: int = OUTCOME_OK
    records: int = 0
    erasures: int = 0
    ill_count: int = 0

    def words(self):
        """CMPL0, CMPL1 and CMPL2 while this entry is at the head."""
        cmpl0 = (self.pkt_id & 0xFF) | (self.outcome & 3) << 8 | (self.ill_count & 0x7FF) << 16 | 1 << 31
        return cmpl0, self.records & 0x7FFFFF, self.erasures & 0x7FFFFF


def noise_beat(noise_port):
    """tdata of the noise beat, antenna k in bits 32k + 31 : 32k."""
    word = 0
    for antenna, value in enumerate(noise_port):
        word |= (int(value) & ((1 << NOISE_W) - 1)) << (NOISE_W * antenna)
    return word


def iq_beat(values):
    """tdata of a beat of {Q, I} lanes, values int64 (lanes, 2)."""
    word = 0
    for lane, (real, imag) in enumerate(values):
        word |= pack_complex(int(real), int(imag), IQ_W) << (CPLX_W * lane)
    return word


def channel_beats(noise_port, h_port, num_rx):
    """(tdata, tlast) of a packet's channel stream: noise beat, then rows subcarrier by subcarrier.

    h_port: int64 (sc, rx, streams, 2). Only antennas below num_rx are sent.
    """
    beats = [(noise_beat(noise_port), 0)]
    num_sc = h_port.shape[0]
    for sc in range(num_sc):
        for antenna in range(num_rx):
            last = int(sc == num_sc - 1 and antenna == num_rx - 1)
            beats.append((iq_beat(h_port[sc, antenna]), last))
    return beats


def vector_beats(y_port):
    """(tdata, tlast) of a packet's vector stream, y_port int64 (sym, sc, rx, 2)."""
    num_sym, num_sc = y_port.shape[:2]
    return [(iq_beat(y_port[sym, sc]), int(sym == num_sym - 1 and sc == num_sc - 1))
            for sym in range(num_sym) for sc in range(num_sc)]


def unpack_iq_beat(word, lanes):
    """int64 (lanes, 2) of a beat's {Q, I} lanes."""
    return [unpack_complex((int(word) >> (CPLX_W * lane)) & ((1 << CPLX_W) - 1), IQ_W)
            for lane in range(lanes)]


def unpack_noise_beat(word, lanes):
    return [(int(word) >> (NOISE_W * lane)) & ((1 << NOISE_W) - 1) for lane in range(lanes)]

