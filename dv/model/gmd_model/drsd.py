import numpy as np

from .formats import (FEXP_W, FMANT_W, LLR_MAX, P_FRAC, build_widths, get_field, pack_complex,
                      put_field, saturate, shift_round, to_signed, to_unsigned, ufloat_pack,
                      ufloat_unpack, unpack_complex)
from .ingest import rsqrt
from .recip import recip, rnd

# SHAPE
LAYERS = 4
ROTATIONS = 4
PAIRS = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
PAIR_INDEX = {pair: index for index, pair in enumerate(PAIRS)}

# PERMUTED CHOLESKY
DRSD_FLOOR_SHIFT = 16
CHOL_FRAC = 24
CHOL_W = 28
ONE = 1 << P_FRAC
ROOT_IN_MAX = (1 << 32) - 1

# STORED FORMATS
R_MANT_W = 20
R_EXP_W = 6
R_SHIFT = CHOL_FRAC - (R_MANT_W - 1)  # stored mantissa = rnd(r, R_SHIFT + r_exp)
HW_EXP_W = 6
HW_SHIFT_MAX = 15
ROT_BLOCK_W = 334
R_DIAG_LSB = 14
R_OFF_LSB = R_DIAG_LSB + 4 * R_MANT_W
LAMBDA_W = 38
E_FIELD_W = 4
UFLOAT_W = FMANT_W + FEXP_W
UFLOAT_MAX = ((1 << FMANT_W) - 1, (1 << (FEXP_W - 1)) - 1)
R_EXP_MIN = -(1 << (R_EXP_W - 1))
R_EXP_MAX = (1 << (R_EXP_W - 1)) - 1

# DETECTION FORMATS
RINV_W = 20  # 1 / r_ii mantissa, U1.19
DET_FRAC = 18
Z_W = 26
SUB_GUARD = 4  # extra fraction bits of b, z and R inside the forward substitution
SUB_FRAC = DET_FRAC + SUB_GUARD
SUB_W = Z_W + SUB_GUARD
COEF_W = 23
SUB_R_W = COEF_W + SUB_GUARD
E_W = 24
D_FRAC = 24
K_MOD = (0, 185364, 82897, 40450)  # round(2^18 k_mod), by bits per axis
Q_MOD = (0, 1 << 35, 6871947674, 1636178018)  # round(2^36 k_mod^2)
CUT_SET = 16
MAX_CODE = 3


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


# LAYER ORDER
def layer_perm(order, num_streams, rot):
    """Stream of every layer, layer 0 first."""
    hard = [int(k) for k in order if int(k) < num_streams and int(k) != rot]
    unused = list(range(num_streams, LAYERS))
    return unused + hard[::-1] + [rot]


# PERMUTED CHOLESKY
def floor(p_diag, lam, num_streams):
    largest = max(int(p_diag[k]) for k in range(num_streams))
    return max(int(lam), largest >> DRSD_FLOOR_SHIFT)


def root(x):
    """q and z with 1 / sqrt(x / 2^32) = q x 2^(z - 20)."""
    z = (32 - x.bit_length()) >> 1
    mant = (x << (2 * z)) >> 12
    return int(rsqrt(mant)), z


def entry(p, a, b):
    """Entry (a, b) of P from its upper triangle."""
    if a <= b:
        return int(p[a][b][0]), int(p[a][b][1])
    return int(p[b][a][0]), -int(p[b][a][1])


def lambda_reciprocal(lambda_d):
    if lambda_d == 0:
        return UFLOAT_MAX
    beta = lambda_d.bit_length()
    x = lambda_d >> (beta - 30) if beta > 30 else lambda_d << (30 - beta)
    return recip(x, 30, 20) >> 4, 30 - beta


def empty_rotation():
    return {"perm": [0] * LAYERS, "r_exp": 0, "r_diag": [0] * LAYERS, "r_off": [(0, 0)] * len(PAIRS),
            "d": [0] * LAYERS, "r": [[(0, 0)] * LAYERS for _ in range(LAYERS)]}


def stored_exponent(r):
    diagonal = [r[i][i][0] for i in range(LAYERS)]
    parts = [part for i, j in PAIRS for part in r[i][j]]
    length = max(abs(v).bit_length() for v in diagonal + parts)
    if length == 0:
        return R_EXP_MIN

    def fits(exp):
        shift = R_SHIFT + exp
        return (all(rnd(v, shift) <= (1 << R_MANT_W) - 1 for v in diagonal)
                and all(-(1 << (R_MANT_W - 1)) <= rnd(v, shift) < 1 << (R_MANT_W - 1) for v in parts))

    exp = max(R_EXP_MIN, length - CHOL_FRAC - 2)
    while not fits(exp):
        exp += 1
    assert exp <= R_EXP_MAX, "factor outside the stored exponent range"
    return exp


def factor_rotation(p, perm, num_streams, lambda_d, raise_by):
    r = [[(0, 0)] * LAYERS for _ in range(LAYERS)]
    d = [0] * LAYERS
    clamped = 0
    for j in range(LAYERS):
        if perm[j] >= num_streams:
            d[j] = ONE
            r[j][j] = (1 << CHOL_FRAC, 0)
            continue

        # pivot
        squares = sum(re * re + im * im for re, im in (r[i][j] for i in range(j)))
        pivot = entry(p, perm[j], perm[j])[0] + raise_by - rnd(squares, 18)
        if pivot < lambda_d:
            clamped = 1
            pivot = lambda_d
        d[j] = pivot

        # root
        q, z = root(min(max(pivot >> 4, 1), ROOT_IN_MAX))
        r[j][j] = (rnd(pivot * q, 29 - z), 0)

        # row
        for k in range(j + 1, LAYERS):
            num_re, num_im = entry(p, perm[j], perm[k])
            num_re <<= 18
            num_im <<= 18
            for i in range(j):
                a, b = r[i][j]
                c, s = r[i][k]
                num_re -= a * c + b * s
                num_im -= a * s - b * c
            r[j][k] = (sat(rnd(num_re * q, 47 - z), CHOL_W), sat(rnd(num_im * q, 47 - z), CHOL_W))

    r_exp = stored_exponent(r)
    shift = R_SHIFT + r_exp
    return {"perm": list(perm), "r_exp": r_exp,
            "r_diag": [rnd(r[i][i][0], shift) for i in range(LAYERS)],
            "r_off": [(rnd(r[i][j][0], shift), rnd(r[i][j][1], shift)) for i, j in PAIRS],
            "d": d, "r": r, "flagged": clamped}


