import itertools
from fractions import Fraction

import numpy as np
import pytest

from gmd_model import channels, constellation, drsd, packet, priors, record
from gmd_model import drsd_study as study
from gmd_model.descriptor import LARGE, SMALL, Descriptor, descriptor_error
from gmd_model.formats import IQ_FRAC, LLR_MAX


def drsd_link(name, build, streams, rx, qam, num_sc, num_sym, snr_db, counter_hyp=1, llr_scale=16, rho=0.7):
    link = channels.make_link(name, rx, streams, qam, num_sc, num_sym, snr_db, rho=rho)
    desc = Descriptor(pkt_id=0x33, num_streams=streams, num_rx=rx, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, llr_scale=llr_scale, mode=1, counter_hyp=counter_hyp, prior=1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    y = np.zeros((num_sym, num_sc, build.num_rx, 2), dtype=np.int64)
    y[:, :, :rx] = link.y_port
    return link, desc, pre, y


def flat_states(pre, build, num_sym):
    states = [drsd.unpack_state(*words, build.num_rx) for words in pre.words]
    return [state for _ in range(num_sym) for state in states]


CASES = [(LARGE, 4, 8, [3, 2, 1, 3], 1, 40), (LARGE, 1, 3, [3], 0, 16), (SMALL, 3, 4, [3, 3, 1], 0, 7),
         (SMALL, 2, 2, [1, 3], 1, 255), (SMALL, 4, 4, [2] * 4, 0, 1), (SMALL, 3, 3, [2, 1, 2], 1, 16)]


# ZERO PRIORS
@pytest.mark.parametrize("build, streams, rx, qam, counter_hyp, llr_scale", CASES)
def test_zero_priors_give_the_plain_records(build, streams, rx, qam, counter_hyp, llr_scale):
    link, desc, pre, y = drsd_link(f"prior zero {streams} {qam}", build, streams, rx, qam, 10, 3, 22.0,
                                   counter_hyp, llr_scale)
    zero = np.zeros((3, 10, desc.rec_llrs()), dtype=np.int64)
    states = flat_states(pre, build, 3)
    vectors = y.reshape(30, build.num_rx, 2)
    plain = drsd.detect_batch(states, vectors, desc)
    assert np.array_equal(drsd.detect_batch(states, vectors, desc, zero.reshape(30, -1)), plain)
    for n in range(0, 30, 7):
        assert drsd.detect(states[n], vectors[n], desc, [0] * desc.rec_llrs()) == list(plain[n])
    assert packet.detect(desc, pre.words, link.y_port, build, priors=zero) == \
        packet.detect(desc, pre.words, link.y_port, build)


@pytest.mark.parametrize("streams, code", [(1, 3), (2, 3), (3, 2), (4, 1), (4, 2)])
def test_zero_priors_give_the_plain_float_llrs(streams, code):
    rng = channels.generator(f"prior zero float {streams} {code}")
    h = channels.channel_matrices(rng, 1, 4, streams, 0.7)[0]
    qam = [code] * streams
    x = np.stack([constellation.random_symbols(rng, code, (5,))[0] for _ in range(streams)], -1)
    lam = streams / 10 ** 2.0
    y = x @ h.T + channels.complex_normal(rng, (5, 4), lam)
    lam_d = drsd.float_floor(np.diagonal(np.conj(h.T) @ h + lam * np.eye(streams)), lam, streams)
    order = drsd.float_order(h, lam)
    zero = np.zeros((5, 2 * code * streams))
    for options in ({}, {"counter_hyp": 0}, {"exhaustive": True}):
        counter_hyp = options.pop("counter_hyp", 1)
        assert np.array_equal(drsd.float_detect(h, y, lam_d, qam, counter_hyp, order, priors=zero, **options),
                              drsd.float_detect(h, y, lam_d, qam, counter_hyp, order, **options))
    assert np.array_equal(drsd.maxlog_exhaustive(h, y, lam_d, qam, zero), drsd.maxlog_exhaustive(h, y, lam_d, qam))


# SCALAR AND BATCH
@pytest.mark.parametrize("build, streams, rx, qam, counter_hyp, llr_scale", CASES)
def test_batch_equals_scalar_with_priors(build, streams, rx, qam, counter_hyp, llr_scale):
    link, desc, pre, y = drsd_link(f"prior batch {streams} {qam}", build, streams, rx, qam, 8, 3, 18.0,
                                   counter_hyp, llr_scale)
    bits = priors.transmitted_bits(link).reshape(24, -1)
    states = flat_states(pre, build, 3)
    vectors = y.reshape(24, build.num_rx, 2)
    plain = drsd.detect_batch(states, vectors, desc)
    for kind, values in (("random", priors.random_priors("batch random", bits.shape)),
                         ("agreeing", priors.agreeing_priors(bits, "batch agreeing")),
                         ("saturated", priors.saturated_priors("batch saturated", None, bits, agree=False))):
        batch = drsd.detect_batch(states, vectors, desc, values)
        scalar = np.array([drsd.detect(states[n], vectors[n], desc, list(values[n])) for n in range(24)])
        assert np.array_equal(batch, scalar), kind
        assert np.any(batch != plain), f"{kind} priors change nothing"


# EXHAUSTIVE INVARIANT
INVARIANT_CASES = [(streams, code) for streams in (1, 2, 3, 4) for code in (1, 2, 3)]


def invariant_priors(kind, bits, rng, llr_scale):
    if kind == "random":
        raw = priors.random_priors(rng, bits.shape)
    elif kind == "agreeing":
        raw = priors.agreeing_priors(bits, rng)
    else:
        raw = priors.disagreeing_priors(bits, rng)
    return priors.natural(raw, llr_scale)


@pytest.mark.parametrize("kind", study.PRIOR_KINDS)
@pytest.mark.parametrize("streams, code", INVARIANT_CASES)
def test_exhaustive_drsd_with_priors_equals_brute_force_maxlog(streams, code, kind):
    rng = channels.generator(f"drsd prior invariant {streams} {code} {kind}")
    vectors = 1 if streams == 4 and code == 3 else 6
    checked = 0
    for trial, (rho, snr_db, llr_scale) in enumerate([(0.0, 10.0, 16), (0.7, 25.0, 40), (0.7, 50.0, 3)]):
        h = channels.channel_matrices(rng, 1, 4, streams, rho)[0]
        qam = [code] * streams if trial != 1 else [(code + s) % 3 + 1 for s in range(streams)]
        drawn = [constellation.random_symbols(rng, qam[s], (vectors,)) for s in range(streams)]
        x = np.stack([symbols for symbols, _ in drawn], -1)
        bits = np.concatenate([stream_bits for _, stream_bits in drawn], -1)
        lam = streams / 10 ** (snr_db / 10)
        y = x @ h.T + channels.complex_normal(rng, (vectors, 4), lam)
        p = np.conj(h.T) @ h + lam * np.eye(streams)
        lam_d = drsd.float_floor(np.diagonal(p), lam, streams)
        natural = invariant_priors(kind, bits, rng, llr_scale)
        llrs, info = drsd.float_detect(h, y, lam_d, qam, 1, drsd.float_order(h, lam), exhaustive=True,
                                       details=True, priors=natural)
        if info["clamped"]:
            continue
        exact = drsd.maxlog_exhaustive(h, y, lam_d, qam, natural)
        scale = (np.sum(np.abs(y) ** 2, axis=1) + np.sum(np.abs(h) ** 2) * 2.0) / lam_d \
            + np.sum(np.abs(natural), axis=1)
        assert np.all(np.abs(llrs - exact) <= 1e-10 * scale[:, None]), f"trial {trial}"
        if streams > 1:
            assert not np.allclose(exact, drsd.maxlog_exhaustive(h, y, lam_d, qam)), "priors change nothing"
        checked += 1
    assert checked >= 2


def hypothesis_bits(levels, codes):
    """Record-order bits of every layer's levels, straight from the Gray labels."""
    out = {}
    for i, level in levels.items():
        table = constellation.level_bits(codes[i])
        axis_levels = constellation.levels(codes[i]).tolist()
        out[i] = [int(b) for part in level for b in table[axis_levels.index(part)]]
    return out


def brute_force_rotation(coef, terms, soft_priors, code, lambda_inv, llr_scale):
    """Bit-true max-log with priors over every hypothesis of the rotation's used layers, without tables."""
    used = [i for i in range(drsd.LAYERS) if coef["layer_used"][i]]
    codes = coef["layer_qam"]
    choices = [drsd.all_points(codes[i]) for i in used]
    best = {}
    for combo in itertools.product(*choices):
        levels = dict(zip(used, combo))
        hard = [levels.get(i, (0, 0)) for i in range(drsd.LAYERS)]
        metric, x = drsd.lane(coef, levels[3], hard)
        assert [tuple(v) for v in x] == [tuple(v) for v in hard]
        label = hypothesis_bits(levels, codes)
        metric += sum(terms[coef["perm"][i]][j] for i in used for j, b in enumerate(label[i]) if b)
        for bit, value in enumerate(label[3]):
            key = (bit, value)
            best[key] = min(best.get(key, metric), metric)
    mant, exp = lambda_inv
    out = []
    for bit in range(2 * code):
        diff = best[(bit, 1)] - best[(bit, 0)]
        l_d = max(-256, min(256, drsd.rnd(diff * mant * llr_scale, 43 - exp)))
        out.append(max(-127, min(127, l_d - soft_priors[bit])))
    return out


def exhaustive_rotation(coef, terms, soft_priors, code, lambda_inv, llr_scale):
    """DRSD with priors and an exhaustive hard detector: per soft candidate, the smallest D' of its lanes."""
    used = [i for i in range(drsd.LAYERS - 1) if coef["layer_used"][i]]
    tables = drsd.prior_tables(coef, terms)
    cands = drsd.all_points(code)
    metrics = []
    for point in cands:
        lanes = []
        for combo in itertools.product(*(drsd.all_points(coef["layer_qam"][i]) for i in used)):
            hard = [(0, 0)] * drsd.LAYERS
            for i, level in zip(used, combo):
                hard[i] = level
            metric, x = drsd.lane(coef, point, hard)
            lanes.append(drsd.prior_metric(metric, x, tables, coef["layer_qam"]))
        metrics.append(min(lanes))
    return drsd.rotation_llrs(coef, cands, metrics, code, lambda_inv, llr_scale, soft_priors)


@pytest.mark.parametrize("streams, qam", [(1, [2]), (2, [2, 1]), (2, [3, 2]), (3, [1, 2, 1]), (4, [1] * 4)])
def test_bit_true_exhaustive_with_priors_is_brute_force(streams, qam):
    """Bit for bit on the block's own integers: partition minima over the soft candidates of the
    per-candidate minima over the hard layers, with the per-layer tables, equal max-log with priors
    over every hypothesis with each bit's prior summed directly."""
    link, desc, pre, y = drsd_link(f"prior bit-true invariant {qam}", SMALL, streams, 4, qam, 3, 2, 15.0,
                                   llr_scale=24)
    state = drsd.unpack_state(*pre.words[1], 4)
    bits = priors.transmitted_bits(link)
    for kind, values in (("random", priors.random_priors("bit-true invariant", bits.shape)),
                         ("disagreeing", priors.disagreeing_priors(bits, "bit-true invariant"))):
        for sym in range(2):
            record_priors = list(values[sym, 1])
            per_stream = drsd.stream_priors(record_priors, desc.qam, streams)
            factor = drsd.prior_factor(state["lambda_d"], desc.llr_scale)
            terms = [[drsd.prior_term(v, factor) for v in stream] for stream in per_stream]
            expected = []
            for rot, coef in enumerate(drsd.front(state, y[sym, 1], desc.qam, streams)):
                code = int(desc.qam[rot])
                args = (coef, terms, per_stream[rot], code, state["lambda_inv"], desc.llr_scale)
                brute = brute_force_rotation(*args)
                assert exhaustive_rotation(*args) == brute, f"{kind} symbol {sym} rotation {rot}"
                expected += brute
            # with one stream of a full set, DRSD itself is exhaustive
            if streams == 1:
                assert drsd.detect(state, y[sym, 1], desc, record_priors) == expected
            else:
                assert expected != drsd.detect(state, y[sym, 1], desc), "priors change nothing"


# PRIOR ARITHMETIC
def test_scale_reciprocal_table():
    for ls in range(1, 256):
        assert drsd.scale_reciprocal(ls) == int(Fraction(1 << 22, ls) + Fraction(1, 2))
    assert drsd.scale_reciprocal(1) == 1 << 22 and drsd.scale_reciprocal(16) == 1 << 18
    table = drsd.scale_reciprocal_table()
    assert len(table) == 256 and table[0] == 0 and table[255] == 16448 and max(table).bit_length() == 23
    with pytest.raises(ValueError):
        drsd.scale_reciprocal(0)


def test_prior_term_is_the_prior_at_the_metric_scale():
    lambda_d = 3 << 20  # 3 x 2^-10
    for ls in (1, 16, 40, 255):
        factor = drsd.prior_factor(lambda_d, ls)
        for value in (-127, -5, 1, 64, 127):
            exact = Fraction(value * 16, ls) * Fraction(lambda_d, 1 << 30) * (1 << 24)
            bound = Fraction(1, 2) + Fraction(abs(value) * lambda_d, 1 << 25)
            assert abs(drsd.prior_term(value, factor) - exact) <= bound
    assert drsd.prior_value(-128) == -127 and drsd.prior_value(127) == 127
    with pytest.raises(AssertionError):
        drsd.prior_value(128)


def test_prior_terms_saturate_at_the_rails():
    top = (1 << 39) - 1
    factor = drsd.prior_factor((1 << 38) - 1, 1)
    assert drsd.prior_term(127, factor) == top
    assert drsd.prior_term(-127, factor) == -top - 1
    assert drsd.prior_term(drsd.prior_value(-128), factor) == -top - 1
    assert drsd.prior_term(1, factor) < top

    # the batch form saturates the same way
    terms, values = drsd.batch_prior_terms(np.array([[127, -128, 1, 0]]), np.array([(1 << 38) - 1]), [2], 1, 1)
    assert terms[0, 0, :4].tolist() == [top, -top - 1, drsd.prior_term(1, factor), 0]
    assert values[0, 0, :4].tolist() == [127, -127, 1, 0]


def test_saturated_terms_in_detection():
    """A lambda_D at the top of its field with an LLR scale of 1 drives every A to the rail, and the
    scalar and batch forms must still agree."""
    link, desc, pre, y = drsd_link("prior rails", SMALL, 3, 4, [3, 2, 1], 4, 2, 20.0, llr_scale=1)
    states = flat_states(pre, SMALL, 2)
    for state in states:
        state["lambda_d"] = (1 << 38) - 1
    values = priors.saturated_priors("prior rails", (8, desc.rec_llrs()))
    batch = drsd.detect_batch(states, y.reshape(8, 4, 2), desc, values)
    scalar = [drsd.detect(state, vector, desc, list(row)) for state, vector, row in
              zip(states, y.reshape(8, 4, 2), values)]
    assert np.array_equal(batch, np.array(scalar))
    factor = drsd.prior_factor(states[0]["lambda_d"], 1)
    assert abs(drsd.prior_term(127, factor)) == (1 << 39) - 1


def test_extrinsic_keeps_the_prior_beyond_the_output_range():
    """L_D is clamped to +-256 and not to +-127 before the prior is taken off."""
    lambda_inv = (1 << 15, 0)  # 1 / lambda_D = 1
    one = 1 << 24  # D'1 - D'0 of 1.0 at 24 fraction bits, which gives L_D = ls / 16
    assert drsd.extrinsic_of(200 * one, lambda_inv, 16, 120) == 80
    assert drsd.extrinsic_of(-200 * one, lambda_inv, 16, -120) == -80
    assert drsd.extrinsic_of(-900 * one, lambda_inv, 16, -127) == -127
    assert drsd.extrinsic_of(900 * one, lambda_inv, 16, -127) == 127
    assert drsd.extrinsic_of(3 * one, lambda_inv, 16, 0) == drsd.llr_of(3 * one, lambda_inv, 16)


# DR-29
def missing_partition_vector(counter_hyp):
    """Two orthogonal streams, 64-QAM at (+5, 0.1) in grid units and QPSK, no noise."""
    desc = Descriptor(pkt_id=7, num_streams=2, num_rx=2, qam=[3, 1], num_sc=1, num_sym=1, mode=1,
                      counter_hyp=counter_hyp, prior=1)
    h_port = np.zeros((1, 4, 2, 2), dtype=np.int64)
    h_port[0, 0, 0, 0] = h_port[0, 1, 1, 0] = 1 << 14
    soft = constellation.k_mod(3) * complex(5, 0.1) / 2
    hard = constellation.k_mod(1) * complex(1, -1) / 2
    y_port = np.zeros((1, 1, 4, 2), dtype=np.int64)
    for antenna, value in enumerate((soft, hard)):
        y_port[0, 0, antenna] = (round(value.real * 2**IQ_FRAC), round(value.imag * 2**IQ_FRAC))
    pre = packet.preprocess(desc, np.zeros(4, dtype=np.int64), h_port, SMALL)
    return desc, pre, y_port


@pytest.mark.parametrize("counter_hyp", [0, 1])
def test_agreeing_priors_keep_the_full_scale_extrinsic(counter_hyp):
    """64-QAM near (+5, 0) with large priors that agree with the point (5, 1): the first I bit is 1 on
    every candidate of the cut set (empty bit-0 partition) or far beyond -127 with counter-hypotheses,
    and its extrinsic LLR must stay -127 rather than drop to L_D - L_A = 0."""
    desc, pre, y_port = missing_partition_vector(counter_hyp)
    point_bits = drsd.point_bits((5, 1), 3) + drsd.point_bits((1, -1), 1)
    values = np.where(np.array(point_bits) == 0, 127, -128)[None, None]
    plain, _ = packet.drsd_llrs(desc, pre.words, y_port, SMALL)
    llrs, _ = packet.drsd_llrs(desc, pre.words, y_port, SMALL, values)
    assert plain[0, 0, 0] == -127
    assert llrs[0, 0, 0] == -127, f"extrinsic of the first I bit is {llrs[0, 0, 0]}"
    state = drsd.unpack_state(*pre.words[0], 4)
    y = np.zeros((4, 2), dtype=np.int64)
    y[:] = y_port[0, 0]
    assert drsd.detect(state, y, desc, list(values[0, 0]))[0] == -127
    if not counter_hyp:
        coef = drsd.front(state, y, desc.qam, 2)[0]
        cands = drsd.candidates(coef["z"][3], coef["g"][3], 3, 0)
        assert all(drsd.point_bits(point, 3)[0] == 1 for point in cands)


# SIGN AGREEMENT WITH FLOAT64 DRSD
PRIOR_POINTS = [(channel, snr_db, streams, code, kind) for channel in study.CHANNELS for snr_db in study.SNRS_DB
                for streams in study.STREAMS for code in (1, 2) for kind in study.PRIOR_KINDS]


@pytest.mark.parametrize("channel, snr_db, streams, code, kind", PRIOR_POINTS)
def test_sign_agreement_with_priors(channel, snr_db, streams, code, kind):
    result = study.prior_point(channel, snr_db, streams, code, kind)
    assert result["bits"] == 40 * 5 * streams * 2 * code
    rate = result["agree"] / result["bits"]
    print(f"RESULT: {channel} {snr_db} dB {streams} x {code} {kind}: {100 * rate:.2f} %")
    assert rate >= study.AGREEMENT_TARGET, f"{result['bits'] - result['agree']} of {result['bits']} bits differ"


# PACKETS AND RECORDS
def test_packet_records_with_priors():
    link, desc, pre, y = drsd_link("prior records", SMALL, 3, 4, [1, 2, 3], 5, 2, 20.0, llr_scale=24)
    values = priors.random_priors("prior records", (2, 5, desc.rec_llrs()))
    _, records, done = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, SMALL, priors=values)
    states = [drsd.unpack_state(*words, 4) for words in pre.words]
    assert len(records) == 10 and done.records == 10
    for index, beats in enumerate(records):
        llrs, user = record.unpack_record(beats)
        sym, sc = divmod(index, 5)
        assert llrs == drsd.detect(states[sc], y[sym, sc], desc, list(values[sym, sc]))

    # after an early tlast the remaining vectors are detected with zero priors
    early = packet.detect(desc, pre.words, link.y_port, SMALL, priors=values, priors_taken=3)
    plain = packet.detect(desc, pre.words, link.y_port, SMALL)
    assert early[:3] == records[:3] and early[3:] == plain[3:] and records[3:] != plain[3:]

    # a drain takes its priors and returns erasures
    drained = packet.detect(desc, pre.words, link.y_port, SMALL, erase_from=0, priors=values)
    assert all(record.unpack_tuser(beats[0].tuser)["erasure"] for beats in drained)


