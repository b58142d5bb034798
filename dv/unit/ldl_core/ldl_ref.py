"""Bit-true implementation of the LDL^H core, reciprocal and post-processing, from the unit note."""

MW = 24
S_W = 32
RW = 26
GW = 25
DW = 25
VW = 40
VF = 22
ZW = 36
ZH = 10
ZT = ZW - 2 - ZH
PAIRS = [(i, k) for i in range(4) for k in range(i, 4)]


def rnd(v, s):
    if s <= 0:
        return v << (-s)
    return (v + (1 << (s - 1))) >> s


def sat(v, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, v))


def bitlen(u):
    return u.bit_length()


def mag(c):
    return c if c >= 0 else -c - 1


def seed_table():
    return [((1 << 18) // (129 + 2 * i) + 1) // 2 for i in range(64)]


SEEDS = seed_table()


def recip(x, in_w, out_w):
    assert x >> (in_w - 1) == 1
    y = SEEDS[(x >> (in_w - 7)) - 64]
    for a, b, a_out in ((10, 20, 20), (20, out_w + 4, out_w)):
        e = rnd(x * y, in_w + a - 1 - b)
        f = (1 << (b + 1)) - e
        y = min(rnd(y * f, b + a - a_out), (1 << a_out) - 1)
    return y


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def cmap(f, a):
    return (f(a[0]), f(a[1]))


def ldl_inverse(entries, x, lam, pad, ill_shift):
    """entries: ten (re, im) mantissas in request order. Returns (ten mantissas, exp, ill)."""
    s = {}
    for (i, k), (re, im) in zip(PAIRS, entries):
        s[(i, k)] = (re, 0 if i == k else im)
    lam_w = lam
    g, gamma = 1 << (GW - 1), -(GW - 1)
    ill = False
    piv, rows, gam = [], [], []
    for j in range(4):
        pi = s[(j, j)][0]
        padded = (pad >> j) & 1
        if not padded and pi < (lam_w << ill_shift):
            ill = True
        p = max(pi, 1) if padded else max(pi, lam_w, 1)
        piv.append(p)
        gam.append((g, gamma))
        rows.append({k: s[(j, k)] for k in range(j + 1, 4)})
        if j == 3:
            break
        r = {}
        for i in range(j + 1, 4):
            for k in range(i, 4):
                prod = cmul(conj(s[(j, i)]), s[(j, k)])
                r[(i, k)] = (p * s[(i, k)][0] - prod[0], p * s[(i, k)][1] - prod[1])
        u = p * lam_w
        for v in r.values():
            u |= mag(v[0]) | mag(v[1])
        sigma = bitlen(u) - (S_W - 2) if u else 0
        for key, v in r.items():
            s[key] = cmap(lambda c: rnd(c, sigma), v)
        lam_w = rnd(p * lam_w, sigma)
        prod = g * p
        b = bitlen(prod)
        g, gamma = prod >> (b - GW), gamma + b - GW - sigma
    # reciprocals, D^-1 and U
    delta, uu = [], {}
    for j in range(4):
        p = piv[j]
        beta = bitlen(p)
        y = recip(p << (31 - beta), 31, RW)
        gj, gammaj = gam[j]
        q = gj * y
        b = bitlen(q)
        delta.append((q >> (b - DW), gammaj - beta - (RW - 1) + b - DW))
        for k, w in rows[j].items():
            uu[(j, k)] = cmap(lambda c: sat(rnd(c * y, beta + RW - 1 - VF), VW), w)
    # V = U^-1
    v = {(j, j): (1 << VF, 0) for j in range(4)}
    for j in range(3):
        v[(j, j + 1)] = cmap(lambda c: sat(-c, VW), uu[(j, j + 1)])
    for j, k in ((0, 2), (1, 3), (0, 3)):
        acc = (-uu[(j, k)][0] << VF, -uu[(j, k)][1] << VF)
        for m in range(j + 1, k):
            prod = cmul(v[(j, m)], uu[(m, k)])
            acc = (acc[0] - prod[0], acc[1] - prod[1])
        v[(j, k)] = cmap(lambda c: sat(rnd(c, VF), VW), acc)
    # V D^-1 V^H
    eps_max = max(e for _, e in delta)
    zeta = eps_max + DW - ZT
    a = {}
    for j in range(4):
        for m in range(j, 4):
            dm, em = delta[m]
            a[(j, m)] = cmap(lambda c: sat(rnd(c * dm, VF + DW - ZT + eps_max - em), ZW), v[(j, m)])
    z = []
    for j, k in PAIRS:
        acc = (0, 0)
        for m in range(k, 4):
            prod = cmul(a[(j, m)], conj(v[(k, m)]))
            acc = (acc[0] + prod[0], acc[1] + prod[1])
        zz = cmap(lambda c: sat(rnd(c, VF), ZW), acc)
        if j == k:
            zz = (zz[0], 0)
        z.append(zz)
    # response normalization
    t = zeta + 22 - x
    u = 0
    for re, im in z:
        u |= mag(re) | mag(im)
    if u == 0:
        return [(0, 0)] * 10, -128, ill
    p = bitlen(u)
    r = p - 22
    out = [cmap(lambda c: rnd(c, r), e) for e in z]
    return out, max(-128, min(127, t + p)), ill


UF_MAX = ((1 << 16) - 1, 31)
UF_ZERO = (0, 0)


def ufloat(mant, exp):
    if exp > 31:
        return UF_MAX
    if exp < -32:
        return UF_ZERO
    return (mant, exp)


def post_stream(m, x, lam):
    """(bias, sinr) of one used stream as (mantissa, exponent) pairs."""
    if m <= 0:
        t = 0
    else:
        t = (lam * m) << (x - 12) if x > 12 else (lam * m) >> (12 - x)
    if t >= 1 << 40:
        return UF_ZERO, UF_ZERO
    if t == 0:
        return (1 << 15, 0), UF_MAX
    w = (1 << 40) - t
    bt, bw = bitlen(t), bitlen(w)
    xt = (t << (40 - bt)) >> 10
    xw = (w << (40 - bw)) >> 10
    yt = recip(xt, 30, 20)
    yw = recip(xw, 30, 20)
    q = xw * yt
    b = bitlen(q)
    sinr = ufloat(q >> (b - 16), b - 50 + bw - bt)
    bias = ufloat(yw >> 4, 40 - bw)
    return bias, sinr


def order_key(m, x, used):
    if not used:
        return (1 << 33) - 1
    if m <= 0:
        return 0
    b = bitlen(m)
    return ((x + b + 128) << 23) | (m << (23 - b))


def inv_post(mants, exps, lam, num_streams):
    n = len(mants)
    bias, sinr = [], []
    for k in range(n):
        if k >= num_streams:
            bias.append(UF_ZERO)
            sinr.append(UF_ZERO)
        else:
            bk, sk = post_stream(mants[k], exps[k], lam)
            bias.append(bk)
            sinr.append(sk)
    keys = [order_key(mants[k], exps[k], k < num_streams) for k in range(n)]
    order = sorted(range(n), key=lambda k: (keys[k], k))
    return bias, sinr, order
