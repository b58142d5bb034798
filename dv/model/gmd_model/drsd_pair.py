import numpy as np

from . import drsd
from .drsd import (E_W, LAYERS, MAX_CODE, PAIR_INDEX, SUB_W, all_points, coefficients,
                   matched_filter, point_bits, rnd, sat, slice_axis)
from .formats import saturate, shift_round

# SHAPE
PAIR_ROTATIONS = 2
PAIR_BASE = 8  # nearest points of each soft stream in the base set
MAX_PAIR_CANDS = 70
MAX_COUNTER_HYP = 6
PAIR_COND_EST = 11
QPSK = 1

# PAIRING RULES
# Names of the streams as V-BLAST positions, then the soft pair of every rotation by name,
# the stream of layer 3 first.
NAMES = {
    "SW": {4: {"b": 0, "a": 3, "d": 1, "c": 2}, 3: {"b": 0, "a": 2, "c": 1}, 2: {"b": 0, "a": 1}},
    "NB": {4: {"b": 0, "a": 1, "d": 2, "c": 3}, 3: {"b": 0, "a": 1, "c": 2}, 2: {"b": 0, "a": 1}},
}
PAIRS_BY_NAME = {4: (("b", "a"), ("d", "c")), 3: (("b", "a"), ("a", "c")), 2: (("b", "a"),)}
RULES = ("SW", "SW weak first", "NB", "NB weak first")
PAIR_RULE = "SW"  # the numerics study's choice


def rule_pairs(num_streams, rule=PAIR_RULE):
    """Soft pair of every rotation as V-BLAST positions, the layer 3 stream first."""
    grouping, _, order = rule.partition(" ")
    names = NAMES[grouping][num_streams]
    pairs = [(names[first], names[second]) for first, second in PAIRS_BY_NAME[num_streams]]
    if order == "weak first":
        pairs = [(second, first) for first, second in pairs]
    return pairs


def pair_rotations(num_streams):
    return len(PAIRS_BY_NAME[num_streams])


# LAYER ORDER
def pair_layer_perm(order, num_streams, rot, rule=PAIR_RULE):
    """Stream of every layer of pair rotation rot, layer 0 first."""
    used = [int(k) for k in order if int(k) < num_streams]
    layer3, layer2 = (used[position] for position in rule_pairs(num_streams, rule)[rot])
    hard = [k for k in used if k not in (layer3, layer2)]
    unused = list(range(num_streams, LAYERS))
    return unused + hard[::-1] + [layer2, layer3]


def soft_rotation(num_streams, order, rule=PAIR_RULE):
    """Per stream, the first rotation in which it is soft and its layer there."""
    out = {}
    for rot in range(pair_rotations(num_streams)):
        perm = pair_layer_perm(order, num_streams, rot, rule)
        for layer in (3, 2):
            out.setdefault(perm[layer], (rot, layer))
    return out


# PERMUTED CHOLESKY
def perm_chol(p, lam, num_streams, order, ill_shift, pair=True):
    return drsd.perm_chol(p, lam, num_streams, order, ill_shift, pair=pair)


# CANDIDATES
def ranking(estimate, gain, code):
    """Point indices of a constellation by the DRSD key, smallest first."""
    points = all_points(code)
    est_re, est_im = estimate

    def key(n):
        off_re = est_re - gain * points[n][0]
        off_im = est_im - gain * points[n][1]
        return off_re * off_re + off_im * off_im, abs(off_re), n

    return sorted(range(len(points)), key=key)


def conditional(z2, rho23, point):
    """t_2 of layer 2 with x_b on layer 3."""
    rho_re, rho_im = rho23
    x_re, x_im = point
    return z2[0] - (rho_re * x_re - rho_im * x_im), z2[1] - (rho_re * x_im + rho_im * x_re)


def layer_values(layers):
    if isinstance(layers, dict):
        return layers["z"][3], layers["g"][3], layers["z"][2], layers["g"][2], layers["rho"][PAIR_INDEX[(2, 3)]]
    return layers