def perm_chol(p, lam, num_streams, order, ill_shift, pair=False):
    """Factors of every rotation. With pair the rotations are those of pair mode."""
    from .drsd_pair import pair_layer_perm, pair_rotations
    lam = int(lam)
    lambda_d = floor([entry(p, k, k)[0] for k in range(LAYERS)], lam, num_streams)
    clamped = 0
    rots = []
    made = pair_rotations(num_streams) if pair else num_streams
    for rot in range(ROTATIONS):
        if rot >= made:
            rots.append(empty_rotation())
            continue
        perm = pair_layer_perm(order, num_streams, rot) if pair else layer_perm(order, num_streams, rot)
        factor = factor_rotation(p, perm, num_streams, lambda_d, lambda_d - lam)
        clamped |= factor.pop("flagged")
        rots.append(factor)
    ill = int(lambda_d > lam << ill_shift) | clamped
    return {"lambda_d": lambda_d, "lambda_inv": lambda_reciprocal(lambda_d), "ill": ill, "clamped": clamped,
            "rot": rots}


# STATE LAYOUT
def row_block_base(num_rx, k):
    return k * (32 * num_rx + 6)


def rot_block_base(num_rx, rot):
    return 128 * num_rx + 24 + ROT_BLOCK_W * rot


def hw_rows(h_fold, num_rx, num_streams):
    mant = [[(0, 0)] * num_rx for _ in range(LAYERS)]
    exp = [0] * LAYERS
    for k in range(min(num_streams, LAYERS)):
        row = [(int(h_fold[j][k][0]), -int(h_fold[j][k][1])) if j < len(h_fold) else (0, 0)
               for j in range(num_rx)]
        parts = [part for pair in row for part in pair]
        fitting = [s for s in range(HW_SHIFT_MAX + 1) if all(-(1 << 15) <= v << s < 1 << 15 for v in parts)]
        shift = max(fitting) if any(parts) and fitting else 0

        # The conjugate of a -1.0 imaginary part does not fit Q1.15 and saturates.
        mant[k] = [(sat(re << shift, 16), sat(im << shift, 16)) for re, im in row]
        exp[k] = -shift
    return mant, exp


def rot_state_bits(rot):
    bits = 0
    for i, stream in enumerate(rot["perm"]):
        bits = put_field(bits, 2 * i, 2, stream)
    bits = put_field(bits, 8, R_EXP_W, to_unsigned(rot["r_exp"], R_EXP_W))
    for i, mant in enumerate(rot["r_diag"]):
        bits = put_field(bits, R_MANT_W * i + R_DIAG_LSB, R_MANT_W, mant)
    for m, (re, im) in enumerate(rot["r_off"]):
        bits = put_field(bits, 2 * R_MANT_W * m + R_OFF_LSB, 2 * R_MANT_W, pack_complex(re, im, R_MANT_W))
    return bits


def rot_from_bits(bits):
    return {"perm": [get_field(bits, 2 * i, 2) for i in range(LAYERS)],
            "r_exp": to_signed(get_field(bits, 8, R_EXP_W), R_EXP_W),
            "r_diag": [get_field(bits, R_MANT_W * i + R_DIAG_LSB, R_MANT_W) for i in range(LAYERS)],
            "r_off": [unpack_complex(get_field(bits, 2 * R_MANT_W * m + R_OFF_LSB, 2 * R_MANT_W), R_MANT_W)
                      for m in range(len(PAIRS))]}


def pack_state(hw_mant, hw_exp, rots, e, lambda_d, lambda_inv, ill, num_rx):
    word_w, _ = build_widths(num_rx)
    vector = 0
    for k in range(LAYERS):
        base = row_block_base(num_rx, k)
        for j in range(num_rx):
            vector = put_field(vector, base + 32 * j, 32, pack_complex(*hw_mant[k][j], 16))
        vector = put_field(vector, base + 32 * num_rx, HW_EXP_W, to_unsigned(hw_exp[k], HW_EXP_W))
    for rot in range(ROTATIONS):
        vector = put_field(vector, rot_block_base(num_rx, rot), ROT_BLOCK_W, rot_state_bits(rots[rot]))
    tail = rot_block_base(num_rx, ROTATIONS)
    vector = put_field(vector, tail, E_FIELD_W, e)
    vector = put_field(vector, tail + 4, LAMBDA_W, lambda_d)
    vector = put_field(vector, tail + 42, UFLOAT_W, ufloat_pack(*lambda_inv))
    vector = put_field(vector, tail + 64, 1, ill)
    assert vector >> (2 * word_w) == 0
    return vector & ((1 << word_w) - 1), vector >> word_w


def unpack_state(word0, word1, num_rx):
    word_w, _ = build_widths(num_rx)
    vector = int(word0) | int(word1) << word_w
    hw_mant = []
    hw_exp = []
    for k in range(LAYERS):
        base = row_block_base(num_rx, k)
        hw_mant.append([unpack_complex(get_field(vector, base + 32 * j, 32), 16) for j in range(num_rx)])
        hw_exp.append(to_signed(get_field(vector, base + 32 * num_rx, HW_EXP_W), HW_EXP_W))
    rots = [rot_from_bits(get_field(vector, rot_block_base(num_rx, rot), ROT_BLOCK_W))
            for rot in range(ROTATIONS)]
    tail = rot_block_base(num_rx, ROTATIONS)
    return {"hw_mant": hw_mant, "hw_exp": hw_exp, "rots": rots,
            "e": get_field(vector, tail, E_FIELD_W),
            "lambda_d": get_field(vector, tail + 4, LAMBDA_W),
            "lambda_inv": ufloat_unpack(get_field(vector, tail + 42, UFLOAT_W)),
            "ill": get_field(vector, tail + 64, 1)}


# FRONT END
def diag_reciprocal(mant, r_exp):
    """1 / r_ii as (m, x) with the value m x 2^(x - 19), from the stored r_ii = mant x 2^(r_exp - 19)."""
    beta = mant.bit_length()
    if beta == 0:
        return (1 << RINV_W) - 1, RINV_W - 1 - r_exp
    x = mant << (R_MANT_W - beta)
    if x == 1 << (R_MANT_W - 1):
        return 1 << (RINV_W - 1), RINV_W - beta - r_exp
    return recip(x, R_MANT_W, RINV_W), RINV_W - 1 - beta - r_exp


