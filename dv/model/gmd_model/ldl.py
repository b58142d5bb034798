import numpy as np

from .recip import bitlen, recip, rnd

LATENCY = 55
DIM = 4

# WORD LENGTHS
MW = 24
S_W = 32
LAM_W = 31
RW = 26
GW = 25
DW = 25
VW = 40
VF = 22
ZW = 36
ZH = 10
ZT = ZW - 2 - ZH
RSP_FRAC = 22
EXP_MIN = -128
EXP_MAX = 127


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def mag(value):
    return value if value >= 0 else -value - 1


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def factor(a, lam, pad):
    """Fraction-free LDL^H factorization of one request.

    a: dict (i, k) -> (re, im) for i <= k, Python ints. Returns pivots p, kept rows w, the
    scales Gamma as (g, gamma) and the clamp flag of the unpadded pivots.
    """
    s = {key: (value[0], 0) if key[0] == key[1] else value for key, value in a.items()}
    lam_j = lam
    g, gamma = 1 << (GW - 1), -(GW - 1)
    pivots, rows, scales = [], [], []
    clamped = 0
    for j in range(DIM):
        raw = s[(j, j)][0]
        pivot = max(raw, 1) if pad[j] else max(raw, lam_j, 1)
        if not pad[j] and pivot != raw:
            clamped = 1
        pivots.append(pivot)
        rows.append({k: s[(j, k)] for k in range(j + 1, DIM)})
        scales.append((g, gamma))
        if j == DIM - 1:
            break

        # elimination
        reduced = {}
        for i in range(j + 1, DIM):
            for k in range(i, DIM):
                cross = cmul(conj(s[(j, i)]), s[(j, k)])
                reduced[(i, k)] = (pivot * s[(i, k)][0] - cross[0], pivot * s[(i, k)][1] - cross[1])
        # lambda shares the step's exponent so that it stays in range for the clamp
        merged = pivot * lam_j
        for value in reduced.values():
            merged |= mag(value[0]) | mag(value[1])
        sigma = bitlen(merged) - (S_W - 2) if merged else 0
        s = {key: (rnd(value[0], sigma), rnd(value[1], sigma)) for key, value in reduced.items()}
        lam_j = rnd(pivot * lam_j, sigma)
        assert lam_j < 1 << LAM_W

        # scale
        product = g * pivot
        length = bitlen(product)
        g, gamma = product >> (length - GW) if length >= GW else product << (GW - length), \
            gamma + length - GW - sigma
    return pivots, rows, scales, clamped


def invert_one(a, exp, lam, pad):
    """LDL^H core on one request, Python ints.

    a: dict (i, k) -> (re, im) mantissas for i <= k, exp: request exponent, lam: lambda_mant,
    pad: 4 flags. Returns (dict (i, k) -> (re, im) response mantissas, response exponent,
    clamp flag).
    """
    pivots, rows, scales, clamped = factor(a, lam, pad)

    # pivot reciprocals and U
    delta, eps, u = [], [], {}
    for j in range(DIM):
        beta = bitlen(pivots[j])
        y = recip(pivots[j] << (31 - beta), 31, RW)
        q = scales[j][0] * y
        length = bitlen(q)
        delta.append(q >> (length - DW) if length >= DW else q << (DW - length))
        eps.append(scales[j][1] - beta - (RW - 1) + length - DW)
        for k, value in rows[j].items():
            shift = beta + RW - 1 - VF
            u[(j, k)] = (sat(rnd(value[0] * y, shift), VW), sat(rnd(value[1] * y, shift), VW))

    # V = U^-1
    v = {(j, j): (1 << VF, 0) for j in range(DIM)}
    for j, k in ((0, 1), (1, 2), (2, 3)):
        v[(j, k)] = (sat(-u[(j, k)][0], VW), sat(-u[(j, k)][1], VW))
    for j, k in ((0, 2), (1, 3), (0, 3)):
        total = [-u[(j, k)][0] << VF, -u[(j, k)][1] << VF]
        for m in range(j + 1, k):
            product = cmul(v[(j, m)], u[(m, k)])
            total[0] -= product[0]
            total[1] -= product[1]
        v[(j, k)] = (sat(rnd(total[0], VF), VW), sat(rnd(total[1], VF), VW))

    # V D^-1 V^H
    eps_max = max(eps)
    zeta = eps_max + DW - ZT
    scaled = {}
    for j in range(DIM):
        for m in range(j, DIM):
            shift = VF + DW - ZT + eps_max - eps[m]
            scaled[(j, m)] = (sat(rnd(v[(j, m)][0] * delta[m], shift), ZW),
                              sat(rnd(v[(j, m)][1] * delta[m], shift), ZW))
    z = {}
    for j in range(DIM):
        for k in range(j, DIM):
            total = [0, 0]
            for m in range(k, DIM):
                product = cmul(scaled[(j, m)], conj(v[(k, m)]))
                total[0] += product[0]
                total[1] += product[1]
            z[(j, k)] = (sat(rnd(total[0], VF), ZW), 0 if j == k else sat(rnd(total[1], VF), ZW))

    # response normalization
    merged = 0
    for value in z.values():
        merged |= mag(value[0]) | mag(value[1])
    assert merged > 0, "z_kk of the largest pivot reciprocal is never below 2^(ZT - 1)"
    length = bitlen(merged)
    shift = length - RSP_FRAC
    weight = zeta + RSP_FRAC - exp
    out = {key: (rnd(value[0], shift), rnd(value[1], shift)) for key, value in z.items()}
    return out, max(EXP_MIN, min(EXP_MAX, weight + length)), clamped


def ldl_core(mant, exp, lam, pad):
    """LDL^H core on a batch of requests.

    mant: int64 (n, 4, 4, 2) with the request in its upper triangle, exp, lam: int64 (n,),
    pad: bool (n, 4). Returns ((inv int64 (n, 4, 4, 2) upper triangle with zeros below,
    rsp_exp int64 (n,)), clamped int64 (n,)).
    """
    mant = np.asarray(mant, dtype=np.int64)
    count = mant.shape[0]
    inv = np.zeros((count, DIM, DIM, 2), dtype=np.int64)
    rsp_exp = np.zeros(count, dtype=np.int64)
    clamped = np.zeros(count, dtype=np.int64)
    for index in range(count):
        request = {(i, k): (int(mant[index, i, k, 0]), int(mant[index, i, k, 1]))
                   for i in range(DIM) for k in range(i, DIM)}
        out, rsp_exp[index], clamped[index] = invert_one(request, int(exp[index]), int(lam[index]),
                                                         [bool(flag) for flag in pad[index]])
        for (i, k), value in out.items():
            inv[index, i, k] = value
    return (inv, rsp_exp), clamped