def candidate_pairs(layers, code_b, code_a, counter_hyp):
    """Candidate pairs (x_b, x_a) of a rotation and the number of conditional estimates of a it needs.

    layers is a rotation's coefficients or the tuple (z_3, g_3, z_2, g_2, rho_23). Every point of
    both soft streams is ranked by brute force on the exact key.
    """
    z3, g3, z2, g2, rho23 = layer_values(layers)
    points_b = all_points(code_b)
    points_a = all_points(code_a)
    if code_b == QPSK and code_a == QPSK:
        return [(x_b, x_a) for x_b in points_b for x_a in points_a], 0

    rank_b = ranking(z3, g3, code_b)
    base_b = [points_b[n] for n in rank_b[:min(PAIR_BASE, len(points_b))]]

    def rank_a(x_b):
        return [points_a[n] for n in ranking(conditional(z2, rho23, x_b), g2, code_a)]

    pairs = [(x_b, x_a) for x_b in base_b for x_a in rank_a(x_b)[:min(PAIR_BASE, len(points_a))]]
    estimates = len(base_b)
    if not counter_hyp:
        return pairs, estimates

    # counter-hypotheses of b
    extra = []
    named = []
    for slot in range(2 * code_b):
        values = {point_bits(x_b, code_b)[slot] for x_b, _ in pairs}
        if len(values) != 1:
            continue
        value = values.pop()
        other = next(points_b[n] for n in rank_b if point_bits(points_b[n], code_b)[slot] != value)
        if other not in named:
            named.append(other)
        extra.append((other, rank_a(other)[0]))
    estimates += len(named)

    # counter-hypotheses of a
    first = rank_a(base_b[0])
    for slot in range(2 * code_a):
        values = {point_bits(x_a, code_a)[slot] for _, x_a in pairs}
        if len(values) != 1:
            continue
        value = values.pop()
        extra.append((base_b[0], next(x_a for x_a in first if point_bits(x_a, code_a)[slot] != value)))

    for pair in extra:
        if pair not in pairs:
            pairs.append(pair)
    return pairs, estimates


# SIC LANES
def pair_lane(rot, x_b, x_a):
    """D and the levels of one lane, x_b on layer 3 and x_a on layer 2."""
    x = [(0, 0)] * LAYERS
    x[3] = tuple(x_b)
    x[2] = tuple(x_a)
    metric = 0
    for i in range(LAYERS - 1, -1, -1):
        if not rot["layer_used"][i]:
            continue
        t_re, t_im = rot["z"][i]
        for j in range(i + 1, LAYERS):
            rho_re, rho_im = rot["rho"][PAIR_INDEX[(i, j)]]
            level_re, level_im = x[j]
            t_re -= rho_re * level_re - rho_im * level_im
            t_im -= rho_re * level_im + rho_im * level_re
        if i < 2:
            code = rot["layer_qam"][i]
            x[i] = (slice_axis(t_re, rot["s"][i], code), slice_axis(t_im, rot["s"][i], code))
        err_re = sat(t_re - rot["g"][i] * x[i][0], E_W)
        err_im = sat(t_im - rot["g"][i] * x[i][1], E_W)
        metric += rnd(err_re * err_re + err_im * err_im, 12) - rot["mu"][i] * (x[i][0] ** 2 + x[i][1] ** 2)
    return metric, x


# FRONT END
def front_pair(state, y, qam, num_streams):
    b = matched_filter(state, y, num_streams)
    out = []
    for rot in range(pair_rotations(num_streams)):
        coef = coefficients(state, rot, qam, num_streams)
        out.append(dict(coef, b=b, z=drsd.forward(b, coef)[0]))
    return out


# DETECTION
def rotation_detail(coef, desc_like, lambda_inv, terms=None, values=None):
    """Pairs, D or D' per pair, estimates and the LLRs of both soft streams of one rotation."""
    perm = coef["perm"]
    code_b, code_a = coef["layer_qam"][3], coef["layer_qam"][2]
    pairs, estimates = candidate_pairs(coef, code_b, code_a, desc_like.counter_hyp)
    lanes = [pair_lane(coef, x_b, x_a) for x_b, x_a in pairs]
    if terms is None:
        metrics = [metric for metric, _ in lanes]
        prior_b = prior_a = None
    else:
        tables = drsd.prior_tables(coef, terms)
        metrics = [drsd.prior_metric(metric, x, tables, coef["layer_qam"]) for metric, x in lanes]
        prior_b, prior_a = values[perm[3]], values[perm[2]]
    llr_b = drsd.rotation_llrs(coef, [x_b for x_b, _ in pairs], metrics, code_b, lambda_inv,
                               desc_like.llr_scale, prior_b)
    llr_a = drsd.rotation_llrs(coef, [x_a for _, x_a in pairs], metrics, code_a, lambda_inv,
                               desc_like.llr_scale, prior_a)
    return {"pairs": pairs, "metrics": metrics, "estimates": estimates, "llrs": {perm[3]: llr_b, perm[2]: llr_a}}