def detector_factor(rot, frac=DET_FRAC, width=COEF_W):
    """R at frac fraction bits from the stored mantissas."""
    shift = (R_MANT_W - 1) - frac - rot["r_exp"]
    r = [[(0, 0)] * LAYERS for _ in range(LAYERS)]
    for i in range(LAYERS):
        r[i][i] = (sat(rnd(rot["r_diag"][i], shift), width), 0)
    for m, (i, j) in enumerate(PAIRS):
        re, im = rot["r_off"][m]
        r[i][j] = (sat(rnd(re, shift), width), sat(rnd(im, shift), width))
    return r


def coefficients(state, rot_index, qam, num_streams):
    """Everything of a rotation that does not depend on the received vector."""
    rot = state["rots"][rot_index]
    perm = rot["perm"]
    r = detector_factor(rot)
    lam = state["lambda_d"]
    used = [perm[i] < num_streams for i in range(LAYERS)]
    codes = [int(qam[perm[i]]) if used[i] else 0 for i in range(LAYERS)]
    r_inv = [diag_reciprocal(rot["r_diag"][i], rot["r_exp"]) for i in range(LAYERS)]
    g, s, mu = [], [], []
    for i in range(LAYERS):
        k_c = K_MOD[codes[i]]
        mant, exp = r_inv[i]
        u = max(r[i][i][0] - rnd(lam * mant, 31 - exp), 0)
        g.append(rnd(r[i][i][0] * k_c, 18))
        s.append(rnd(u * k_c, 18))
        mu.append(rnd(lam * Q_MOD[codes[i]], 42))
    rho = [(rnd(r[i][j][0] * K_MOD[codes[j]], 18), rnd(r[i][j][1] * K_MOD[codes[j]], 18)) for i, j in PAIRS]
    return {"perm": list(perm), "r": r, "r_sub": detector_factor(rot, SUB_FRAC, SUB_R_W), "r_inv": r_inv,
            "g": g, "s": s, "mu": mu,
            "rho": rho, "layer_used": used, "layer_qam": codes}


def matched_filter(state, y, num_streams):
    b = [(0, 0)] * LAYERS
    for k in range(min(num_streams, LAYERS)):
        acc_re = acc_im = 0
        for (h_re, h_im), (y_re, y_im) in zip(state["hw_mant"][k], y):
            acc_re += h_re * int(y_re) - h_im * int(y_im)
            acc_im += h_re * int(y_im) + h_im * int(y_re)
        shift = 12 - SUB_GUARD - state["e"] - state["hw_exp"][k]
        b[k] = (sat(rnd(acc_re, shift), SUB_W), sat(rnd(acc_im, shift), SUB_W))
    return b


def forward(b, coef):
    """z of the rotation. The substitution carries b, R and z (as z_hat) at SUB_FRAC fraction bits."""
    r = coef["r_sub"]
    z = []
    z_hat = []
    for i in range(LAYERS):
        num_re, num_im = (v << SUB_FRAC for v in b[coef["perm"][i]])
        for j in range(i):
            a, c = r[j][i]
            z_re, z_im = z_hat[j]
            num_re -= a * z_re + c * z_im
            num_im -= a * z_im - c * z_re
        mant, exp = coef["r_inv"][i]
        z_hat.append((sat(rnd(num_re * mant, 41 - exp), SUB_W), sat(rnd(num_im * mant, 41 - exp), SUB_W)))
        z.append((sat(rnd(num_re * mant, 45 - exp), Z_W), sat(rnd(num_im * mant, 45 - exp), Z_W)))
    return z, z_hat


def front(state, y, qam, num_streams):
    b = matched_filter(state, y, num_streams)
    out = []
    for rot in range(num_streams):
        coef = coefficients(state, rot, qam, num_streams)
        out.append(dict(coef, b=b, z=forward(b, coef)[0]))
    return out


# CANDIDATES
def axis_levels(code):
    count = 1 << code
    return [2 * i - (count - 1) for i in range(count)]


def all_points(code):
    levels = axis_levels(code)
    return [(a_i, a_q) for a_i in levels for a_q in levels]


def point_bits(point, code):
    """Bits of a point in record order, I axis MSB first, then Q."""
    bits = []
    for level in point:
        index = (level + (1 << code) - 1) >> 1
        label = index ^ (index >> 1)
        bits += [(label >> (code - 1 - b)) & 1 for b in range(code)]
    return bits


def candidates(z3, g3, qam_code, counter_hyp):
    points = all_points(qam_code)
    if qam_code < MAX_CODE:
        return points
    z_re, z_im = z3

    def key(n):
        off_re = z_re - g3 * points[n][0]
        off_im = z_im - g3 * points[n][1]
        return off_re * off_re + off_im * off_im, abs(off_re), n

    ranking = sorted(range(len(points)), key=key)
    chosen = [points[n] for n in ranking[:CUT_SET]]
    if not counter_hyp:
        return chosen
    bits = [point_bits(point, qam_code) for point in chosen]
    out = list(chosen)
    for bit in range(2 * qam_code):
        values = {row[bit] for row in bits}
        if len(values) != 1:
            continue
        value = values.pop()
        first = next(points[n] for n in ranking if point_bits(points[n], qam_code)[bit] != value)
        if first not in out:
            out.append(first)
    return out


# SIC LANES
def slice_axis(t, scale, code):
    count = 1 << code
    steps = sum(1 for v in range(-(count - 2), count - 1, 2) if t >= scale * v)
    return 2 * steps - (count - 1)


def lane(rot, point, hard=None):
    """D and the levels of one lane. hard, levels per layer, replaces the slicing of the hard layers."""
    x = [(0, 0)] * LAYERS
    x[3] = tuple(point)
    metric = 0
    for i in range(LAYERS - 1, -1, -1):
        if not rot["layer_used"][i]:
            continue
        t_re, t_im = rot["z"][i]
        for j in range(i + 1, LAYERS):
            rho_re, rho_im = rot["rho"][PAIR_INDEX[(i, j)]]
            x_re, x_im = x[j]
            t_re -= rho_re * x_re - rho_im * x_im
            t_im -= rho_re * x_im + rho_im * x_re
        if i < 3 and hard is not None:
            x[i] = tuple(hard[i])
        elif i < 3:
            code = rot["layer_qam"][i]
            x[i] = (slice_axis(t_re, rot["s"][i], code), slice_axis(t_im, rot["s"][i], code))
        err_re = sat(t_re - rot["g"][i] * x[i][0], E_W)
        err_im = sat(t_im - rot["g"][i] * x[i][1], E_W)
        metric += rnd(err_re * err_re + err_im * err_im, 12) - rot["mu"][i] * (x[i][0] ** 2 + x[i][1] ** 2)
    return metric, x


