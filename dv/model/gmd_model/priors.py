import numpy as np

from . import channels
from .formats import LLR_LANES, LLR_MAX, LLR_W, MAX_STREAMS, pack_lanes, unpack_lanes

PRIOR_MIN = -128  # read as -LLR_MAX
LARGE_LOW = 64  # smallest magnitude of a large prior
MAX_SYM_BITS = 10  # slots per stream of prior_rec_t


def generator(seed):
    """numpy generator of an integer seed or of a readable name."""
    return channels.generator(seed) if isinstance(seed, str) else np.random.default_rng(seed)


# GENERATORS
def transmitted_bits(link):
    """Bits (sym, sc, bits) of a link in record order."""
    return np.concatenate(link.bits, axis=-1).astype(np.int64)


def random_priors(seed, shape):
    """Uniform 8-bit priors, -128 included."""
    return generator(seed).integers(PRIOR_MIN, LLR_MAX + 1, size=shape, dtype=np.int64)


def agreeing_priors(bits, seed, low=LARGE_LOW):
    """Priors of magnitude low to 127 with the sign of the transmitted bits (positive for 0)."""
    bits = np.asarray(bits, dtype=np.int64)
    magnitude = generator(seed).integers(low, LLR_MAX + 1, size=bits.shape, dtype=np.int64)
    return np.where(bits == 0, magnitude, -magnitude)


def disagreeing_priors(bits, seed, low=LARGE_LOW):
    """Priors of magnitude low to 127 against the transmitted bits."""
    return -agreeing_priors(bits, seed, low)


def saturated_priors(seed, shape, bits=None, agree=True):
    """Priors at +-127, with random signs or those of bits (agreeing or not).

    Half of the -127 values are sent as -128, which the block reads as -127.
    """
    rng = generator(seed)
    if bits is None:
        sign = rng.integers(0, 2, size=shape, dtype=np.int64) * 2 - 1
    else:
        sign = np.where(np.asarray(bits) == 0, 1, -1) * (1 if agree else -1)
        shape = np.shape(bits)
    values = sign * LLR_MAX
    lowest = rng.integers(0, 2, size=shape, dtype=np.int64) == 1
    return np.where((values < 0) & lowest, PRIOR_MIN, values).astype(np.int64)


def link_priors(link, kind, seed):
    """Prior records (sym, sc, bits) of a link: zero, random, agreeing, disagreeing, strong or saturated."""
    bits = transmitted_bits(link)
    if kind == "zero":
        return np.zeros_like(bits)
    if kind == "random":
        return random_priors(seed, bits.shape)
    if kind == "agreeing":
        return agreeing_priors(bits, seed)
    if kind == "disagreeing":
        return disagreeing_priors(bits, seed)
    if kind == "strong":
        # large magnitudes with signs independent of the sent bits
        return agreeing_priors(random_priors(seed, bits.shape) & 1, f"{seed} magnitude")
    if kind == "saturated":
        return saturated_priors(seed, bits.shape)
    raise ValueError(f"unknown prior kind {kind}")


def quantize_extrinsic(llrs, llr_scale):
    """Float extrinsic LLRs (natural log) at a pass's LLR scale: round(L ls / 16) clamped to +-127."""
    return np.clip(np.floor(np.asarray(llrs) * llr_scale / 16.0 + 0.5), -LLR_MAX, LLR_MAX).astype(np.int64)


def natural(priors, llr_scale):
    """Priors in natural units, L_A / (ls / 16), -128 read as -127."""
    return np.maximum(np.asarray(priors, dtype=np.int64), -LLR_MAX) * 16.0 / llr_scale


# LAYOUTS
def prior_stream(priors):
    """(tdata, tkeep, tlast) of a pass's prior stream, priors (vectors, bits) in record order.

    -128 is sent as it is, and tlast marks the last beat of the last record.
    """
    priors = np.asarray(priors, dtype=np.int64)
    priors = priors.reshape(-1, priors.shape[-1])
    count = priors.shape[1]
    beats = []
    for values in priors:
        for first in range(0, count, LLR_LANES):
            lanes = values[first:first + LLR_LANES]
            beats.append([pack_lanes(lanes, LLR_W), (1 << len(lanes)) - 1, 0])
    beats[-1][2] = 1
    return [tuple(beat) for beat in beats]


def record_of_beats(words, count):
    """Prior record (count,) from the tdata of its beats, 8-bit signed, -128 kept."""
    values = []
    for word in words:
        values += unpack_lanes(word, LLR_W, min(LLR_LANES, count - len(values)))
    return values


def stream_slots(priors, qam, num_streams):
    """[s][j] layout (MAX_STREAMS, MAX_SYM_BITS) of a record-layout prior record, zero elsewhere."""
    slots = np.zeros((MAX_STREAMS, MAX_SYM_BITS), dtype=np.int64)
    first = 0
    for stream in range(num_streams):
        size = 2 * int(qam[stream])
        slots[stream, :size] = priors[first:first + size]
        first += size
    assert len(priors) == first, f"{len(priors)} priors for a record of {first} LLRs"
    return slots


def prior_rec_word(priors, qam, num_streams):
    """prior_rec_t of a vector as one integer, slot [s][j] at bits 8 (10 s + j) + 7 : 8 (10 s + j)."""
    slots = stream_slots(priors, qam, num_streams)
    return pack_lanes(slots.ravel(), LLR_W)