def detect_pair(state, y, desc_like, priors=None, details=False):
    """LLRs of one vector in record order, as drsd.detect() but with two soft streams per rotation."""
    qam = desc_like.qam
    num_streams = desc_like.num_streams
    terms = values = None
    if priors is not None:
        values = drsd.stream_priors(priors, qam, num_streams)
        factor = drsd.prior_factor(state["lambda_d"], desc_like.llr_scale)
        terms = [[drsd.prior_term(v, factor) for v in stream] for stream in values]
    rotations = [rotation_detail(coef, desc_like, state["lambda_inv"], terms, values)
                 for coef in front_pair(state, y, qam, num_streams)]

    # Each stream keeps the LLRs of the first rotation in which it is soft.
    llrs = []
    for stream in range(num_streams):
        llrs += next(rot["llrs"][stream] for rot in rotations if stream in rot["llrs"])
    return (llrs, rotations) if details else llrs


# BATCH CANDIDATES
def key_ranking(estimate, gain, points):
    """Ranking (..., M) of points (M, 2) for estimates (..., 2) and gains (...), ints or floats."""
    offset = estimate[..., None, :] - gain[..., None, None] * points
    square = offset[..., 0] ** 2 + offset[..., 1] ** 2
    index = np.broadcast_to(np.arange(len(points)), square.shape)
    return np.lexsort((index, np.abs(offset[..., 0]), square), axis=-1)


def batch_conditional(z2, rho23, x_b):
    """t_2 (..., 2) for levels x_b (..., 2), z2 and rho23 (n, 2) broadcast over the middle axes."""
    shape = (z2.shape[0],) + (1,) * (x_b.ndim - 2)
    z2 = z2.reshape(shape + (2,))
    rho23 = rho23.reshape(shape + (2,))
    t_re = z2[..., 0] - (rho23[..., 0] * x_b[..., 0] - rho23[..., 1] * x_b[..., 1])
    t_im = z2[..., 1] - (rho23[..., 0] * x_b[..., 1] + rho23[..., 1] * x_b[..., 0])
    return np.stack([t_re, t_im], axis=-1)


def first_other(ranked_bits, value, slot):
    """Position in each ranking (n,) of the first point whose slot differs from value (n,)."""
    return np.argmax(ranked_bits[..., slot] != value[:, None], axis=1)


def pair_sets(z3, g3, z2, g2, rho23, code_b, code_a, counter_hyp, full_set=False):
    """Candidate pairs of a batch: x_b and x_a (n, C, 2), valid flags (n, C), estimates (n,).

    Works on integers and on floats alike. Repeated pairs stay in the set, which leaves the
    partition minima unchanged.
    """
    count = z3.shape[0]
    points_b = np.array(all_points(code_b), dtype=np.int64)
    points_a = np.array(all_points(code_a), dtype=np.int64)
    size_b, size_a = len(points_b), len(points_a)
    if full_set or (code_b == QPSK and code_a == QPSK):
        x_b = np.repeat(points_b, size_a, axis=0)
        x_a = np.tile(points_a, (size_b, 1))
        shape = (count, size_b * size_a, 2)
        return (np.broadcast_to(x_b, shape), np.broadcast_to(x_a, shape), np.ones(shape[:2], dtype=bool),
                np.zeros(count, dtype=np.int64))

    # base set
    rank_b = key_ranking(z3, g3, points_b)
    base_count = min(PAIR_BASE, size_b)
    keep_a = min(PAIR_BASE, size_a)
    base_b = points_b[rank_b[:, :base_count]]
    rank_a = key_ranking(batch_conditional(z2, rho23, base_b), g2[:, None], points_a)
    x_b = np.repeat(base_b, keep_a, axis=1)
    x_a = points_a[rank_a[:, :, :keep_a]].reshape(count, base_count * keep_a, 2)
    valid = np.ones((count, base_count * keep_a), dtype=bool)
    estimates = np.full(count, base_count, dtype=np.int64)
    if not counter_hyp:
        return x_b, x_a, valid, estimates

    rows = np.arange(count)
    bits_b = np.array([point_bits(point, code_b) for point in points_b], dtype=np.int64)
    bits_a = np.array([point_bits(point, code_a) for point in points_a], dtype=np.int64)
    extra_b, extra_a, extra_valid = [], [], []

    # counter-hypotheses of b
    ranked_b = bits_b[rank_b]
    chosen = np.full((count, 2 * code_b), -1, dtype=np.int64)
    for slot in range(2 * code_b):
        value = ranked_b[:, 0, slot]
        same = np.all(ranked_b[:, :base_count, slot] == value[:, None], axis=1)
        other = rank_b[rows, first_other(ranked_b, value, slot)]
        point = points_b[other]
        best = key_ranking(batch_conditional(z2, rho23, point[:, None]), g2[:, None], points_a)[:, 0, 0]
        extra_b.append(point)
        extra_a.append(points_a[best])
        extra_valid.append(same)
        chosen[:, slot] = np.where(same, other, -1)
    ordered = np.sort(chosen, axis=1)
    distinct = (ordered >= 0) & np.concatenate([np.ones((count, 1), dtype=bool), ordered[:, 1:] != ordered[:, :-1]],
                                               axis=1)
    estimates = estimates + distinct.sum(axis=1)

    # counter-hypotheses of a
    base_bits = bits_a[rank_a[:, :, :keep_a]].reshape(count, base_count * keep_a, 2 * code_a)
    ranked_a = bits_a[rank_a[:, 0]]
    for slot in range(2 * code_a):
        value = base_bits[:, 0, slot]
        same = np.all(base_bits[..., slot] == value[:, None], axis=1)
        other = rank_a[rows, 0, first_other(ranked_a, value, slot)]
        extra_b.append(base_b[:, 0])
        extra_a.append(points_a[other])
        extra_valid.append(same)

    return (np.concatenate([x_b, np.stack(extra_b, axis=1)], axis=1),
            np.concatenate([x_a, np.stack(extra_a, axis=1)], axis=1),
            np.concatenate([valid, np.stack(extra_valid, axis=1)], axis=1), estimates)