# LLR
def llr_of(diff, lambda_inv, llr_scale):
    mant, exp = lambda_inv
    return max(-LLR_MAX, min(LLR_MAX, rnd(diff * mant * llr_scale, 43 - exp)))


def rotation_llrs(rot, cands, metrics, qam_code, lambda_inv, llr_scale, priors=None):
    """LLRs of the soft stream. priors, the soft stream's 2c values of L_A, makes them extrinsic."""
    bits = [point_bits(point, qam_code) for point in cands]
    out = []
    for bit in range(2 * qam_code):
        zero = [metric for row, metric in zip(bits, metrics) if row[bit] == 0]
        one = [metric for row, metric in zip(bits, metrics) if row[bit] == 1]
        if not one:
            out.append(LLR_MAX)
        elif not zero:
            out.append(-LLR_MAX)
        elif priors is None:
            out.append(llr_of(min(one) - min(zero), lambda_inv, llr_scale))
        else:
            out.append(extrinsic_of(min(one) - min(zero), lambda_inv, llr_scale, priors[bit]))
    return out


# PRIORS
PRIOR_MIN = -128  # read as -LLR_MAX
R_LS_FRAC = 22
A_W = 40
D_PRIOR_W = 46
L_D_MAX = 256
STREAM_BITS = 2 * MAX_CODE  # bits of a DRSD stream at most


def prior_value(raw):
    """L_A of an 8-bit prior, -128 read as -127."""
    value = int(raw)
    assert PRIOR_MIN <= value <= LLR_MAX, f"prior {value} is not an 8-bit LLR"
    return max(value, -LLR_MAX)


def scale_reciprocal(llr_scale):
    """R_ls = round(2^22 / ls) of the U4.4 scale ls."""
    if not 1 <= int(llr_scale) <= 255:
        raise ValueError(f"a pass with priors needs an LLR scale of 1 to 255, not {llr_scale}")
    return ((1 << (R_LS_FRAC + 1)) + int(llr_scale)) // (2 * int(llr_scale))


def scale_reciprocal_table():
    """R_ls for ls = 0 to 255, with 0 in the entry of ls = 0, which a pass with priors never uses."""
    return [0] + [scale_reciprocal(ls) for ls in range(1, 256)]


def prior_factor(lambda_d, llr_scale):
    """f = lambda_D x R_ls, 48 fraction bits."""
    return int(lambda_d) * scale_reciprocal(llr_scale)


def prior_term(prior, factor):
    """A = sat_40(rnd(L_A x f, 24)), the prior in natural units at the metric's scale."""
    return sat(rnd(int(prior) * factor, 24), A_W)


def stream_priors(priors, qam, num_streams):
    """Per stream, the 2c values of L_A of a record-layout prior list, -128 read as -127."""
    out = []
    first = 0
    for stream in range(num_streams):
        count = 2 * int(qam[stream])
        out.append([prior_value(v) for v in priors[first:first + count]])
        first += count
    assert len(priors) == first, f"{len(priors)} priors for a record of {first} LLRs"
    return out


def level_tables(terms, code):
    """T_I and T_Q of one layer, indexed by level m, from the stream's 2c prior terms A."""
    tables = []
    for axis in range(2):
        table = []
        for m in range(1 << code):
            label = m ^ (m >> 1)
            table.append(sum(terms[axis * code + k] for k in range(code) if (label >> (code - 1 - k)) & 1))
        tables.append(table)
    return tables


def prior_tables(rot, terms):
    """Per layer of a rotation, (T_I, T_Q) or None for an unused layer. terms: A per stream."""
    out = []
    for i in range(LAYERS):
        used = rot["layer_used"][i]
        out.append(level_tables(terms[rot["perm"][i]], rot["layer_qam"][i]) if used else None)
    return out


def prior_metric(metric, x, tables, codes):
    """D' of one lane from its D and its levels x in layer order."""
    total = metric
    for i, table in enumerate(tables):
        if table is None:
            continue
        offset = (1 << codes[i]) - 1
        total += table[0][(x[i][0] + offset) >> 1] + table[1][(x[i][1] + offset) >> 1]
    assert -(1 << (D_PRIOR_W - 1)) <= total < 1 << (D_PRIOR_W - 1), "D' outside its format"
    return total


def extrinsic_of(diff, lambda_inv, llr_scale, prior):
    """clamp(L_D - L_A, -127, 127), with L_D clamped to +-256 from D'1 - D'0."""
    mant, exp = lambda_inv
    l_d = max(-L_D_MAX, min(L_D_MAX, rnd(diff * mant * llr_scale, 43 - exp)))
    return max(-LLR_MAX, min(LLR_MAX, l_d - prior))


def detect(state, y, desc_like, priors=None):
    """LLRs of one vector in record order.

    state: unpack_state() dict, y: (NUM_RX, 2) raw vector, priors: None for a pass without
    PRIOR, or the vector's prior record as a list of 8-bit integers in record order (the
    length of the LLR record, -128 read as -127). With priors the LLRs are extrinsic.
    """
    qam = desc_like.qam
    num_streams = desc_like.num_streams
    llrs = []
    terms = None
    if priors is not None:
        values = stream_priors(priors, qam, num_streams)
        factor = prior_factor(state["lambda_d"], desc_like.llr_scale)
        terms = [[prior_term(v, factor) for v in stream] for stream in values]
    for rot, coef in enumerate(front(state, y, qam, num_streams)):
        code = int(qam[rot])
        cands = candidates(coef["z"][3], coef["g"][3], code, desc_like.counter_hyp)
        lanes = [lane(coef, point) for point in cands]
        if terms is None:
            metrics = [metric for metric, _ in lanes]
            llrs += rotation_llrs(coef, cands, metrics, code, state["lambda_inv"], desc_like.llr_scale)
            continue
        tables = prior_tables(coef, terms)
        metrics = [prior_metric(metric, x, tables, coef["layer_qam"]) for metric, x in lanes]
        llrs += rotation_llrs(coef, cands, metrics, code, state["lambda_inv"], desc_like.llr_scale,
                              values[rot])
    return llrs


# BATCH DETECTION
def mul_round(a, m, shift, split):
    """rnd(a x m, shift) on int64 arrays whose product may pass 63 bits, for shift >= split."""
    high = a >> split
    low = a & ((1 << split) - 1)
    part = (low * m + (np.int64(1) << (shift - 1))) >> split
    return (high * m + part) >> (shift - split)


def z_round(num, mant, shift, width):
    """sat(rnd(num x mant, shift)) of a batch. Shifts below 24 come only from r_ii far below any
    pivot that ingest gives, and take exact integers."""
    out = saturate(mul_round(num, mant, np.maximum(shift, 24), 24), width)
    for n in np.flatnonzero(shift < 24):
        out[n] = sat(rnd(int(num[n]) * int(mant[n]), int(shift[n])), width)
    return out


