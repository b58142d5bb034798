from dataclasses import dataclass

from . import constellation
from .formats import LLR_LANES, LLR_MAX, LLR_W, PKT_ID_W, SC_W, SYM_W, pack_lanes, unpack_lanes

# TUSER LAYOUT, low bits first
TUSER_FIELDS = (("pkt_id", PKT_ID_W), ("sym", SYM_W), ("sc", SC_W), ("ill", 1), ("erasure", 1),
                ("first", 1), ("last", 1))
TUSER_W = sum(width for _, width in TUSER_FIELDS)


def record_llr_count(qam, num_streams):
    """LLRs in a record: 2c for every used stream."""
    return sum(constellation.symbol_bits(qam[s]) for s in range(num_streams))


def record_beats(count):
    return 1 if count <= LLR_LANES else 2


def pack_tuser(**fields):
    word = 0
    low = 0
    for name, width in TUSER_FIELDS:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << low
        low += width
    return word


def unpack_tuser(word):
    fields = {}
    low = 0
    for name, width in TUSER_FIELDS:
        fields[name] = (int(word) >> low) & ((1 << width) - 1)
        low += width
    return fields


@dataclass(frozen=True)
class Beat:
    tdata: int
    tkeep: int
    tuser: int
    tlast: int


def pack_record(llrs, pkt_id, sym, sc, ill=0, erasure=0, first=0, last=0):
    """Beats of one LLR record, LLR n in lane n mod 40 of beat n // 40.

    Every beat of the record carries the same tuser. Lanes above the record's length are
    zero with tkeep low.
    """
    llrs = [int(v) for v in llrs]
    assert all(-LLR_MAX <= v <= LLR_MAX for v in llrs), "LLR outside the saturation range"
    tuser = pack_tuser(pkt_id=pkt_id, sym=sym, sc=sc, ill=ill, erasure=erasure, first=first,
                       last=last)
    beats = []
    count = record_beats(len(llrs))
    for index in range(count):
        lanes = llrs[index * LLR_LANES:(index + 1) * LLR_LANES]
        beats.append(Beat(tdata=pack_lanes(lanes, LLR_W), tkeep=(1 << len(lanes)) - 1, tuser=tuser,
                          tlast=int(index == count - 1)))
    return beats


def unpack_record(beats):
    """LLRs and tuser fields of a record's beats, using tkeep for the length."""
    llrs = []
    for beat in beats:
        lanes = bin(int(beat.tkeep)).count("1")
        llrs += unpack_lanes(beat.tdata, LLR_W, lanes)
    return llrs, unpack_tuser(beats[0].tuser)
