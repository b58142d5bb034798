import numpy as np

from . import state as state_layout
from .formats import EST_W, saturate, shift_round, ufloat_unpack

S_W = 24  # biased estimate, Q5.19
LATENCY = 9


def linear_det(g, g_exp, bias_mant, bias_exp, y):
    """Unbiased estimates of streams, bit for bit.

    g: int64 (..., rx, 2) Q1.15 mantissas of one G row, g_exp: int64 (...) signed row exponent,
    bias_mant, bias_exp: int64 (...) the ``bias`` ufloat_t, y: int64 (..., rx, 2) Q1.15.
    Returns (x, s): int64 (..., 2) Q4.14 unbiased and (..., 2) Q5.19 biased estimates.
    """
    g = np.asarray(g, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    g_exp = np.asarray(g_exp, dtype=np.int64)[..., None]
    bias_mant = np.asarray(bias_mant, dtype=np.int64)[..., None]
    bias_exp = np.asarray(bias_exp, dtype=np.int64)[..., None]

    # G y, exact
    real = (g[..., 0] * y[..., 0] - g[..., 1] * y[..., 1]).sum(axis=-1)
    imag = (g[..., 0] * y[..., 1] + g[..., 1] * y[..., 0]).sum(axis=-1)
    acc = np.stack([real, imag], axis=-1)

    # row exponent
    s = saturate(shift_round(acc, 11 - g_exp), S_W)

    # bias
    x = saturate(shift_round(s * bias_mant, 20 - bias_exp), EST_W)
    return x, s


def linear_det_vector(words, y, num_rx, num_streams):
    """Estimates of one vector from its two state words.

    words: [word0, word1] Python ints, y: int64 (NUM_RX, 2) as received.
    Returns est int64 (S, 2) Q4.14, sinr [ufloat_t pattern] per stream, and the ill bit.
    """
    entry = state_layout.unpack_words(words, num_rx, num_streams)
    g = np.array([stream.g for stream in entry.streams], dtype=np.int64)
    g_exp = np.array([stream.g_exp for stream in entry.streams], dtype=np.int64)
    bias = np.array([ufloat_unpack(stream.bias) for stream in entry.streams], dtype=np.int64)
    y = np.broadcast_to(np.asarray(y, dtype=np.int64)[:num_rx], (num_streams, num_rx, 2))
    est, _ = linear_det(g, g_exp, bias[:, 0], bias[:, 1], y)
    return est, [stream.sinr for stream in entry.streams], entry.ill