def candidate_sets(z3, g3, code, counter_hyp):
    """Candidate levels (n, C, 2) and their valid flags (n, C) of a batch.

    Works on integers (z_3, g_3) and on floats alike. Repeated counter-hypotheses stay in the
    set, which leaves the partition minima unchanged.
    """
    count = z3.shape[0]
    points = np.array(all_points(code), dtype=np.int64)
    size = len(points)
    if code < MAX_CODE:
        return np.broadcast_to(points, (count, size, 2)), np.ones((count, size), dtype=bool)
    offset = z3[:, None, :] - g3[:, None, None] * points[None]
    square = offset[..., 0] ** 2 + offset[..., 1] ** 2
    index = np.broadcast_to(np.arange(size), (count, size))
    ranking = np.lexsort((index, np.abs(offset[..., 0]), square), axis=-1)
    chosen = ranking[:, :CUT_SET]
    valid = np.ones((count, CUT_SET), dtype=bool)
    if counter_hyp:
        table = np.array([point_bits(point, code) for point in points], dtype=np.int64)
        ranked = table[ranking]
        top = ranked[:, :1]
        same = np.all(ranked[:, :CUT_SET] == top, axis=1)
        first = np.argmax(ranked != top, axis=1)
        chosen = np.concatenate([chosen, np.take_along_axis(ranking, first, axis=1)], axis=1)
        valid = np.concatenate([valid, same], axis=1)
    return points[chosen], valid


def level_bits(levels, code):
    """Bits (..., 2c) of levels (..., 2) in record order."""
    index = (levels + (1 << code) - 1) >> 1
    label = index ^ (index >> 1)
    shifts = np.arange(code - 1, -1, -1)
    return np.concatenate([(label[..., 0, None] >> shifts) & 1, (label[..., 1, None] >> shifts) & 1], axis=-1)


def partition_llrs(metric, bits, valid, lambda_mant, lambda_exp, llr_scale, priors=None):
    """LLRs (n, 2c) of the soft stream, extrinsic when priors (n, 2c) holds its L_A."""
    largest = np.iinfo(np.int64).max
    out = []
    for bit in range(bits.shape[-1]):
        one = valid & (bits[..., bit] == 1)
        zero = valid & (bits[..., bit] == 0)
        has_one = one.any(axis=1)
        has_zero = zero.any(axis=1)
        d1 = np.where(one, metric, largest).min(axis=1)
        d0 = np.where(zero, metric, largest).min(axis=1)
        diff = np.where(has_one & has_zero, d1 - d0, 0)
        value = mul_round(diff, lambda_mant * llr_scale, 43 - lambda_exp, 12)
        if priors is None:
            value = np.clip(value, -LLR_MAX, LLR_MAX)
        else:
            value = np.clip(np.clip(value, -L_D_MAX, L_D_MAX) - priors[:, bit], -LLR_MAX, LLR_MAX)
        out.append(np.where(~has_one, LLR_MAX, np.where(~has_zero, -LLR_MAX, value)))
    return np.stack(out, axis=-1)


def batch_prior_terms(priors, lambda_d, qam, num_streams, llr_scale):
    """A (n, streams, 2c_max) of a batch and L_A in the same layout, from record-layout priors (n, bits)."""
    priors = np.maximum(np.asarray(priors, dtype=np.int64), -LLR_MAX)
    count = priors.shape[0]
    assert np.all(priors <= LLR_MAX)
    sizes = [2 * int(qam[s]) for s in range(num_streams)]
    assert priors.shape[1] == sum(sizes), f"{priors.shape[1]} priors for a record of {sum(sizes)} LLRs"
    values = np.zeros((count, LAYERS, STREAM_BITS), dtype=np.int64)
    first = 0
    for stream, size in enumerate(sizes):
        values[:, stream, :size] = priors[:, first:first + size]
        first += size

    # rnd(L_A x f, 24) with f split at bit 24, because L_A x f can pass 63 bits
    factor = [prior_factor(int(v), llr_scale) for v in lambda_d]
    high = np.array([f >> 24 for f in factor], dtype=np.int64)[:, None, None]
    low = np.array([f & ((1 << 24) - 1) for f in factor], dtype=np.int64)[:, None, None]
    terms = values * high + ((values * low + (1 << 23)) >> 24)
    return saturate(terms, A_W), values


def batch_prior_sum(terms, perm, codes, x, used):
    """Sum over the used layers of T_I + T_Q at the lanes' levels x (n, C, LAYERS, 2)."""
    count = x.shape[0]
    rows = np.arange(count)
    total = np.zeros(x.shape[:2], dtype=np.int64)
    for i in range(LAYERS):
        stream_terms = terms[rows, perm[:, i]]
        code = codes[:, i]
        for c in range(1, MAX_CODE + 1):
            chosen = (code == c) & used[:, i]
            if not chosen.any():
                continue
            index = (x[chosen, :, i] + (1 << c) - 1) >> 1
            label = index ^ (index >> 1)
            for k in range(c):
                bit = (label >> (c - 1 - k)) & 1
                total[chosen] += (bit[..., 0] * stream_terms[chosen, None, k]
                                  + bit[..., 1] * stream_terms[chosen, None, c + k])
    return total


def state_tables(states, qam, num_streams, num_rx):
    """Per distinct state, the arrays the batch needs, and each vector's entry in them."""
    keys = {}
    index = np.empty(len(states), dtype=np.int64)
    rows = []
    for n, state in enumerate(states):
        key = tuple(int(word) for word in state) if isinstance(state, (tuple, list)) else id(state)
        if key not in keys:
            if not isinstance(state, dict):
                state = unpack_state(*state, num_rx)
            coefs = [coefficients(state, rot, qam, num_streams) for rot in range(num_streams)]
            rows.append({
                "hw": state["hw_mant"], "hw_exp": state["hw_exp"], "e": state["e"],
                "lambda_d": state["lambda_d"], "lambda_inv": state["lambda_inv"],
                "perm": [c["perm"] for c in coefs], "r": [c["r"] for c in coefs],
                "r_sub": [c["r_sub"] for c in coefs], "r_inv": [c["r_inv"] for c in coefs],
                "g": [c["g"] for c in coefs],
                "s": [c["s"] for c in coefs], "mu": [c["mu"] for c in coefs],
                "rho": [c["rho"] for c in coefs], "codes": [c["layer_qam"] for c in coefs]})
            keys[key] = len(rows) - 1
        index[n] = keys[key]
    tables = {name: np.array([row[name] for row in rows], dtype=np.int64) for name in rows[0]}
    return {name: table[index] for name, table in tables.items()}