# BATCH DETECTION
def detect_pair_batch(states, y, desc_like, priors=None):
    """LLRs (n, bits) of n vectors in pair mode, bit for bit the same as detect_pair().

    states[n] are unpack_state() dicts or (word0, word1) pairs, y int64 (n, NUM_RX, 2), priors
    None or int64 (n, bits) prior records, as for drsd.detect_batch().
    """
    num_streams = desc_like.num_streams
    qam = [int(code) for code in desc_like.qam]
    y = np.asarray(y, dtype=np.int64)
    tab = drsd.state_tables(states, qam, num_streams, y.shape[1])
    count = y.shape[0]
    low = LAYERS - num_streams
    terms = values = None
    if priors is not None:
        terms, values = drsd.batch_prior_terms(priors, tab["lambda_d"], qam, num_streams, desc_like.llr_scale)

    # matched filter
    hw = tab["hw"]
    acc_re = (hw[..., 0] * y[:, None, :, 0] - hw[..., 1] * y[:, None, :, 1]).sum(axis=-1)
    acc_im = (hw[..., 0] * y[:, None, :, 1] + hw[..., 1] * y[:, None, :, 0]).sum(axis=-1)
    shift = 12 - drsd.SUB_GUARD - tab["e"][:, None] - tab["hw_exp"]
    b = np.stack([saturate(shift_round(acc_re, shift), SUB_W), saturate(shift_round(acc_im, shift), SUB_W)],
                 axis=-1)

    out = np.zeros((count, LAYERS, 2 * MAX_CODE), dtype=np.int64)
    done = np.zeros((count, LAYERS), dtype=bool)
    for rot in range(pair_rotations(num_streams)):
        perm = tab["perm"][:, rot]
        z = drsd.batch_forward(b, perm, tab["r_sub"][:, rot], tab["r_inv"][:, rot, :, 0], tab["r_inv"][:, rot, :, 1])
        codes = tab["codes"][:, rot]

        # Vectors whose soft pair has other constellations take their own candidate sets.
        for code_b, code_a in sorted({(int(c[3]), int(c[2])) for c in codes}):
            group = np.flatnonzero((codes[:, 3] == code_b) & (codes[:, 2] == code_a))
            sub = {name: table[group] for name, table in tab.items()}
            zg = z[group]
            x_b, x_a, valid, _ = pair_sets(zg[:, 3], sub["g"][:, rot, 3], zg[:, 2], sub["g"][:, rot, 2],
                                           sub["rho"][:, rot, PAIR_INDEX[(2, 3)]], code_b, code_a,
                                           desc_like.counter_hyp)
            width = x_b.shape[1]
            x = np.zeros((len(group), width, LAYERS, 2), dtype=np.int64)
            x[:, :, 3] = x_b
            x[:, :, 2] = x_a
            metric = drsd.batch_lanes(sub, rot, zg, x, low, 2)
            if terms is not None:
                used = perm[group] < num_streams
                metric = metric + drsd.batch_prior_sum(terms[group], perm[group], codes[group], x, used)

            # minimum tracker, first rotation of each stream only
            rows = np.arange(len(group))
            for layer, levels, code in ((3, x_b, code_b), (2, x_a, code_a)):
                stream = perm[group, layer]
                soft = None if values is None else values[group, stream, :2 * code]
                llrs = drsd.partition_llrs(metric, drsd.level_bits(levels, code), valid,
                                           sub["lambda_inv"][:, 0], sub["lambda_inv"][:, 1], desc_like.llr_scale,
                                           soft)
                fresh = ~done[group, stream]
                out[group[fresh], stream[fresh], :2 * code] = llrs[fresh]
        for layer in (3, 2):
            done[np.arange(count), perm[:, layer]] = True
    return np.concatenate([out[:, s, :2 * qam[s]] for s in range(num_streams)], axis=-1)


