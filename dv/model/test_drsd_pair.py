import itertools

import numpy as np
import pytest

from gmd_model import channels, constellation, drsd, drsd_pair, packet, priors
from gmd_model.descriptor import LARGE, SMALL, Descriptor, descriptor_error
from gmd_model.formats import LLR_MAX, MODE_DRSD

CODE_MIXES = list(itertools.product((1, 2, 3), repeat=2))


def pair_link(name, build, streams, qam, num_sc, num_sym, snr_db, counter_hyp=1, llr_scale=16, rho=0.7,
              prior=0):
    link = channels.make_link(name, streams, streams, qam, num_sc, num_sym, snr_db, rho=rho)
    desc = Descriptor(pkt_id=0x5A, num_streams=streams, num_rx=streams, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, llr_scale=llr_scale, mode=MODE_DRSD, counter_hyp=counter_hyp, prior=prior,
                      pair=1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    y = np.zeros((num_sym, num_sc, build.num_rx, 2), dtype=np.int64)
    y[:, :, :streams] = link.y_port
    return link, desc, pre, y


def flat(pre, y, build):
    states = [drsd.unpack_state(*words, build.num_rx) for words in pre.words]
    num_sym, num_sc = y.shape[:2]
    return [states[sc] for _ in range(num_sym) for sc in range(num_sc)], y.reshape(num_sym * num_sc, build.num_rx, 2)


def layer_values(est_b, est_a, g_b=1000, g_a=1000, rho=(0, 0)):
    """(z_3, g_3, z_2, g_2, rho_23) for grid estimates of b and, with rho_23 = 0, of a."""
    return ((round(g_b * est_b[0]), round(g_b * est_b[1])), g_b, (round(g_a * est_a[0]), round(g_a * est_a[1])),
            g_a, rho)


def estimate_grid(step=2.5, reach=22.0):
    axis = np.arange(-reach, reach + step / 2, step)
    return [(float(a), float(b)) for a in axis for b in axis]


# LAYER ORDER
def test_pair_layer_order_is_the_table():
    order = [2, 0, 3, 1]
    o0, o1, o2, o3 = order
    assert drsd_pair.pair_layer_perm(order, 4, 0) == [o2, o1, o3, o0]
    assert drsd_pair.pair_layer_perm(order, 4, 1) == [o3, o0, o2, o1]
    order = [1, 2, 0]
    o0, o1, o2 = order
    assert drsd_pair.pair_layer_perm(order, 3, 0) == [3, o1, o2, o0]
    assert drsd_pair.pair_layer_perm(order, 3, 1) == [3, o0, o1, o2]
    assert drsd_pair.pair_layer_perm([1, 0], 2, 0) == [2, 3, 0, 1]
    assert drsd_pair.pair_layer_perm([1, 0, 3, 2], 2, 0) == [2, 3, 0, 1]


@pytest.mark.parametrize("rule", drsd_pair.RULES)
def test_every_stream_is_soft_in_some_rotation(rule):
    for streams in (2, 3, 4):
        for order in itertools.permutations(range(streams)):
            soft = drsd_pair.soft_rotation(streams, order, rule)
            assert sorted(soft) == list(range(streams))
            assert drsd_pair.pair_rotations(streams) <= drsd_pair.PAIR_ROTATIONS
            for rot in range(drsd_pair.pair_rotations(streams)):
                perm = drsd_pair.pair_layer_perm(order, streams, rot, rule)
                assert sorted(perm) == [0, 1, 2, 3]
                assert perm[:4 - streams] == list(range(streams, 4))


# CANDIDATE SETS
@pytest.mark.parametrize("code_b, code_a", CODE_MIXES)
@pytest.mark.parametrize("counter_hyp", [0, 1])
def test_candidate_set_sizes(code_b, code_a, counter_hyp):
    size_b, size_a = 4 ** code_b, 4 ** code_a
    base = min(8, size_b) * min(8, size_a)
    for est_b, est_a in itertools.product(estimate_grid(5.0), [(0.3, -0.2), (6.8, 2.1), (-19.0, 7.5)]):
        pairs, estimates = drsd_pair.candidate_pairs(layer_values(est_b, est_a, rho=(137, -401)), code_b, code_a,
                                                     counter_hyp)
        assert len(set(pairs)) == len(pairs)
        if code_b == code_a == 1:
            assert sorted(pairs) == sorted(itertools.product(drsd.all_points(1), drsd.all_points(1)))
            assert estimates == 0
            continue
        assert base <= len(pairs) <= (base + drsd_pair.MAX_COUNTER_HYP if counter_hyp else base) \
            <= drsd_pair.MAX_PAIR_CANDS
        assert min(8, size_b) <= estimates <= drsd_pair.PAIR_COND_EST
        if not counter_hyp:
            assert estimates == min(8, size_b)
            continue

        # every slot of both soft streams has both values
        for index, code in ((0, code_b), (1, code_a)):
            bits = np.array([drsd.point_bits(pair[index], code) for pair in pairs])
            assert np.all(bits.min(axis=0) == 0) and np.all(bits.max(axis=0) == 1)


def test_dr34_whole_column_of_b():
    """An estimate at (19, 0) takes the column I = 7 and leaves three counter-hypotheses of b."""
    pairs, estimates = drsd_pair.candidate_pairs(layer_values((19, 0), (19, 0)), 3, 3, 1)
    base = pairs[:64]
    assert sorted({x_b for x_b, _ in base}) == [(7, q) for q in (-7, -5, -3, -1, 1, 3, 5, 7)]
    assert sorted({x_a for _, x_a in base}) == [(7, q) for q in (-7, -5, -3, -1, 1, 3, 5, 7)]
    assert pairs[64:67] == [((-1, -1), (7, -1)), ((3, -1), (7, -1)), ((5, -1), (7, -1))]
    assert pairs[67:] == [((7, -1), (-1, -1)), ((7, -1), (3, -1)), ((7, -1), (5, -1))]
    assert len(pairs) == drsd_pair.MAX_PAIR_CANDS
    assert estimates == drsd_pair.PAIR_COND_EST


def test_dr34_counter_hypotheses_of_b_only():
    """With a near the origin, a 16-QAM a has every slot in the base set and adds nothing."""
    pairs, estimates = drsd_pair.candidate_pairs(layer_values((19, 0), (0.2, 0.1)), 3, 2, 1)
    assert len(pairs) == 64 + 3
    assert [x_b for x_b, _ in pairs[64:]] == [(-1, -1), (3, -1), (5, -1)]
    assert estimates == 8 + 3


def test_dr35_eleven_conditional_estimates():
    """(7.5, 4) keeps I in {5, 7} and Q in {1, 3, 5, 7}: slots I0, I1 and Q0 have one value."""
    pairs, estimates = drsd_pair.candidate_pairs(layer_values((7.5, 4), (0.2, 0.1), rho=(310, -95)), 3, 3, 1)
    base_b = sorted({x_b for x_b, _ in pairs[:64]})
    assert base_b == [(i, q) for i in (5, 7) for q in (1, 3, 5, 7)]
    counter_b = [x_b for x_b, _ in pairs[64:] if x_b not in base_b]
    assert len(counter_b) == 3 and len(set(counter_b)) == 3
    assert estimates == drsd_pair.PAIR_COND_EST


def test_ranking_for_zero_gain_goes_by_point_index():
    pairs, _ = drsd_pair.candidate_pairs(((12345, -999), 0, (77, 5), 0, (0, 0)), 3, 2, 0)
    assert [x_b for x_b, _ in pairs[::8]] == drsd.all_points(3)[:8]
    assert [x_a for _, x_a in pairs[:8]] == drsd.all_points(2)[:8]


@pytest.mark.parametrize("code_b, code_a", CODE_MIXES)
@pytest.mark.parametrize("counter_hyp", [0, 1])
def test_batch_candidates_are_the_brute_force_sets(code_b, code_a, counter_hyp):
    rng = np.random.default_rng(97 + 10 * code_b + code_a + 100 * counter_hyp)
    grid = estimate_grid()
    count = len(grid)
    g3 = rng.integers(0, 3000, count)
    g2 = rng.integers(0, 3000, count)
    g3[:5] = 0
    g2[5:10] = 0
    z3 = np.round(np.array(grid) * g3[:, None]).astype(np.int64) + rng.integers(-3, 4, (count, 2))
    z2 = rng.integers(-30000, 30000, (count, 2))
    rho = rng.integers(-4000, 4000, (count, 2))
    x_b, x_a, valid, estimates = drsd_pair.pair_sets(z3, g3, z2, g2, rho, code_b, code_a, counter_hyp)
    for n in range(count):
        layers = (tuple(z3[n]), int(g3[n]), tuple(z2[n]), int(g2[n]), tuple(rho[n]))
        expected, needed = drsd_pair.candidate_pairs(layers, code_b, code_a, counter_hyp)
        got = {(tuple(b), tuple(a)) for b, a, ok in zip(x_b[n].tolist(), x_a[n].tolist(), valid[n]) if ok}
        assert got == set(expected), f"estimate {grid[n]}"
        assert estimates[n] == needed


# DETECTION
CASES = [(LARGE, 4, [3, 2, 1, 3], 1, 40), (SMALL, 4, [3] * 4, 0, 16), (SMALL, 3, [3, 3, 1], 1, 7),
         (SMALL, 3, [2, 1, 2], 0, 16), (SMALL, 2, [1, 3], 1, 255), (LARGE, 2, [1, 1], 0, 16)]


@pytest.mark.parametrize("build, streams, qam, counter_hyp, llr_scale", CASES)
def test_batch_is_the_vector_model(build, streams, qam, counter_hyp, llr_scale):
    link, desc, pre, y = pair_link(f"pair batch {streams} {qam}", build, streams, qam, 8, 3, 24.0, counter_hyp,
                                   llr_scale, prior=1)
    states, vectors = flat(pre, y, build)
    records = priors.random_priors(f"pair batch {streams} {qam}", (len(states), desc.rec_llrs()))
    for prior_records in (None, records):
        batch = drsd_pair.detect_pair_batch(states, vectors, desc, prior_records)
        for n in range(len(states)):
            prior = None if prior_records is None else list(prior_records[n])
            assert list(batch[n]) == drsd_pair.detect_pair(states[n], vectors[n], desc, prior)


@pytest.mark.parametrize("streams, qam", [(4, [2, 3, 1, 2]), (3, [3, 3, 3])])
def test_pair_lanes_are_the_one_stream_lanes(streams, qam):
    """A pair whose x_a is the slicer's decision is the one-stream lane of x_b, and every lane is the
    one-stream lane with its levels forced."""
    link, desc, pre, y = pair_link(f"pair lanes {streams}", SMALL, streams, qam, 6, 2, 22.0)
    states, vectors = flat(pre, y, SMALL)
    matched = 0
    for n in range(len(states)):
        for coef in drsd_pair.front_pair(states[n], vectors[n], desc.qam, streams):
            pairs, _ = drsd_pair.candidate_pairs(coef, coef["layer_qam"][3], coef["layer_qam"][2], 1)
            for x_b, x_a in pairs:
                metric, levels = drsd_pair.pair_lane(coef, x_b, x_a)
                assert drsd.lane(coef, x_b, hard=levels)[0] == metric
                one_metric, one_levels = drsd.lane(coef, x_b)
                if tuple(one_levels[2]) == tuple(x_a):
                    matched += 1
                    assert (one_metric, [tuple(v) for v in one_levels]) == (metric, [tuple(v) for v in levels])
    assert matched > 0


@pytest.mark.parametrize("build, streams, qam, counter_hyp, llr_scale", CASES)
def test_zero_priors_give_the_plain_records(build, streams, qam, counter_hyp, llr_scale):
    link, desc, pre, y = pair_link(f"pair zero {streams} {qam}", build, streams, qam, 10, 3, 20.0, counter_hyp,
                                   llr_scale, prior=1)
    states, vectors = flat(pre, y, build)
    zero = np.zeros((len(states), desc.rec_llrs()), dtype=np.int64)
    plain = drsd_pair.detect_pair_batch(states, vectors, desc)
    assert np.array_equal(drsd_pair.detect_pair_batch(states, vectors, desc, zero), plain)
    for n in range(0, len(states), 7):
        assert drsd_pair.detect_pair(states[n], vectors[n], desc, [0] * desc.rec_llrs()) == list(plain[n])


@pytest.mark.parametrize("with_priors", [False, True])
def test_empty_partition_gets_full_scale_without_counter_hypotheses(with_priors):
    link, desc, pre, y = pair_link("pair empty partition", SMALL, 4, [3, 3, 2, 3], 12, 3, 30.0, counter_hyp=0,
                                   prior=int(with_priors))
    states, vectors = flat(pre, y, SMALL)
    records = priors.random_priors("pair empty partition", (len(states), desc.rec_llrs())) if with_priors else None
    empty = 0
    for n in range(len(states)):
        prior = None if records is None else list(records[n])
        llrs, rotations = drsd_pair.detect_pair(states[n], vectors[n], desc, prior, details=True)
        offsets = np.cumsum([0] + [2 * int(desc.qam[s]) for s in range(4)])
        soft = {}
        for rot in range(2):
            perm = states[n]["rots"][rot]["perm"]
            for layer, index in ((3, 0), (2, 1)):
                soft.setdefault(perm[layer], (rot, index))
        for stream, (rot, index) in soft.items():
            code = int(desc.qam[stream])
            bits = np.array([drsd.point_bits(pair[index], code) for pair in rotations[rot]["pairs"]])
            for slot in range(2 * code):
                values = set(bits[:, slot])
                if len(values) == 1:
                    empty += 1
                    expected = LLR_MAX if values == {0} else -LLR_MAX
                    assert llrs[offsets[stream] + slot] == expected
    assert empty > 0


def test_three_streams_take_each_stream_from_its_first_soft_rotation():
    link, desc, pre, y = pair_link("pair three streams", SMALL, 3, [2, 3, 1], 4, 2, 18.0)
    states, vectors = flat(pre, y, SMALL)
    for n in range(len(states)):
        llrs, rotations = drsd_pair.detect_pair(states[n], vectors[n], desc, details=True)
        perm0, perm1 = states[n]["rots"][0]["perm"], states[n]["rots"][1]["perm"]
        assert perm1[3] == perm0[2]
        c = perm1[2]
        offsets = np.cumsum([0] + [2 * int(desc.qam[s]) for s in range(3)])
        for stream, rot in ((perm0[3], 0), (perm0[2], 0), (c, 1)):
            assert llrs[offsets[stream]:offsets[stream + 1]] == rotations[rot]["llrs"][stream]


# PREPROCESSING
@pytest.mark.parametrize("build, streams", [(SMALL, 2), (SMALL, 3), (LARGE, 4)])
def test_pair_state_holds_the_pair_rotations_only(build, streams):
    link, desc, pre, y = pair_link(f"pair state {streams}", build, streams, [2] * streams, 6, 1, 25.0)
    one = Descriptor(**dict(vars(desc), pair=0))
    plain = packet.preprocess(one, link.noise_port, link.h_port, build)
    made = drsd_pair.pair_rotations(streams)
    for sc in range(6):
        state = drsd.unpack_state(*pre.words[sc], build.num_rx)
        order = pre.post["order"][sc]
        for rot in range(drsd.ROTATIONS):
            block = drsd.rot_state_bits(state["rots"][rot])
            if rot >= made:
                assert block == 0
                continue
            assert state["rots"][rot]["perm"] == drsd_pair.pair_layer_perm(order, streams, rot)
            lambda_d = pre.chol[sc]["lambda_d"]
            raise_by = lambda_d - int(pre.ingest["lambda"][sc])
            chol = drsd.factor_rotation(pre.gram[sc, :4, :4], state["rots"][rot]["perm"], streams, lambda_d, raise_by)
            assert chol["r_diag"] == state["rots"][rot]["r_diag"]
        plain_state = drsd.unpack_state(*plain.words[sc], build.num_rx)
        for name in ("hw_mant", "hw_exp", "e", "lambda_d", "lambda_inv"):
            assert state[name] == plain_state[name]


# DESCRIPTOR
def test_pair_bit_and_refusals():
    desc = Descriptor(pkt_id=3, num_streams=3, num_rx=4, qam=[3, 2, 1], num_sc=8, num_sym=2, mode=MODE_DRSD, pair=1)
    desc0, desc1, desc2 = desc.words()
    assert desc0 >> 13 & 1 == 1
    assert Descriptor.from_words(desc0, desc1, desc2).pair == 1
    assert Descriptor.from_words(desc0 & ~(1 << 13), desc1, desc2).pair == 0
    assert not descriptor_error(desc, SMALL)
    assert descriptor_error(Descriptor(**dict(vars(desc), mode=0)), SMALL)
    assert descriptor_error(Descriptor(**dict(vars(desc), num_streams=1)), SMALL)
    assert not descriptor_error(Descriptor(**dict(vars(desc), num_streams=2)), SMALL)
    assert descriptor_error(Descriptor(**dict(vars(desc), num_streams=5, num_rx=8, qam=[1] * 5)), LARGE)
    assert descriptor_error(Descriptor(**dict(vars(desc), qam=[4, 2, 1])), SMALL)
    repass = Descriptor(pkt_id=9, num_streams=0, num_rx=0, qam=[], num_sc=0, num_sym=2, mode=MODE_DRSD, repass=1,
                        pair=1)
    assert not descriptor_error(repass, SMALL)


# FLOAT64 MODEL
@pytest.mark.parametrize("code_b, code_a", CODE_MIXES)
@pytest.mark.parametrize("with_priors", [False, True])
def test_full_pair_set_at_two_streams_is_maxlog(code_b, code_a, with_priors):
    rng = channels.generator(f"pair invariant {code_b} {code_a} {with_priors}")
    qam = [code_b, code_a]
    checked = 0
    for rho, snr_db in [(0.0, 10.0), (0.7, 25.0), (0.7, 50.0), (0.95, 30.0)]:
        h = channels.channel_matrices(rng, 1, 3, 2, rho)[0]
        x = np.stack([constellation.random_symbols(rng, qam[s], (8,))[0] for s in range(2)], -1)
        lam = 2 / 10 ** (snr_db / 10)
        y = x @ h.T + channels.complex_normal(rng, (8, 3), lam)
        p = np.conj(h.T) @ h + lam * np.eye(2)
        lam_d = drsd.float_floor(np.diagonal(p), lam, 2)
        prior = rng.normal(0.0, 3.0, (8, 2 * (code_b + code_a))) if with_priors else None
        llrs, info = drsd_pair.float_detect_pair(h, y, lam_d, qam, 1, drsd.float_order(h, lam), full_set=True,
                                                 priors=prior, details=True)
        if info["clamped"]:
            continue
        exact = drsd.maxlog_exhaustive(h, y, lam_d, qam, prior)
        scale = (np.sum(np.abs(y) ** 2, axis=1) + 2.0 * np.sum(np.abs(h) ** 2)) / lam_d
        assert np.all(np.abs(llrs - exact) <= 1e-10 * scale[:, None])
        checked += 1
    assert checked >= 3


def test_float_model_follows_the_bit_true_model():
    """Same candidate rule on float estimates: the signs agree and the LLRs stay close."""
    from gmd_model import drsd_study as study
    for streams, qam in ((4, [2, 2, 2, 2]), (3, [3, 1, 3]), (2, [3, 2])):
        link, desc, pre, y = pair_link(f"pair float {streams}", SMALL, streams, qam, 10, 4, 26.0, llr_scale=16)
        fixed, _ = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
        agree = total = 0
        for sc in range(10):
            h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
            modelled = study.quantized(drsd_pair.float_detect_pair(h_n, y_n, lam_d, desc.qam, 1,
                                                                   drsd.float_order(h_n, lam)))
            agree += int(study.same_sign(fixed[:, sc], modelled).sum())
            total += modelled.size
        assert agree >= 0.99 * total, f"{streams} streams: {total - agree} of {total} signs differ"