def batch_forward(b, perm, r, mant, exp):
    """z (n, LAYERS, 2) of a batch from b (n, LAYERS, 2) and the rotation's substitution factor."""
    count = b.shape[0]
    b_layer = np.take_along_axis(b, perm[..., None], axis=1)
    z = np.zeros((count, LAYERS, 2), dtype=np.int64)
    z_hat = np.zeros((count, LAYERS, 2), dtype=np.int64)
    for i in range(LAYERS):
        num_re = b_layer[:, i, 0] << SUB_FRAC
        num_im = b_layer[:, i, 1] << SUB_FRAC
        for j in range(i):
            a, c = r[:, j, i, 0], r[:, j, i, 1]
            num_re = num_re - (a * z_hat[:, j, 0] + c * z_hat[:, j, 1])
            num_im = num_im - (a * z_hat[:, j, 1] - c * z_hat[:, j, 0])
        for part, num in ((0, num_re), (1, num_im)):
            z_hat[:, i, part] = z_round(num, mant[:, i], 41 - exp[:, i], SUB_W)
            z[:, i, part] = z_round(num, mant[:, i], 45 - exp[:, i], Z_W)
    return z


def batch_lanes(tab, rot, z, x, low, fixed):
    """D (n, C) of the lanes of rotation rot, layers low to 3.

    x is int64 (n, C, LAYERS, 2) with the top `fixed` layers already set (the candidates), and the
    sliced levels of the layers below are written into it.
    """
    count, width = x.shape[:2]
    metric = np.zeros((count, width), dtype=np.int64)
    for i in range(LAYERS - 1, low - 1, -1):
        t_re = np.repeat(z[:, None, i, 0], width, axis=1)
        t_im = np.repeat(z[:, None, i, 1], width, axis=1)
        for j in range(i + 1, LAYERS):
            rho = tab["rho"][:, rot, PAIR_INDEX[(i, j)]]
            t_re = t_re - (rho[:, None, 0] * x[:, :, j, 0] - rho[:, None, 1] * x[:, :, j, 1])
            t_im = t_im - (rho[:, None, 0] * x[:, :, j, 1] + rho[:, None, 1] * x[:, :, j, 0])
        if i < LAYERS - fixed:
            levels = 1 << tab["codes"][:, rot, i]
            scale = tab["s"][:, rot, i][:, None]
            steps_re = np.zeros_like(t_re)
            steps_im = np.zeros_like(t_im)
            for v in range(-(2 ** MAX_CODE - 2), 2 ** MAX_CODE - 1, 2):
                inside = (abs(v) <= levels - 2)[:, None]
                steps_re += inside & (t_re >= scale * v)
                steps_im += inside & (t_im >= scale * v)
            x[:, :, i, 0] = 2 * steps_re - (levels - 1)[:, None]
            x[:, :, i, 1] = 2 * steps_im - (levels - 1)[:, None]
        gain = tab["g"][:, rot, i][:, None]
        err_re = saturate(t_re - gain * x[:, :, i, 0], E_W)
        err_im = saturate(t_im - gain * x[:, :, i, 1], E_W)
        metric += (shift_round(err_re * err_re + err_im * err_im, 12)
                   - tab["mu"][:, rot, i][:, None] * (x[:, :, i, 0] ** 2 + x[:, :, i, 1] ** 2))
    return metric


def detect_batch(states, y, desc_like, priors=None):
    """LLRs (n, bits) of n vectors, states[n] being unpack_state() dicts or (word0, word1) pairs.

    y: int64 (n, NUM_RX, 2) raw vectors. priors: None for a pass without PRIOR, or int64
    (n, bits) prior records in record order (-128 read as -127), which makes the LLRs
    extrinsic. Bit for bit the same as detect().
    """
    num_streams = desc_like.num_streams
    qam = [int(code) for code in desc_like.qam]
    y = np.asarray(y, dtype=np.int64)
    tab = state_tables(states, qam, num_streams, y.shape[1])
    count = y.shape[0]
    if priors is not None:
        terms, values = batch_prior_terms(priors, tab["lambda_d"], qam, num_streams, desc_like.llr_scale)

    # matched filter
    hw = tab["hw"]
    acc_re = (hw[..., 0] * y[:, None, :, 0] - hw[..., 1] * y[:, None, :, 1]).sum(axis=-1)
    acc_im = (hw[..., 0] * y[:, None, :, 1] + hw[..., 1] * y[:, None, :, 0]).sum(axis=-1)
    shift = 12 - SUB_GUARD - tab["e"][:, None] - tab["hw_exp"]
    b = np.stack([saturate(shift_round(acc_re, shift), SUB_W), saturate(shift_round(acc_im, shift), SUB_W)],
                 axis=-1)

    llrs = []
    for rot in range(num_streams):
        perm = tab["perm"][:, rot]

        # candidates
        code = qam[rot]
        z = batch_forward(b, perm, tab["r_sub"][:, rot], tab["r_inv"][:, rot, :, 0], tab["r_inv"][:, rot, :, 1])
        cands, valid = candidate_sets(z[:, 3], tab["g"][:, rot, 3], code, desc_like.counter_hyp)

        # lanes
        x = np.zeros((count, cands.shape[1], LAYERS, 2), dtype=np.int64)
        x[:, :, 3] = cands
        metric = batch_lanes(tab, rot, z, x, LAYERS - num_streams, 1)

        # prior terms
        soft = None
        if priors is not None:
            used = tab["perm"][:, rot] < num_streams
            metric = metric + batch_prior_sum(terms, tab["perm"][:, rot], tab["codes"][:, rot], x, used)
            soft = values[:, rot, :2 * code]

        # minimum tracker
        llrs.append(partition_llrs(metric, level_bits(cands, code), valid, tab["lambda_inv"][:, 0],
                                   tab["lambda_inv"][:, 1], desc_like.llr_scale, soft))
    return np.concatenate(llrs, axis=-1)


# FLOAT64 MODEL
def float_floor(p_diag, lam, num_streams):
    """lambda_D of the float64 model from the real diagonal of P (lambda included)."""
    return max(float(lam), float(np.max(np.real(p_diag)[:num_streams])) * 2.0**-DRSD_FLOOR_SHIFT)


