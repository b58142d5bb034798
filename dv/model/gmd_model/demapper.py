import numpy as np

from . import constellation
from .formats import LLR_MAX, MAX_SYM_BITS, leading_zeros, shift_floor, shift_round

LATENCY = 11
GRID_ONE = 1024  # one grid unit in Z

# 1/k_mod in U5.11, and k_mod^2 as (mantissa, exponent)
RECIP_KMOD = {1: 2896, 2: 6476, 3: 13273, 4: 26703, 5: 53484}
KMOD_SQ = {1: (32768, -16), 2: (52429, -19), 3: (49932, -21), 4: (49345, -23), 5: (49200, -25)}


def grid_value(axis, code):
    """Z = round(x R_c / 2^15) of Q4.14 axis values, in units of 2^-10."""
    return shift_round(np.asarray(axis, dtype=np.int64) * RECIP_KMOD[code], 15)


def axis_metrics(z, code):
    """L_p of every label bit p of grid values z, shape (..., c), index p (LSB first)."""
    z = np.asarray(z, dtype=np.int64)
    amp = constellation.levels(code) * GRID_ONE
    labels = constellation.gray_labels(code)
    dist = (z[..., None] - amp) ** 2
    metrics = []
    for bit in range(constellation.axis_bits(code)):
        ones = (labels >> bit) & 1 == 1
        gap = dist[..., ones].min(axis=-1) - dist[..., ~ones].min(axis=-1)
        metrics.append(gap // GRID_ONE)
    return np.stack(metrics, axis=-1)


def llr_scale_factor(sinr_mant, sinr_exp, code, llr_scale):
    """Scale mantissa w and shift count q, int64 arrays; w = 0 when u is zero."""
    k_m, k_e = KMOD_SQ[code]
    t = shift_floor(np.asarray(sinr_mant, dtype=np.int64) * k_m, 16)
    u = t * np.asarray(llr_scale, dtype=np.int64)
    n = leading_zeros(u, 24)
    w = shift_floor(u << np.minimum(n, 23), 8)
    q = 5 + n - np.asarray(sinr_exp, dtype=np.int64) - k_e
    return np.where(u == 0, 0, w), q


def demap_stream(est, sinr_mant, sinr_exp, code, llr_scale):
    """LLRs of one stream, bit for bit.

    est: int64 (..., 2) Q4.14 {real, imag}, sinr_mant/sinr_exp: int64 (...) the ufloat_t SINR,
    code: constellation code 1..5, llr_scale: U4.4 code. Returns int64 (..., 2c) in lane
    order, I-axis bits MSB first, then Q-axis bits.
    """
    est = np.asarray(est, dtype=np.int64)
    bits = constellation.axis_bits(code)
    w, q = llr_scale_factor(sinr_mant, sinr_exp, code, llr_scale)
    lanes = []
    for axis in range(2):
        metrics = axis_metrics(grid_value(est[..., axis], code), code)
        for p in range(bits - 1, -1, -1):
            lanes.append(metrics[..., p])
    v = np.stack(lanes, axis=-1) * np.asarray(w)[..., None]
    return np.clip(shift_round(v, np.asarray(q)[..., None]), -LLR_MAX, LLR_MAX)


def demap_lanes(est, sinr_mant, sinr_exp, qam, num_streams, llr_scale, erasure=0):
    """Ten lanes per stream as on gmd_llr_if, for every stream of a vector.

    est: int64 (S, 2), sinr_mant/sinr_exp: int64 (S,), qam: code per stream.
    Returns int64 (S, MAX_SYM_BITS).
    """
    streams = len(qam)
    out = np.zeros((streams, MAX_SYM_BITS), dtype=np.int64)
    for stream in range(streams):
        code = int(qam[stream])
        if erasure or stream >= num_streams or code not in constellation.QAM_CODES:
            continue
        out[stream, :2 * code] = demap_stream(est[stream], sinr_mant[stream], sinr_exp[stream],
                                              code, llr_scale)
    return out