def test_pass_with_priors_needs_an_llr_scale():
    desc = Descriptor(pkt_id=1, num_streams=2, num_rx=2, qam=[1, 1], num_sc=4, num_sym=1, prior=1)
    for mode in (0, 1):
        desc.mode = mode
        desc.llr_scale = 16
        assert not descriptor_error(desc, SMALL)
        desc.llr_scale = 0
        assert descriptor_error(desc, SMALL)


def test_descriptor_words_carry_the_chain_fields():
    desc = Descriptor(pkt_id=0x5A, num_streams=3, num_rx=4, qam=[1, 2, 3], num_sc=17, num_sym=3, llr_scale=40,
                      mode=1, counter_hyp=1, keep=1, prior=1, repass=1, source_id=0xC3)
    desc0, desc1, desc2 = desc.words()
    assert desc0 & 0x1C00 == 0x1C00 and desc1 >> 24 == 0xC3
    assert Descriptor.from_words(desc0, desc1, desc2) == desc
    repass = Descriptor(pkt_id=9, num_streams=0, num_rx=0, qam=[], num_sc=0, num_sym=2, mode=1, repass=1, prior=1)
    assert not descriptor_error(repass, SMALL)
    assert descriptor_error(repass, SMALL, outstanding_ids=(9,))


# GENERATORS AND LAYOUTS
def test_prior_generators():
    bits = np.random.default_rng(5).integers(0, 2, (3, 7, 12))
    agree = priors.agreeing_priors(bits, 11)
    assert np.all((agree > 0) == (bits == 0)) and np.all(np.abs(agree) >= priors.LARGE_LOW)
    assert np.all(np.abs(agree) <= LLR_MAX)
    assert np.array_equal(priors.disagreeing_priors(bits, 11), -agree)
    assert np.array_equal(priors.agreeing_priors(bits, "same seed"), priors.agreeing_priors(bits, "same seed"))
    saturated = priors.saturated_priors(3, None, bits)
    assert set(np.unique(saturated)) <= {-128, -127, 127} and np.all((saturated > 0) == (bits == 0))
    assert (saturated == -128).any() and (saturated == -127).any()
    values = priors.random_priors("random", (2000,))
    assert values.min() == -128 and values.max() == 127
    assert priors.quantize_extrinsic([0.49, -0.5, 1.5, 300.0, -300.0], 32).tolist() == [1, -1, 3, 127, -127]
    assert priors.quantize_extrinsic([0.4], 16).tolist() == [0]
    assert np.allclose(priors.natural([-128, 8], 8), [-254.0, 16.0])


def test_prior_stream_layout():
    values = priors.random_priors("stream", (3, 48))
    beats = priors.prior_stream(values)
    assert len(beats) == 6 and [beat[2] for beat in beats] == [0] * 5 + [1]
    assert beats[1][1] == (1 << 8) - 1 and beats[0][1] == (1 << 40) - 1
    for n in range(3):
        words = [beats[2 * n][0], beats[2 * n + 1][0]]
        assert priors.record_of_beats(words, 48) == values[n].tolist()


def test_prior_rec_word_is_stream_major():
    record_priors = list(range(-5, 5)) + [-128, 127]  # 64-QAM, 16-QAM, QPSK
    word = priors.prior_rec_word(record_priors, [3, 2, 1], 3)

    def slot(stream, j):
        value = (word >> (8 * (10 * stream + j))) & 0xFF
        return value - 256 if value >= 128 else value

    assert [slot(0, j) for j in range(6)] == record_priors[:6]
    assert [slot(1, j) for j in range(4)] == record_priors[6:10]
    assert [slot(2, j) for j in range(2)] == [-128, 127]
    assert slot(0, 6) == 0 and word >> (8 * 32) == 0