def float_order(h_n, lam):
    """V-BLAST order of the float64 model, smallest [P^-1]_kk first."""
    streams = h_n.shape[1]
    p = np.conj(h_n.T) @ h_n + lam * np.eye(streams)
    diagonal = np.real(np.diagonal(np.linalg.inv(p)))
    return sorted(range(streams), key=lambda k: (diagonal[k], k))


def float_factor(p, perm, num_streams, lam_d):
    r = np.zeros((LAYERS, LAYERS), dtype=np.complex128)
    clamped = flagged = False
    for j in range(LAYERS):
        if perm[j] >= num_streams:
            r[j, j] = 1.0
            continue
        pivot = np.real(p[perm[j], perm[j]]) - np.sum(np.abs(r[:j, j]) ** 2)
        if pivot < lam_d:
            clamped = flagged = True
            pivot = lam_d
        r[j, j] = np.sqrt(pivot)
        for k in range(j + 1, LAYERS):
            r[j, k] = (p[perm[j], perm[k]] - np.sum(np.conj(r[:j, j]) * r[:j, k])) / r[j, j]
    return r, clamped, flagged


def grid_minima(target, matrix, point_sets, penalty, biases=None):
    """Per point of every coordinate, min over the others of ||target - matrix x||^2 - penalty ||x||^2.

    target: (n, m) complex, matrix: (m, N), point_sets: N arrays of complex points. biases, one
    (n, points) array per coordinate, adds each vector's own term of every point to the metric.
    """
    count = target.shape[0]
    first = point_sets[0]
    shape = tuple(len(points) for points in point_sets[1:])
    if shape:
        grids = np.meshgrid(*point_sets[1:], indexing="ij")
        rest = np.stack([grid.ravel() for grid in grids], axis=1)
        rest_value = rest @ matrix[:, 1:].T
        rest_energy = np.sum(np.abs(rest) ** 2, axis=1)
    else:
        rest_value = np.zeros((1, matrix.shape[0]), dtype=np.complex128)
        rest_energy = np.zeros(1)
    rest_power = np.sum(np.abs(rest_value) ** 2, axis=1) - penalty * rest_energy
    rest_re = np.ascontiguousarray(rest_value.real.T)
    rest_im = np.ascontiguousarray(rest_value.imag.T)
    first_bias = np.zeros((count, len(first)))
    rest_bias = 0.0
    if biases is not None:
        first_bias = biases[0]
        if shape:
            index = np.meshgrid(*(np.arange(size) for size in shape), indexing="ij")
            rest_bias = sum(bias[:, grid.ravel()] for bias, grid in zip(biases[1:], index))
    minima = [np.full((count, len(points)), np.inf) for points in point_sets]
    for a, point in enumerate(first):
        shifted = target - point * matrix[:, 0]
        # Row by row rather than a matrix product, which keeps BLAS threads off a shared machine.
        cross = sum(shifted.real[:, k, None] * rest_re[k] + shifted.imag[:, k, None] * rest_im[k]
                    for k in range(rest_re.shape[0]))
        metric = (np.sum(np.abs(shifted) ** 2, axis=1)[:, None] - 2.0 * cross + rest_power
                  - penalty * abs(point) ** 2)
        if biases is not None:
            metric = metric + rest_bias + first_bias[:, a, None]
        minima[0][:, a] = metric.min(axis=1)
        grid = metric.reshape((count,) + shape)
        for s in range(1, len(point_sets)):
            others = tuple(axis for axis in range(1, len(point_sets)) if axis != s)
            minima[s] = np.minimum(minima[s], grid.min(axis=others) if others else grid)
    return minima


def normalized_points(code):
    from .constellation import k_mod
    return k_mod(code) * np.array([complex(a, b) for a, b in all_points(code)])


def point_bit_table(code):
    """Bits (points, 2c) of every point in the order of all_points()."""
    return np.array([point_bits(point, code) for point in all_points(code)], dtype=np.float64)


def split_priors(priors, qam, num_streams, count):
    """Per stream, float priors (count, 2c) from (count, bits) in record order."""
    priors = np.asarray(priors, dtype=np.float64).reshape(count, -1)
    sizes = [2 * int(qam[s]) for s in range(num_streams)]
    assert priors.shape[1] == sum(sizes), f"{priors.shape[1]} priors for a record of {sum(sizes)} LLRs"
    edges = np.cumsum([0] + sizes)
    return [priors[:, edges[s]:edges[s + 1]] for s in range(num_streams)]


def float_llrs(metric, bits, valid, scale, priors=None):
    """(D1 - D0) / scale per bit, less priors (n, 2c) when given, +-inf for an empty partition."""
    out = []
    for bit in range(bits.shape[-1]):
        one = valid & (bits[..., bit] == 1)
        zero = valid & (bits[..., bit] == 0)
        d1 = np.where(one, metric, np.inf).min(axis=1)
        d0 = np.where(zero, metric, np.inf).min(axis=1)
        value = np.where(one.any(axis=1) & zero.any(axis=1), (d1 - d0) / scale, 0.0)
        if priors is not None:
            value = value - priors[:, bit]
        value = np.where(~one.any(axis=1), np.inf, np.where(~zero.any(axis=1), -np.inf, value))
        out.append(value)
    return np.stack(out, axis=-1)


def float_system(h_n, y_n, lam_d):
    """P with the DRSD floor and b = H^H y, both padded to LAYERS, for the float64 models."""
    h_n = np.asarray(h_n, dtype=np.complex128)
    num_streams = h_n.shape[1]
    y = np.asarray(y_n, dtype=np.complex128)
    y = y.reshape(-1, y.shape[-1])
    p = np.eye(LAYERS, dtype=np.complex128)
    p[:num_streams, :num_streams] = np.conj(h_n.T) @ h_n + lam_d * np.eye(num_streams)
    b = np.zeros((y.shape[0], LAYERS), dtype=np.complex128)
    b[:, :num_streams] = y @ np.conj(h_n)
    return p, b


def float_forward(b, r, perm):
    """z of R^H z = b in the layer order perm."""
    z = np.zeros((b.shape[0], LAYERS), dtype=np.complex128)
    for i in range(LAYERS):
        z[:, i] = (b[:, perm[i]] - z[:, :i] @ np.conj(r[:i, i])) / r[i, i].real
    return z


