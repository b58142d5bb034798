from dataclasses import dataclass, field

import numpy as np

from . import demapper, drsd, drsd_pair, gram, ingest, inverter, record, soft_sym, state
from .descriptor import Completion
from .formats import ILL_SHIFT_RESET, MODE_DRSD, OUTCOME_ABORTED
from .linear_det import detect as detect_vectors
from .linear_det import state_arrays

REG_FLOOR_RESET = 0x400  # 2^-20, U2.30


@dataclass
class Preprocessed:
    """Stored state of a packet: two words per subcarrier and the ill-conditioned flags."""

    words: list  # [(word0, word1)] per subcarrier, Python ints
    ill: np.ndarray  # (sc,)
    ingest: dict = field(repr=False, default_factory=dict)
    gram: np.ndarray = field(repr=False, default=None)
    inverter: dict = field(repr=False, default_factory=dict)
    post: dict = field(repr=False, default_factory=dict)
    chol: list = field(repr=False, default_factory=list)  # perm_chol() per subcarrier, DRSD only


def pad_to_build(desc, noise_port, h_port, build):
    noise = np.zeros(build.num_rx, dtype=np.int64)
    noise[:desc.num_rx] = np.asarray(noise_port)[:desc.num_rx]
    h = np.zeros((desc.num_sc, build.num_rx, build.num_streams, 2), dtype=np.int64)
    h_port = np.asarray(h_port, dtype=np.int64)
    h[:, :desc.num_rx, :desc.num_streams] = h_port[:desc.num_sc, :desc.num_rx, :desc.num_streams]
    return noise, h


def preprocess(desc, noise_port, h_port, build, floor=REG_FLOOR_RESET, ill_shift=ILL_SHIFT_RESET):
    """State words of every subcarrier of a packet.

    noise_port: (num_rx,) U0.32, h_port: int64 (num_sc, num_rx, num_streams, 2) Q1.15.
    """
    noise, h = pad_to_build(desc, noise_port, h_port, build)
    rows = ingest.ingest(noise, h, desc.num_rx, desc.num_streams, floor)
    p = gram.gram(rows["h_norm"], rows["lambda"], desc.num_streams)
    if desc.mode == MODE_DRSD:
        return drsd_state(desc, rows, p, build, ill_shift)
    words, ill, inv, post = inverter.state_words(p, rows["h_fold"], rows["e"], rows["lambda"],
                                                 rows["noise_var"], desc.num_streams, ill_shift,
                                                 build.num_rx, build.num_streams)
    return Preprocessed(words=words, ill=ill, ingest=rows, gram=p, inverter=inv, post=post)


def drsd_state(desc, rows, p, build, ill_shift):
    """DRSD state words: the inverter's A block gives the order and its flag, the rest is perm_chol."""
    block = drsd.LAYERS
    inv = inverter.invert(p[:, :block, :block], rows["h_fold"][:, :, :block], rows["e"], rows["lambda"],
                          desc.num_streams, build.num_rx, block)
    post = inverter.subcarrier_flags(inv, p[:, :block, :block], rows["lambda"], desc.num_streams, ill_shift)
    words = []
    ill = np.zeros(p.shape[0], dtype=np.int64)
    factors = []
    for sc in range(p.shape[0]):
        chol = drsd.perm_chol(p[sc, :block, :block], rows["lambda"][sc], desc.num_streams,
                              post["order"][sc], ill_shift, pair=bool(getattr(desc, "pair", 0)))
        ill[sc] = chol["ill"] | int(inv["ill"][sc])
        hw_mant, hw_exp = drsd.hw_rows(rows["h_fold"][sc], build.num_rx, desc.num_streams)
        words.append(drsd.pack_state(hw_mant, hw_exp, chol["rot"], int(rows["e"][sc]), chol["lambda_d"],
                                     chol["lambda_inv"], int(ill[sc]), build.num_rx))
        factors.append(chol)
    return Preprocessed(words=words, ill=ill, ingest=rows, gram=p, inverter=inv, post=post, chol=factors)


def unpack_states(words, build):
    """Arrays of every subcarrier's MMSE fields for vectorized detection, each with a leading sc axis."""
    entries = [state_arrays(state.unpack_words(pair, build.num_rx, build.num_streams), build.num_streams)
               for pair in words]
    return {name: np.array([entry[name] for entry in entries], dtype=np.int64) for name in entries[0]}


def soft_inputs(desc, priors, num_sym, num_sc, build):
    """x_bar and v (sym, sc, S) of every vector, from the record-order priors or zero priors."""
    if priors is None:
        slots = np.zeros((num_sym, num_sc, build.num_streams, 10), dtype=np.int64)
    else:
        slots = soft_sym.record_slots(priors, desc.qam, desc.num_streams, build.num_streams)
    return soft_sym.soft_symbols(slots, desc.qam, desc.num_streams, desc.llr_scale)


