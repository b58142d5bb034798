import math

import numpy as np

from . import constellation
from .formats import LLR_MAX, MAX_SYM_BITS, VAR_FRAC, shift_round
from .drsd import scale_reciprocal_table

LATENCY = 16
TABLE_SIZE = 512
INDEX_FRAC = 5  # q / 32 is |L| / 2 in natural units
ONE = 1 << 15  # table entries and the product form
R_LS_SHIFT = 14
VAR_ONE = 1 << VAR_FRAC
R_LS_TABLE = scale_reciprocal_table()

# CONSTELLATION CONSTANTS
K1 = {1: 741455, 2: 331589, 3: 161799, 4: 80422, 5: 40152}
K2 = {1: 8388608, 2: 1677722, 3: 399458, 4: 98690, 5: 24600}


def table_round(value):
    return int(math.floor(ONE * value + 0.5))


TANH = np.array([table_round(math.tanh(q / 32.0)) for q in range(TABLE_SIZE)], dtype=np.int64)
SECH2 = np.array([table_round(1.0 / math.cosh(q / 32.0) ** 2) for q in range(TABLE_SIZE)], dtype=np.int64)
TANH2 = np.array([table_round(math.tanh(q / 32.0) ** 2) for q in range(TABLE_SIZE)], dtype=np.int64)


def k1_exact(code):
    return round(2**20 * constellation.k_mod(code))


def k2_exact(code):
    levels = 1 << code
    return round(2**24 * 3 / (2 * (levels * levels - 1)))


def table_index(priors, llr_scale):
    """q = min(511, rnd(|L| R_ls, 14)) of 8-bit priors, -128 read as -127."""
    magnitude = np.abs(np.maximum(np.asarray(priors, dtype=np.int64), -LLR_MAX))
    factor = R_LS_TABLE[int(llr_scale)]
    return np.minimum(TABLE_SIZE - 1, shift_round(magnitude * factor, R_LS_SHIFT))


def bit_terms(priors, llr_scale):
    """t, u and w of every prior, each with 15 fraction bits."""
    priors = np.maximum(np.asarray(priors, dtype=np.int64), -LLR_MAX)
    q = table_index(priors, llr_scale)
    t = np.sign(priors) * TANH[q]
    return t, SECH2[q], TANH2[q]


def axis_moments(t, u, w):
    """Mean and variance of one axis, level units with 15 fraction bits.

    t, u, w: int64 (..., m) of the axis's label bits, index p from the least significant.
    """
    bits = t.shape[-1]
    mean = np.full(t.shape[:-1], ONE, dtype=np.int64)
    square = np.full(t.shape[:-1], ONE, dtype=np.int64)
    variance = np.zeros(t.shape[:-1], dtype=np.int64)
    for p in range(1, bits):
        a = shift_round(t[..., p - 1] * mean, 15)
        variance = shift_round(u[..., p - 1] * square + w[..., p - 1] * variance, 15)
        square = (1 << (2 * p + 15)) + (a << (p + 1)) + square
        mean = (1 << (p + 15)) + a
    top = bits - 1
    axis_mean = -shift_round(t[..., top] * mean, 15)
    axis_variance = shift_round(u[..., top] * square + w[..., top] * variance, 15)
    return axis_mean, axis_variance


def stream_soft(slots, code, llr_scale):
    """x_bar (..., 2) Q2.14 and v (...) U2.14 of one stream from its prior lanes (..., 2c)."""
    slots = np.asarray(slots, dtype=np.int64)
    moments = []
    for axis in range(2):
        # lane c - 1 - p of the axis holds label bit p
        lanes = slots[..., axis * code:(axis + 1) * code][..., ::-1]
        moments.append(axis_moments(*bit_terms(lanes, llr_scale)))
    (mean_i, var_i), (mean_q, var_q) = moments
    xbar = np.stack([shift_round(mean_i * K1[code], 21), shift_round(mean_q * K1[code], 21)], axis=-1)
    variance = shift_round((var_i + var_q) * K2[code], 25)
    return xbar, variance


def soft_symbols(slots, qam, num_streams, llr_scale):
    """Soft means and variances of every stream of a vector, bit for bit.

    slots: int64 (..., S, 10) the prior record in stream slots (lane j of stream s), qam: code
    per build stream (tag.qam), num_streams: tag.num_streams, llr_scale: tag.llr_scale.
    Returns xbar int64 (..., S, 2) Q2.14 and variance int64 (..., S) U2.14.
    """
    slots = np.asarray(slots, dtype=np.int64)
    streams = slots.shape[-2]
    xbar = np.zeros(slots.shape[:-1] + (2,), dtype=np.int64)
    variance = np.full(slots.shape[:-1], VAR_ONE, dtype=np.int64)
    for stream in range(min(streams, num_streams)):
        code = int(qam[stream])
        if code not in K1:
            continue
        xbar[..., stream, :], variance[..., stream] = stream_soft(slots[..., stream, :2 * code], code, llr_scale)
    return xbar, variance


def record_slots(priors, qam, num_streams, build_streams):
    """Prior records (..., bits) in record order as stream slots (..., S, 10), zero elsewhere."""
    priors = np.asarray(priors, dtype=np.int64)
    slots = np.zeros(priors.shape[:-1] + (build_streams, MAX_SYM_BITS), dtype=np.int64)
    first = 0
    for stream in range(num_streams):
        size = 2 * int(qam[stream])
        slots[..., stream, :size] = priors[..., first:first + size]
        first += size
    assert priors.shape[-1] == first, f"{priors.shape[-1]} priors for a record of {first} LLRs"
    return slots


# FLOAT64 REFERENCE
def exact_soft(priors, code, llr_scale):
    """Mean and variance of a stream over all levels from its priors in natural units, float64.

    priors: (..., 2c) in record order, 8-bit with -128 read as -127. Each bit b has P(b = 0) =
    1 / (1 + exp(-L)) with L = L_A x 16 / ls, and the bits are independent.
    """
    natural = np.maximum(np.asarray(priors, dtype=np.float64), -LLR_MAX) * 16.0 / llr_scale
    levels = constellation.levels(code) * constellation.k_mod(code)
    labels = constellation.level_bits(code)  # (M, c), MSB first
    moments = []
    for axis in range(2):
        bits = natural[..., axis * code:(axis + 1) * code]
        p_zero = 0.5 * (1.0 + np.tanh(bits / 2.0))
        prob = np.prod(np.where(labels == 0, p_zero[..., None, :], 1.0 - p_zero[..., None, :]), axis=-1)
        mean = (prob * levels).sum(axis=-1)
        moments.append((mean, (prob * levels**2).sum(axis=-1) - mean**2))
    (mean_i, var_i), (mean_q, var_q) = moments
    return mean_i + 1j * mean_q, var_i + var_q
