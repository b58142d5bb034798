import numpy as np

from .formats import FEXP_W, FMANT_W, ufloat_pack
from .recip import bitlen, recip

LATENCY = 24
T_FRAC = 40
KEY_UNUSED = (1 << 33) - 1
UFLOAT_MAX = ((1 << FMANT_W) - 1, (1 << (FEXP_W - 1)) - 1)
EXP_MIN = -(1 << (FEXP_W - 1))
EXP_MAX = (1 << (FEXP_W - 1)) - 1
LEVEL_NONE = -(1 << 20)  # a stream that never counts under rule 1


def limit(mant, exp):
    """ufloat_t (mant, exp) with the exponent range applied."""
    if exp > EXP_MAX:
        return UFLOAT_MAX
    if exp < EXP_MIN:
        return 0, 0
    return mant, exp


def fixed_t(mant, exp, lam):
    """t = lambda [P^-1]_kk with T_FRAC fraction bits, saturated at 1.0, Python ints."""
    if mant <= 0:
        return 0
    shift = exp - 12
    t = (lam * mant) << shift if shift >= 0 else (lam * mant) >> -shift
    return min(t, 1 << T_FRAC)


def enhancement_level(q, mant, exp):
    """bitlen(Q m) + x - 53 of a used stream, Python ints.

    The stream's noise enhancement Q m 2^(x - 52) reaches 2^s exactly when the level is at least s.
    """
    if mant <= 0:
        return LEVEL_NONE
    return bitlen(q * mant) + exp - 53


def bias_sinr(mant, exp, lam):
    """bias and SINR of one used stream as ((mant, exp), (mant, exp)), Python ints."""
    t = fixed_t(mant, exp, lam)
    if t >= 1 << T_FRAC:
        return (0, 0), (0, 0)
    if t == 0:
        return (1 << 15, 0), UFLOAT_MAX
    w = (1 << T_FRAC) - t
    beta_t = bitlen(t)
    beta_w = bitlen(w)
    x_t = (t << (T_FRAC - beta_t)) >> 10
    x_w = (w << (T_FRAC - beta_w)) >> 10
    y_t = recip(x_t, 30, 20)
    y_w = recip(x_w, 30, 20)
    q = x_w * y_t
    length = bitlen(q)
    sinr = limit(q >> (length - 16), length - 50 + beta_w - beta_t)
    bias = limit(y_w >> 4, T_FRAC - beta_w)
    return bias, sinr


def order_key(mant, exp, used):
    if not used:
        return KEY_UNUSED
    if mant <= 0:
        return 0
    length = bitlen(mant)
    return ((exp + length + 128) & 0x1FF) << 23 | (mant << (23 - length))


def post(diag_mant, diag_exp, lam, num_streams, ill_shift, p_diag):
    """Bias, SINR (ufloat_t patterns), V-BLAST order and noise-enhancement flag of a batch of subcarriers.

    diag_mant, diag_exp: int64 (n, S) mantissa and exponent of Re [P^-1]_kk, lam: int64 (n,)
    tag lambda, num_streams, ill_shift: ints, p_diag: int64 (n, S) the integer P_kk with 30
    fraction bits, lambda included. Returns int64 arrays bias (n, S), sinr (n, S), order (n, S),
    t (n, S) and level (n, S) with zeros (LEVEL_NONE for level) for unused streams, and ill (n,),
    set when a used stream has P_kk [P^-1]_kk at or above 2^ill_shift.
    """
    diag_mant = np.asarray(diag_mant, dtype=np.int64)
    count, streams = diag_mant.shape
    bias = np.zeros((count, streams), dtype=np.int64)
    sinr = np.zeros((count, streams), dtype=np.int64)
    order = np.zeros((count, streams), dtype=np.int64)
    t = np.zeros((count, streams), dtype=np.int64)
    level = np.full((count, streams), LEVEL_NONE, dtype=np.int64)
    ill = np.zeros(count, dtype=np.int64)
    p_diag = np.asarray(p_diag, dtype=np.int64)
    for index in range(count):
        keys = []
        for k in range(streams):
            mant, exp = int(diag_mant[index, k]), int(diag_exp[index, k])
            used = k < num_streams
            if used:
                t[index, k] = fixed_t(mant, exp, int(lam[index]))
                level[index, k] = enhancement_level(int(p_diag[index, k]), mant, exp)
                ill[index] |= int(level[index, k] >= ill_shift)
                stream_bias, stream_sinr = bias_sinr(mant, exp, int(lam[index]))
                bias[index, k] = ufloat_pack(*stream_bias)
                sinr[index, k] = ufloat_pack(*stream_sinr)
            keys.append((order_key(mant, exp, used), k))
        order[index] = [k for _, k in sorted(keys)]
    return {"bias": bias, "sinr": sinr, "order": order, "t": t, "level": level, "ill": ill}