# FLOAT64 MODEL
def float_detect_pair(h_n, y_n, lam_d, qam, counter_hyp, order, rule=PAIR_RULE, full_set=False, priors=None,
                      details=False):
    """Float64 pair DRSD LLRs (..., bits) of the vectors y_n (..., rx) on one channel h_n (rx, N).

    The candidate pairs follow the rule of the bit-true model on float estimates. full_set=True
    takes all M_b M_a pairs. priors (..., bits), in record order and natural units, make the LLRs
    extrinsic and change neither the candidates nor the hard decisions.
    """
    from .constellation import k_mod
    num_streams = np.shape(h_n)[1]
    lead = np.shape(y_n)[:-1]
    p, b = drsd.float_system(h_n, y_n, lam_d)
    count = b.shape[0]
    qam = [int(code) for code in qam]
    low = LAYERS - num_streams
    stream_priors = None if priors is None else drsd.split_priors(priors, qam, num_streams, count)

    llrs = {}
    info = {"clamped": False, "flagged": False}
    for rot in range(pair_rotations(num_streams)):
        perm = pair_layer_perm(order, num_streams, rot, rule)
        r, clamped, flagged = drsd.float_factor(p, perm, num_streams, lam_d)
        info["clamped"] |= clamped
        info["flagged"] |= flagged

        z = drsd.float_forward(b, r, perm)
        codes = [qam[perm[i]] if i >= low else 0 for i in range(LAYERS)]
        scale = [k_mod(code) if code else 0.0 for code in codes]

        # candidate pairs
        code_b, code_a = codes[3], codes[2]
        rho = scale[3] * r[2, 3]
        x_b, x_a, valid, _ = pair_sets(np.stack([z[:, 3].real, z[:, 3].imag], axis=-1),
                                       np.full(count, r[3, 3].real * scale[3]),
                                       np.stack([z[:, 2].real, z[:, 2].imag], axis=-1),
                                       np.full(count, r[2, 2].real * scale[2]),
                                       np.tile([rho.real, rho.imag], (count, 1)), code_b, code_a, counter_hyp,
                                       full_set)

        # SIC lanes
        x = np.zeros((count, x_b.shape[1], LAYERS), dtype=np.complex128)
        x[:, :, 3] = scale[3] * (x_b[..., 0] + 1j * x_b[..., 1])
        x[:, :, 2] = scale[2] * (x_a[..., 0] + 1j * x_a[..., 1])
        levels_of = {3: np.asarray(x_b, dtype=np.int64), 2: np.asarray(x_a, dtype=np.int64)}
        metric = drsd.float_sic(z, r, x, levels_of, 1, low, codes, scale, lam_d)
        if priors is not None:
            metric = drsd.float_prior_terms(metric, levels_of, codes, perm, low, stream_priors, lam_d)

        # minimum tracker, first rotation of each stream only
        for layer in (3, 2):
            stream = perm[layer]
            if stream in llrs:
                continue
            soft = None if priors is None else stream_priors[stream]
            llrs[stream] = drsd.float_llrs(metric, drsd.level_bits(levels_of[layer], codes[layer]), valid, lam_d,
                                           soft)
    out = np.concatenate([llrs[s] for s in range(num_streams)], axis=-1).reshape(lead + (-1,))
    return (out, info) if details else out
