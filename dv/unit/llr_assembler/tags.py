"""Bit patterns of vec_tag_t, desc_t and the LLR halves used by the detection-side tests."""

import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import record  # noqa: E402
from gmd_model.constellation import axis_bits  # noqa: E402
from gmd_model.formats import LLR_W, pack_lanes  # noqa: E402

MAX_STREAMS = 8
MAX_SYM_BITS = 10

# vec_tag_t fields, low bits first
TAG_FIELDS = (("rec_llrs", 7), ("llr_scale", 8), ("qam", 24), ("num_streams", 4), ("pair", 1),
              ("counter_hyp", 1), ("erasure", 1), ("last", 1), ("first", 1), ("sc", 10), ("sym", 12),
              ("pkt_id", 8))

# desc_t fields, low bits first
DESC_FIELDS = (("llr_scale", 8), ("num_sym", 12), ("num_sc", 11), ("qam", 24), ("num_rx", 4),
               ("num_streams", 4), ("source_id", 8), ("repass", 1), ("prior", 1), ("keep", 1),
               ("pair", 1), ("counter_hyp", 1), ("mode", 1), ("pkt_id", 8))


def pack_fields(layout, values):
    word = 0
    low = 0
    for name, width in layout:
        value = values.get(name, [] if name == "qam" else 0)
        if name == "qam":
            value = sum((code & 7) << (3 * s) for s, code in enumerate(value))
        word |= (int(value) & ((1 << width) - 1)) << low
        low += width
    return word


def pad_qam(qam):
    return list(qam) + [0] * (MAX_STREAMS - len(qam))


def tag_word(**values):
    return pack_fields(TAG_FIELDS, values)


def random_llrs(rng, qam, num_streams):
    """Per-stream LLR lanes, MAX_SYM_BITS each, with junk in the lanes a stream does not use."""
    lanes = []
    for s in range(MAX_STREAMS):
        used = axis_bits(qam[s]) * 2 if s < num_streams else 0
        lanes.append([rng.randint(-127, 127) if j < used else rng.randint(-128, 127)
                      for j in range(MAX_SYM_BITS)])
    return lanes


def record_llrs(lanes, qam, num_streams):
    """The record's LLR list in stream order, independent of the RTL's offsets."""
    out = []
    for s in range(num_streams):
        out += lanes[s][:2 * axis_bits(qam[s])]
    return out


def half_word(lanes, half, streams_per_half):
    """Flat llr field of one half: stream i of the half at lanes [10 i, 10 i + 10)."""
    flat = []
    for i in range(streams_per_half):
        flat += lanes[half * streams_per_half + i]
    return pack_lanes(flat, LLR_W)


def expected_beats(lanes, qam, num_streams, pkt_id, sym, sc, ill=0, erasure=0, first=0, last=0):
    llrs = [0] * record.record_llr_count(qam, num_streams) if erasure else \
        record_llrs(lanes, qam, num_streams)
    return record.pack_record(llrs, pkt_id=pkt_id, sym=sym, sc=sc, ill=ill, erasure=erasure,
                              first=first, last=last)


def random_qam(rng, num_streams, build_streams):
    """Per-stream codes, often mixing QPSK and 1024-QAM in one record."""
    if rng.random() < 0.4:
        qam = [rng.choice((1, 5)) for _ in range(build_streams)]
    else:
        qam = [rng.randint(1, 5) for _ in range(build_streams)]
    return pad_qam(qam)