def float_sic(z, r, x, levels_of, top, low, codes, scale, lam_d, slicing="unbiased"):
    """Metric (n, C) of the float64 SIC lanes.

    x (n, C, LAYERS) holds the fixed layers above top. The hard layers top down to low are sliced
    into x and levels_of.
    """
    for i in range(top, low - 1, -1):
        t = z[:, None, i] - x[:, :, i + 1:] @ r[i, i + 1:]
        diag = r[i, i].real
        unbiased = max(diag - lam_d / diag, 0.0) if slicing == "unbiased" else diag
        levels = 1 << codes[i]
        steps_re = np.zeros(t.shape)
        steps_im = np.zeros(t.shape)
        for v in range(-(levels - 2), levels - 1, 2):
            steps_re += t.real >= unbiased * scale[i] * v
            steps_im += t.imag >= unbiased * scale[i] * v
        levels_of[i] = np.stack([2 * steps_re - (levels - 1), 2 * steps_im - (levels - 1)],
                                axis=-1).astype(np.int64)
        x[:, :, i] = scale[i] * (levels_of[i][..., 0] + 1j * levels_of[i][..., 1])
    metric = np.zeros(x.shape[:2])
    for i in range(low, LAYERS):
        t = z[:, None, i] - x[:, :, i + 1:] @ r[i, i + 1:]
        metric += np.abs(t - r[i, i].real * x[:, :, i]) ** 2 - lam_d * np.abs(x[:, :, i]) ** 2
    return metric


def float_prior_terms(metric, levels_of, codes, perm, low, stream_priors, lam_d):
    """The metric with the prior terms of every layer of the whole hypothesis added."""
    for i in range(low, LAYERS):
        bits = level_bits(levels_of[i], codes[i])
        metric = metric + lam_d * np.einsum("ncb,nb->nc", bits, stream_priors[perm[i]])
    return metric


def float_detect(h_n, y_n, lam_d, qam, counter_hyp, order, slicing="unbiased", exhaustive=False,
                 details=False, full_set=False, rotation_orders=None, priors=None):
    """Float64 DRSD LLRs (..., bits) of the vectors y_n (..., rx) on one channel h_n (rx, N).

    slicing="biased" slices t_i / r_ii instead of the unbiased estimate. full_set=True takes all M
    points as candidates at 64-QAM too, and exhaustive=True also replaces the SIC by a search over
    all hard hypotheses. rotation_orders, one order per soft stream, replaces order in that rotation.
    priors (..., bits), in record order and natural units (L_A / (ls / 16)), makes the LLRs
    extrinsic. They change neither the candidates nor the hard decisions.
    """
    from .constellation import k_mod
    num_streams = np.shape(h_n)[1]
    lead = np.shape(y_n)[:-1]
    p, b = float_system(h_n, y_n, lam_d)
    count = b.shape[0]
    qam = [int(code) for code in qam]

    stream_priors = None if priors is None else split_priors(priors, qam, num_streams, count)
    llrs = []
    info = {"clamped": False, "flagged": False}
    for rot in range(num_streams):
        perm = layer_perm(order if rotation_orders is None else rotation_orders[rot], num_streams, rot)
        r, clamped, flagged = float_factor(p, perm, num_streams, lam_d)
        info["clamped"] |= clamped
        info["flagged"] |= flagged

        z = float_forward(b, r, perm)
        low = LAYERS - num_streams
        code = qam[rot]
        codes = [qam[perm[i]] if i >= low else 0 for i in range(LAYERS)]
        scale = [k_mod(codes[i]) if i >= low else 0.0 for i in range(LAYERS)]

        if exhaustive:
            layers = list(range(LAYERS - 1, low - 1, -1))
            sets = [normalized_points(qam[perm[i]]) for i in layers]
            columns = r[np.ix_(layers, layers)]
            biases = None
            if priors is not None:
                biases = [lam_d * stream_priors[perm[i]] @ point_bit_table(qam[perm[i]]).T for i in layers]
            metric = grid_minima(z[:, layers], columns, sets, lam_d, biases)[0]
            cands = np.broadcast_to(np.array(all_points(code)), (count, len(sets[0]), 2))
            valid = np.ones(metric.shape, dtype=bool)
        else:
            z3 = np.stack([z[:, 3].real, z[:, 3].imag], axis=-1)
            gain = np.full(count, r[3, 3].real * scale[3])
            if full_set:
                cands = np.broadcast_to(np.array(all_points(code)), (count, 1 << (2 * code), 2))
                valid = np.ones(cands.shape[:2], dtype=bool)
            else:
                cands, valid = candidate_sets(z3, gain, code, counter_hyp)

            # SIC lanes
            x = np.zeros((count, cands.shape[1], LAYERS), dtype=np.complex128)
            x[:, :, 3] = scale[3] * (cands[..., 0] + 1j * cands[..., 1])
            levels_of = {3: np.asarray(cands, dtype=np.int64)}
            metric = float_sic(z, r, x, levels_of, 2, low, codes, scale, lam_d, slicing)
            if priors is not None:
                metric = float_prior_terms(metric, levels_of, codes, perm, low, stream_priors, lam_d)
        soft = None if priors is None else stream_priors[rot]
        llrs.append(float_llrs(metric, level_bits(np.asarray(cands, dtype=np.int64), code), valid, lam_d, soft))
    out = np.concatenate(llrs, axis=-1).reshape(lead + (-1,))
    return (out, info) if details else out


def maxlog_exhaustive(h_n, y_n, lam, qam, priors=None):
    """Brute-force max-log LLRs (..., bits) over all transmit vectors, natural log.

    priors (..., bits), in record order and natural units, are added to every hypothesis for its
    bits that are 1, and the LLRs are then extrinsic (less each bit's own prior).
    """
    h_n = np.asarray(h_n, dtype=np.complex128)
    num_streams = h_n.shape[1]
    y = np.asarray(y_n, dtype=np.complex128)
    lead = y.shape[:-1]
    y = y.reshape(-1, y.shape[-1])
    sets = [normalized_points(int(qam[s])) for s in range(num_streams)]
    stream_priors = None
    biases = None
    if priors is not None:
        stream_priors = split_priors(priors, qam, num_streams, y.shape[0])
        biases = [lam * stream_priors[s] @ point_bit_table(int(qam[s])).T for s in range(num_streams)]
    minima = grid_minima(y, h_n, sets, 0.0, biases)
    llrs = []
    for s in range(num_streams):
        code = int(qam[s])
        bits = np.array([point_bits(point, code) for point in all_points(code)])
        for bit in range(2 * code):
            one = np.where(bits[:, bit] == 1, minima[s], np.inf).min(axis=1)
            zero = np.where(bits[:, bit] == 0, minima[s], np.inf).min(axis=1)
            own = 0.0 if priors is None else stream_priors[s][:, bit]
            llrs.append((one - zero) / lam - own)
    return np.stack(llrs, axis=-1).reshape(lead + (-1,))