def estimates(words, y_port, build, desc=None, priors=None):
    """Q4.14 unbiased estimates (sym, sc, S, 2), per-vector SINR (sym, sc, S, 2) as (mant, exp) and
    the ill flags (sc,), as the linear detector forms them.

    priors: int64 (sym, sc, bits) prior records in record order, with desc giving the tag's
    constellations, stream count and LLR scale, or None for zero priors.
    """
    fields = unpack_states(words, build)
    y = np.zeros(np.shape(y_port)[:2] + (build.num_rx, 2), dtype=np.int64)
    y[:, :, :np.shape(y_port)[2]] = y_port
    if priors is None:
        xbar = np.zeros(y.shape[:2] + (build.num_streams, 2), dtype=np.int64)
        variance = np.full(y.shape[:2] + (build.num_streams,), soft_sym.VAR_ONE, dtype=np.int64)
    else:
        xbar, variance = soft_inputs(desc, priors, y.shape[0], y.shape[1], build)
    est, mant, exp = detect_vectors(fields, y, xbar, variance)
    return est, np.stack([mant, exp], axis=-1), fields["ill"]


def drsd_llrs(desc, words, y_port, build, priors=None):
    """DRSD LLRs (sym, sc, bits) of every vector and the ill flags of the subcarriers.

    priors: None for a pass without PRIOR, or int64 (sym, sc, bits) prior records in record
    order, 8-bit with -128 read as -127, which makes the LLRs extrinsic.
    """
    states = [drsd.unpack_state(*pair, build.num_rx) for pair in words]
    y = np.zeros(np.shape(y_port)[:2] + (build.num_rx, 2), dtype=np.int64)
    y[:, :, :np.shape(y_port)[2]] = y_port
    num_sym, num_sc = y.shape[:2]
    flat_priors = None if priors is None else np.asarray(priors, dtype=np.int64).reshape(num_sym * num_sc, -1)
    detector = drsd_pair.detect_pair_batch if getattr(desc, "pair", 0) else drsd.detect_batch
    flat = detector([states[sc] for _ in range(num_sym) for sc in range(num_sc)],
                    y.reshape(num_sym * num_sc, build.num_rx, 2), desc, flat_priors)
    ill = np.array([entry["ill"] for entry in states], dtype=np.int64)
    return flat.reshape(num_sym, num_sc, -1), ill


def pass_priors(desc, priors, taken=None):
    """Prior records (sym, sc, bits) that detection uses, or None for a pass without them.

    Vectors at position taken and later (in stream order) get zero priors, as after an early
    tlast on the prior stream.
    """
    if priors is None:
        return None
    out = np.array(priors, dtype=np.int64).reshape(desc.num_sym * desc.num_sc, desc.rec_llrs())
    if taken is not None:
        out[taken:] = 0
    return out.reshape(desc.num_sym, desc.num_sc, -1)


def detect(desc, words, y_port, build, erase_from=None, priors=None, priors_taken=None):
    """LLR records of a packet's vectors, each a list of beats.

    y_port: int64 (num_sym, num_sc, num_rx, 2). Vectors at position erase_from and later
    (counted in stream order) yield erasure records, so erase_from = 0 models a drain.
    priors: int64 (num_sym, num_sc, bits) prior records of a pass with PRIOR, and priors_taken
    the number of vectors that got theirs before an early prior tlast.
    """
    total = desc.num_sym * desc.num_sc
    erase_from = total if erase_from is None else erase_from
    priors = pass_priors(desc, priors, priors_taken)
    if erase_from > 0 and desc.mode == MODE_DRSD:
        llrs, ill = drsd_llrs(desc, words, y_port, build, priors)
    elif erase_from > 0:
        est, sinr, ill = estimates(words, y_port, build, desc, priors)
        llrs = [demapper.demap_stream(est[..., s, :], sinr[..., s, 0], sinr[..., s, 1],
                                      desc.qam[s], desc.llr_scale) for s in range(desc.num_streams)]
        llrs = np.concatenate(llrs, axis=-1)
    records = []
    count = desc.rec_llrs()
    for index in range(total):
        sym, sc = divmod(index, desc.num_sc)
        flags = {"first": int(index == 0), "last": int(index == total - 1)}
        if index < erase_from:
            beats = record.pack_record(llrs[sym, sc], desc.pkt_id, sym, sc, ill=int(ill[sc]), **flags)
        else:
            beats = record.pack_record([0] * count, desc.pkt_id, sym, sc, erasure=1, **flags)
        records.append(beats)
    return records


def completion(desc, records, ill_count, aborted):
    erasures = sum(record.unpack_tuser(beats[0].tuser)["erasure"] for beats in records)
    return Completion(pkt_id=desc.pkt_id, outcome=OUTCOME_ABORTED if aborted else 0,
                      records=len(records), erasures=erasures, ill_count=ill_count)


def run_packet(desc, noise_port, h_port, y_port, build, floor=REG_FLOOR_RESET,
               ill_shift=ILL_SHIFT_RESET, erase_from=None, priors=None, priors_taken=None):
    """Stored state, records and completion entry of one packet.

    erase_from is the number of vectors detected normally before an ABORT.DET hit (None
    without an abort, 0 for a drain). The completion's ill_count is exact unless the packet
    is a drain, for which it is None because it depends on when the abort came. priors and
    priors_taken are those of detect().
    """
    pre = preprocess(desc, noise_port, h_port, build, floor, ill_shift)
    records = detect(desc, pre.words, y_port, build, erase_from, priors, priors_taken)
    aborted = erase_from is not None
    ill_count = int(pre.ill.sum()) if erase_from != 0 else None
    return pre, records, completion(desc, records, ill_count, aborted)
