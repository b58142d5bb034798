import numpy as np

from . import soft_sym
from . import state as state_layout
from .blockfloat import bitlen
from .formats import EST_W, FEXP_W, FMANT_W, saturate, shift_floor, shift_round, ufloat_pack, ufloat_unpack
from .recip import recip_array

S_W = 24  # biased estimate, Q5.19
LATENCY = 40
TERM_W = 18  # mantissas of the two terms of V''
RECIP_IN_W = 30
RECIP_OUT_W = 20
EXP_MIN = -(1 << (FEXP_W - 1))
EXP_MAX = (1 << (FEXP_W - 1)) - 1
MANT_MAX = (1 << FMANT_W) - 1


def biased(g, g_exp, y):
    """s = sat_24(round(A x 2^(g_exp - 7))) with A = sum of m_j y_j, Q5.19 (..., 2)."""
    g = np.asarray(g, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    real = (g[..., 0] * y[..., 0] - g[..., 1] * y[..., 1]).sum(axis=-1)
    imag = (g[..., 0] * y[..., 1] + g[..., 1] * y[..., 0]).sum(axis=-1)
    acc = np.stack([real, imag], axis=-1)
    return saturate(shift_round(acc, 7 - np.asarray(g_exp, dtype=np.int64)[..., None]), S_W)


def cancel(s, coupling, c_sh, xbar):
    """z = sat_24(s + rnd(C, 5 + c_sh)) with C = sum over j != k of c_kj x_bar_j.

    s: (..., S, 2), coupling: (..., S, S, 2) with a zero diagonal, c_sh: (...), xbar: (..., S, 2).
    """
    coupling = np.asarray(coupling, dtype=np.int64)
    xbar = np.asarray(xbar, dtype=np.int64)[..., None, :, :]
    real = (coupling[..., 0] * xbar[..., 0] - coupling[..., 1] * xbar[..., 1]).sum(axis=-1)
    imag = (coupling[..., 0] * xbar[..., 1] + coupling[..., 1] * xbar[..., 0]).sum(axis=-1)
    total = np.stack([real, imag], axis=-1)
    shift = 5 + np.asarray(c_sh, dtype=np.int64)[..., None, None]
    return saturate(np.asarray(s, dtype=np.int64) + shift_round(total, shift), S_W)


def unbias(z, bias_mant, bias_exp):
    """x = sat_18(round(z b_m x 2^(b_e - 20))), Q4.14."""
    bias_mant = np.asarray(bias_mant, dtype=np.int64)[..., None]
    bias_exp = np.asarray(bias_exp, dtype=np.int64)[..., None]
    return saturate(shift_round(np.asarray(z, dtype=np.int64) * bias_mant, 20 - bias_exp), EST_W)


def linear_det(g, g_exp, bias_mant, bias_exp, y, coupling=None, c_sh=0, xbar=None):
    """Unbiased estimates of streams, bit for bit.

    g: int64 (..., S, rx, 2) 12-bit mantissas of the G rows, g_exp: int64 (..., S), bias_mant,
    bias_exp: int64 (..., S) the ``bias`` ufloat_t, y: int64 (..., S or 1, rx, 2) Q1.15.
    coupling (..., S, S, 2), c_sh (...) and xbar (..., S, 2) give the cancellation, none without it.
    Returns (x, z): int64 (..., S, 2) Q4.14 unbiased and Q5.19 biased estimates.
    """
    z = biased(g, g_exp, y)
    if coupling is not None:
        z = cancel(z, coupling, c_sh, xbar)
    return unbias(z, bias_mant, bias_exp), z


def interference(coupling, variance):
    """T = sum over j != k of |c_kj|^2 v_j, exact (..., S)."""
    coupling = np.asarray(coupling, dtype=np.int64)
    power = coupling[..., 0] ** 2 + coupling[..., 1] ** 2
    return (power * np.asarray(variance, dtype=np.int64)[..., None, :]).sum(axis=-1)


def residual_variance(noise_mant, noise_exp, bias_exp, coupling, c_sh, variance):
    """V'' = V_k x 4^(b_e + 1) as (V_m, E_V), about V_m x 2^(E_V - 15), and whether any term is present."""
    noise_mant = np.asarray(noise_mant, dtype=np.int64)
    noise_exp = np.asarray(noise_exp, dtype=np.int64)
    bias_exp = np.asarray(bias_exp, dtype=np.int64)

    # interference term
    t = interference(coupling, variance)
    has_t = t > 0
    p_t = bitlen(t)
    mant_t = shift_floor(t, p_t - TERM_W)
    exp_t = p_t + 2 * bias_exp - 2 * np.asarray(c_sh, dtype=np.int64)[..., None] - 33

    # noise term
    has_n = noise_mant > 0
    mant_n = 4 * noise_mant

    # alignment and sum
    exp = np.where(has_t & has_n, np.maximum(exp_t, noise_exp), np.where(has_t, exp_t, noise_exp))
    u = (np.where(has_t, mant_t >> np.clip(exp - exp_t, 0, TERM_W), 0)
         + np.where(has_n, mant_n >> np.clip(exp - noise_exp, 0, TERM_W), 0))

    # normalization
    wide = u >= 1 << TERM_W
    v_m = np.where(wide, u >> 3, u >> 2)
    return v_m, np.where(wide, exp + 1, exp), has_t | has_n


def vector_sinr(g, noise_mant, noise_exp, bias_mant, bias_exp, coupling, c_sh, variance):
    """Per-vector SINR 1 / (beta_k^2 V_k) as ufloat_t (mant, exp), int64 arrays (..., S).

    noise holds N_k x 4^(b_e + 1) as the inverter stores it. g: int64 (..., S, rx, 2) G row
    mantissas, which only tell whether the stream has gain.
    """
    bias_mant = np.asarray(bias_mant, dtype=np.int64)
    bias_exp = np.asarray(bias_exp, dtype=np.int64)
    v_m, v_exp, present = residual_variance(noise_mant, noise_exp, bias_exp, coupling, c_sh, variance)

    # times beta squared
    w = bias_mant * bias_mant * v_m
    q = bitlen(w)
    x = np.where(w > 0, shift_floor(w, q - RECIP_IN_W), 1 << (RECIP_IN_W - 1))

    # reciprocal
    y = recip_array(x, RECIP_IN_W, RECIP_OUT_W)
    mant = y >> 4
    exp = 47 - q - v_exp

    # limits
    high = ~present | (exp > EXP_MAX)
    mant = np.where(high, MANT_MAX, np.where(exp < EXP_MIN, 0, mant))
    exp = np.where(high, EXP_MAX, np.where(exp < EXP_MIN, 0, exp))

    # A zero G row leaves a large bias beside V = 0, which is no gain rather than no noise.
    gain = np.any(np.asarray(g, dtype=np.int64) != 0, axis=(-2, -1))
    zero = (bias_mant == 0) | ~gain
    return np.where(zero, 0, mant), np.where(zero, 0, exp)


def state_arrays(entry, num_streams):
    """Fields of one SubcarrierState as int64 arrays for the functions above."""
    fields = {
        "g": np.array([stream.g for stream in entry.streams], dtype=np.int64),
        "g_exp": np.array([stream.g_exp for stream in entry.streams], dtype=np.int64),
        "bias": np.array([ufloat_unpack(stream.bias) for stream in entry.streams], dtype=np.int64),
        "noise": np.array([ufloat_unpack(stream.noise) for stream in entry.streams], dtype=np.int64),
        "coupling": state_layout.coupling_matrix(entry.coupling, num_streams),
        "c_sh": np.int64(entry.c_sh),
        "ill": entry.ill,
    }
    return fields


def detect(fields, y, xbar, variance):
    """Estimates (..., S, 2) and SINR (mant, exp) (..., S) from state_arrays() fields, broadcast over y."""
    est, _ = linear_det(fields["g"], fields["g_exp"], fields["bias"][..., 0], fields["bias"][..., 1],
                        y[..., None, :, :], fields["coupling"], fields["c_sh"], xbar)
    mant, exp = vector_sinr(fields["g"], fields["noise"][..., 0], fields["noise"][..., 1],
                            fields["bias"][..., 0], fields["bias"][..., 1], fields["coupling"],
                            fields["c_sh"], variance)
    return est, mant, exp


def linear_det_vector(words, y, num_rx, num_streams, prior=None, qam=None, tag_streams=None, llr_scale=16):
    """Estimates of one vector from its two state words and its prior record.

    words: [word0, word1] Python ints, y: int64 (NUM_RX, 2) as received, prior: int64 (S, 10)
    stream slots of the record (det.prior), None for zero priors, qam, tag_streams and
    llr_scale: the tag's constellation codes, stream count (build's by default) and LLR scale.
    Returns est int64 (S, 2) Q4.14, sinr [ufloat_t pattern] per stream, and the ill bit.
    """
    entry = state_layout.unpack_words(words, num_rx, num_streams)
    fields = state_arrays(entry, num_streams)
    if prior is None:
        prior = np.zeros((num_streams, 10), dtype=np.int64)
    elif qam is None:
        raise ValueError("a prior record needs the tag's constellations")
    qam = [0] * num_streams if qam is None else qam
    tag_streams = num_streams if tag_streams is None else tag_streams
    xbar, variance = soft_sym.soft_symbols(prior, qam, tag_streams, llr_scale)
    y = np.asarray(y, dtype=np.int64)[:num_rx]
    est, mant, exp = detect(fields, y, xbar, variance)
    return est, [ufloat_pack(int(m), int(e)) for m, e in zip(mant, exp)], entry.ill
