from fractions import Fraction

import numpy as np
import pytest

from gmd_model import channels, constellation, drsd, packet, record
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.drsd_study import float_inputs, quantized
from gmd_model.formats import ILL_SHIFT_RESET, IQ_FRAC, P_FRAC


def drsd_packet(name, build, streams, rx, qam, num_sc, num_sym, snr_db, counter_hyp=1, llr_scale=16,
                **options):
    link = channels.make_link(name, rx, streams, qam, num_sc, num_sym, snr_db, **options)
    desc = Descriptor(pkt_id=0x21, num_streams=streams, num_rx=rx, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, llr_scale=llr_scale, mode=1, counter_hyp=counter_hyp)
    return link, desc


# EXHAUSTIVE INVARIANT
INVARIANT_CASES = [(streams, code) for streams in (1, 2, 3, 4) for code in (1, 2, 3)]


@pytest.mark.parametrize("streams, code", INVARIANT_CASES)
def test_exhaustive_drsd_equals_brute_force_maxlog(streams, code):
    rng = channels.generator(f"drsd invariant {streams} {code}")
    vectors = 1 if streams == 4 and code == 3 else 6
    checked = 0
    for trial, (rho, snr_db) in enumerate([(0.0, 10.0), (0.7, 25.0), (0.7, 50.0)]):
        h = channels.channel_matrices(rng, 1, 4, streams, rho)[0]
        qam = [code] * streams if trial != 1 else [(code + s) % 3 + 1 for s in range(streams)]
        x = np.stack([constellation.random_symbols(rng, qam[s], (vectors,))[0] for s in range(streams)], -1)
        lam = streams / 10 ** (snr_db / 10)
        y = x @ h.T + channels.complex_normal(rng, (vectors, 4), lam)
        p = np.conj(h.T) @ h + lam * np.eye(streams)
        lam_d = drsd.float_floor(np.diagonal(p), lam, streams)
        llrs, info = drsd.float_detect(h, y, lam_d, qam, 1, drsd.float_order(h, lam), exhaustive=True,
                                       details=True)
        if info["clamped"]:
            continue
        exact = drsd.maxlog_exhaustive(h, y, lam_d, qam)
        scale = (np.sum(np.abs(y) ** 2, axis=1) + np.sum(np.abs(h) ** 2) * 2.0) / lam_d
        assert np.all(np.abs(llrs - exact) <= 1e-10 * scale[:, None]), f"trial {trial}"
        checked += 1
    assert checked >= 2


def test_floor_rule_keeps_the_invariant():
    """At 60 dB lambda_D is above lambda, and the invariant holds on lambda_D."""
    rng = channels.generator("drsd invariant floor")
    h = channels.channel_matrices(rng, 1, 4, 3, 0.7)[0]
    x = np.stack([constellation.random_symbols(rng, 2, (4,))[0] for _ in range(3)], -1)
    lam = 1e-6
    y = x @ h.T + channels.complex_normal(rng, (4, 4), lam)
    p = np.conj(h.T) @ h + lam * np.eye(3)
    lam_d = drsd.float_floor(np.diagonal(p), lam, 3)
    assert lam_d > 10 * lam
    llrs, info = drsd.float_detect(h, y, lam_d, [2, 2, 2], 1, drsd.float_order(h, lam), exhaustive=True,
                                   details=True)
    assert not info["clamped"]
    exact = drsd.maxlog_exhaustive(h, y, lam_d, [2, 2, 2])
    assert np.allclose(llrs, exact, rtol=1e-9, atol=1e-6)


# CANDIDATES
def reference_candidates(z3, g3, code, counter_hyp):
    """Ranking on the exact grid value z_3 / g_3, from a plain sort of rationals."""
    u_re, u_im = Fraction(z3[0], g3), Fraction(z3[1], g3)
    levels = constellation.levels(code).tolist()
    points = [(a, b) for a in levels for b in levels]
    table = constellation.level_bits(code)
    bits = [list(table[levels.index(a)]) + list(table[levels.index(b)]) for a, b in points]
    ranking = sorted(range(len(points)), key=lambda n: ((u_re - points[n][0]) ** 2 + (u_im - points[n][1]) ** 2,
                                                        abs(u_re - points[n][0]), n))
    chosen = ranking[:16]
    out = [points[n] for n in chosen]
    if counter_hyp:
        for bit in range(2 * code):
            values = {bits[n][bit] for n in chosen}
            if len(values) == 1:
                other = 1 - values.pop()
                counter = points[min((n for n in range(len(points)) if bits[n][bit] == other),
                                     key=ranking.index)]
                if counter not in out:
                    out.append(counter)
    return out


def estimate_grid():
    """z_3 over a dense grid, edges, corners and ties included, with a few gains."""
    steps = np.arange(-9.0, 9.01, 0.5)
    for g3 in (40450, 1349, 8):
        for u_re in steps:
            for u_im in steps[::3]:
                yield (int(round(u_re * g3)), int(round(u_im * g3))), g3


@pytest.mark.parametrize("counter_hyp", [0, 1])
def test_64qam_candidates_against_brute_force(counter_hyp):
    grid = list(estimate_grid())
    for z3, g3 in grid:
        cands = drsd.candidates(z3, g3, 3, counter_hyp)
        assert cands == reference_candidates(z3, g3, 3, counter_hyp), (z3, g3)
        assert len(cands) <= 18 and len(set(cands)) == len(cands)
        if counter_hyp:
            bits = np.array([drsd.point_bits(point, 3) for point in cands])
            assert np.all(bits.min(axis=0) == 0) and np.all(bits.max(axis=0) == 1)

    # the batch form gives the same sets
    z3 = np.array([z for z, _ in grid], dtype=np.int64)
    g3 = np.array([g for _, g in grid], dtype=np.int64)
    sets, valid = drsd.candidate_sets(z3, g3, 3, counter_hyp)
    for n, (z, g) in enumerate(grid):
        batch = {tuple(point) for point in sets[n][valid[n]].tolist()}
        assert batch == set(drsd.candidates(z, g, 3, counter_hyp))


def test_nearest_sixteen_are_euclidean():
    cands = drsd.candidates((1000, 1000), 1000, 3, 0)
    assert (-3, 1) in cands and (5, 5) not in cands
    assert cands[0] == (1, 1)


@pytest.mark.parametrize("code", [1, 2])
def test_small_constellations_take_every_point(code):
    cands = drsd.candidates((12345, -999), 4000, code, 1)
    count = 1 << code
    levels = constellation.levels(code).tolist()
    assert cands == [(levels[n // count], levels[n % count]) for n in range(count * count)]


def test_empty_partition_gives_full_scale():
    cands = [(1, 1), (3, 1), (1, 3), (3, 3)]  # every I and Q MSB is 1
    llrs = drsd.rotation_llrs(None, cands, [10, 20, 30, 40], 3, (1 << 15, 0), 16)
    assert llrs[0] == -127 and llrs[3] == -127
    cands = [(-1, -1), (-3, -1)]
    llrs = drsd.rotation_llrs(None, cands, [10, 20], 3, (1 << 15, 0), 16)
    assert llrs[0] == 127 and llrs[3] == 127


# LAYER ORDER
def test_layer_order_example():
    table = {0: [1, 3, 2, 0], 1: [3, 0, 2, 1], 2: [1, 3, 0, 2], 3: [1, 0, 2, 3]}
    for rot, layers in table.items():
        assert drsd.layer_perm([2, 0, 3, 1], 4, rot) == layers


def test_fewer_streams_pad_the_low_layers():
    assert drsd.layer_perm([1, 0, 2, 3], 2, 0) == [2, 3, 1, 0]
    assert drsd.layer_perm([2, 1, 0, 3], 3, 1) == [3, 0, 2, 1]
    assert drsd.layer_perm([0, 1, 2, 3], 1, 0) == [1, 2, 3, 0]


# STATE LAYOUT
# (field, first-block bit range in the large build, the same in the small build)
FIRST_BLOCKS = {
    "hw": ((255, 0), (127, 0)),
    "hw_exp": ((261, 256), (133, 128)),
    "perm": ((1055, 1048), (543, 536)),
    "r_exp": ((1061, 1056), (549, 544)),
    "r_diag": ((1141, 1062), (629, 550)),
    "r_off": ((1381, 1142), (869, 630)),
    "e": ((2387, 2384), (1875, 1872)),
    "lambda_d": ((2425, 2388), (1913, 1876)),
    "lambda_inv": ((2447, 2426), (1935, 1914)),
    "ill": ((2448, 2448), (1936, 1936)),
}


def zero_fields(num_rx):
    rots = [dict(drsd.empty_rotation()) for _ in range(4)]
    return {"hw_mant": [[(0, 0)] * num_rx for _ in range(4)], "hw_exp": [0] * 4, "rots": rots, "e": 0,
            "lambda_d": 0, "lambda_inv": (0, 0), "ill": 0}


FULL_ROTATION = {"perm": [3] * 4, "r_exp": -1, "r_diag": [0xFFFFF] * 4, "r_off": [(-1, -1)] * 6}
FULL_TAIL = {"e": 15, "lambda_d": (1 << 38) - 1, "lambda_inv": (0xFFFF, -1), "ill": 1}


def full_field(fields, name, block, num_rx):
    """fields with every bit of one field (in one block) set."""
    if name == "hw":
        fields["hw_mant"][block] = [(-1, -1)] * num_rx
    elif name == "hw_exp":
        fields["hw_exp"][block] = -1
    elif name in FULL_ROTATION:
        fields["rots"][block][name] = FULL_ROTATION[name]
    else:
        fields[name] = FULL_TAIL[name]
    return fields


@pytest.mark.parametrize("build, column", [(LARGE, 0), (SMALL, 1)])
def test_state_fields_at_their_bits(build, column):
    num_rx = build.num_rx
    word_w = 1280 if num_rx == 8 else 1024
    for name, ranges in FIRST_BLOCKS.items():
        top, low = ranges[column]
        blocks = 4 if name in ("hw", "hw_exp", "perm", "r_exp", "r_diag", "r_off") else 1
        for block in range(blocks):
            step = 32 * num_rx + 6 if name in ("hw", "hw_exp") else 334
            fields = full_field(zero_fields(num_rx), name, block, num_rx)
            args = [fields[key] for key in ("hw_mant", "hw_exp", "rots", "e", "lambda_d", "lambda_inv", "ill")]
            word0, word1 = drsd.pack_state(*args, num_rx)
            vector = word0 | word1 << word_w
            expected = ((1 << (top - low + 1)) - 1) << (low + block * step)
            assert vector == expected, f"{name} block {block}"
            assert drsd.unpack_state(word0, word1, num_rx) == unpacked(fields)


def unpacked(fields):
    out = dict(fields)
    out["rots"] = [{key: rot[key] for key in ("perm", "r_exp", "r_diag", "r_off")}
                   for rot in fields["rots"]]
    return out


@pytest.mark.parametrize("build", [LARGE, SMALL])
def test_state_round_trip_random_fields(build):
    rng = channels.generator(f"drsd state {build.num_rx}")
    num_rx = build.num_rx
    for _ in range(20):
        rots = [{"perm": [int(v) for v in rng.integers(0, 4, 4)], "r_exp": int(rng.integers(-32, 32)),
                 "r_diag": [int(v) for v in rng.integers(0, 1 << 20, 4)],
                 "r_off": [tuple(int(v) for v in rng.integers(-(1 << 19), 1 << 19, 2)) for _ in range(6)]}
                for _ in range(4)]
        fields = {"hw_mant": [[tuple(int(v) for v in rng.integers(-32768, 32768, 2)) for _ in range(num_rx)]
                              for _ in range(4)],
                  "hw_exp": [int(v) for v in rng.integers(-32, 32, 4)], "rots": rots,
                  "e": int(rng.integers(0, 16)), "lambda_d": int(rng.integers(0, 1 << 38)),
                  "lambda_inv": (int(rng.integers(0, 1 << 16)), int(rng.integers(-32, 32))),
                  "ill": int(rng.integers(0, 2))}
        args = [fields[key] for key in ("hw_mant", "hw_exp", "rots", "e", "lambda_d", "lambda_inv", "ill")]
        words = drsd.pack_state(*args, num_rx)
        assert drsd.unpack_state(*words, num_rx) == fields
        word_w = 1280 if num_rx == 8 else 1024
        assert (words[0] | words[1] << word_w) >> (128 * num_rx + 1425) == 0


def test_unused_streams_and_rotations_are_zero():
    link, desc = drsd_packet("drsd zero fields", LARGE, 2, 5, [2, 3], 6, 1, 25.0)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    for words in pre.words:
        state = drsd.unpack_state(*words, 8)
        assert all(state["hw_mant"][k] == [(0, 0)] * 8 and state["hw_exp"][k] == 0 for k in (2, 3))
        assert all(v == (0, 0) for v in state["hw_mant"][0][5:])
        assert all(drsd.rot_state_bits(state["rots"][r]) == 0 for r in (2, 3))
        for rot in state["rots"][:2]:
            assert rot["perm"][:2] == [2, 3]
            scale = 2.0 ** (rot["r_exp"] - 19)
            assert rot["r_diag"][0] * scale == 1.0 and rot["r_diag"][1] * scale == 1.0
            for mant in rot["r_diag"][:2]:
                inverse, exp = drsd.diag_reciprocal(mant, rot["r_exp"])
                assert inverse * 2.0 ** (exp - 19) == 1.0
            assert all(rot["r_off"][m] == (0, 0) for m in range(5))


# PERMUTED CHOLESKY
def test_factor_against_float_cholesky():
    link, desc = drsd_packet("drsd factor", SMALL, 4, 4, 2, 30, 1, 25.0, rho=0.7)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    for sc, chol in enumerate(pre.chol):
        p = (pre.gram[sc, ..., 0] + 1j * pre.gram[sc, ..., 1]) / 2.0**30
        lam = pre.ingest["lambda"][sc] / 2.0**30
        lam_d = chol["lambda_d"] / 2.0**30
        p = p + (lam_d - lam) * np.eye(4)
        for rot in chol["rot"]:
            perm = rot["perm"]
            exact = np.linalg.cholesky(p[np.ix_(perm, perm)]).conj().T
            stored = np.diag(rot["r_diag"]).astype(np.complex128)
            for m, (i, j) in enumerate(drsd.PAIRS):
                stored[i, j] = complex(*rot["r_off"][m])
            stored *= 2.0 ** (rot["r_exp"] - 19)
            assert np.abs(stored - exact).max() <= 2.0**-14 * np.abs(exact).max()
            assert np.max(np.abs(stored)) * 2.0 ** (19 - rot["r_exp"]) >= 2**18
            inverse = [m * 2.0 ** (x - 19) for m, x in (drsd.diag_reciprocal(v, rot["r_exp"]) for v in rot["r_diag"])]
            assert np.allclose(inverse, 1 / np.diag(stored).real, rtol=2.0**-18, atol=0)

        # The last pivot of rotation r is 1 / [P^-1]_rr, and rounding in the earlier layers
        # reaches it amplified by the condition number.
        last = [rot["d"][3] / 2.0**30 for rot in chol["rot"]]
        bound = 2.0**-24 * np.linalg.cond(p) * p.real.max()
        assert np.allclose(last, 1 / np.diag(np.linalg.inv(p)).real, rtol=0, atol=bound)


def test_floor_rule():
    assert drsd.floor([1 << 30, 3 << 30, 5 << 30, 1 << 40], 100, 3) == (5 << 30) >> 16
    assert drsd.floor([1 << 20, 1 << 20, 0, 0], 1 << 10, 2) == 1 << 10


# BATCH DETECTION
BATCH_CASES = [(LARGE, 4, 8, [3, 2, 1, 3], 1, 0.7), (LARGE, 1, 3, [2], 1, 0.0),
               (SMALL, 3, 4, [3, 3, 1], 0, 0.0), (SMALL, 2, 2, [1, 3], 1, 0.7), (SMALL, 4, 4, [3] * 4, 0, 0.7)]


@pytest.mark.parametrize("build, streams, rx, qam, counter_hyp, rho", BATCH_CASES)
def test_batch_equals_scalar(build, streams, rx, qam, counter_hyp, rho):
    link, desc = drsd_packet(f"drsd batch {streams} {rx} {qam}", build, streams, rx, qam, 12, 3, 18.0,
                             counter_hyp=counter_hyp, llr_scale=40, rho=rho)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    y = np.zeros((3, 12, build.num_rx, 2), dtype=np.int64)
    y[:, :, :rx] = link.y_port
    states = [drsd.unpack_state(*words, build.num_rx) for words in pre.words]
    scalar = np.array([drsd.detect(states[sc], y[s, sc], desc) for s in range(3) for sc in range(12)])
    batch = drsd.detect_batch([states[sc] for s in range(3) for sc in range(12)],
                              y.reshape(36, build.num_rx, 2), desc)
    assert np.array_equal(scalar, batch)
    words = drsd.detect_batch([pre.words[sc] for s in range(3) for sc in range(12)],
                              y.reshape(36, build.num_rx, 2), desc)
    assert np.array_equal(words, batch)


@pytest.mark.parametrize("r_exp", [4, -20])
def test_products_past_63_bits(r_exp):
    """Full-scale off-diagonal entries and a small r_ii push n_i x m_i past 2^63, and at a low
    exponent the reciprocal's product is shifted left."""
    r_diag = 1
    link, desc = drsd_packet("drsd wide products", SMALL, 4, 4, [1, 2, 3, 1], 4, 2, 40.0)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    state = drsd.unpack_state(*pre.words[0], 4)
    for rot in state["rots"]:
        rot.update(r_exp=r_exp, r_diag=[r_diag] * 4, r_off=[((1 << 19) - 1, -(1 << 19))] * 6)
    y = np.full((4, 4, 2), 32767, dtype=np.int64)
    y[1::2, :, 1] = -32768
    y[2:, 1::2, 0] = -32768

    widest = 0
    for vector in y:
        b = drsd.matched_filter(state, vector, 4)
        coef = drsd.coefficients(state, 0, desc.qam, 4)
        z = drsd.forward(b, coef)[1]
        for i in range(4):
            num = b[coef["perm"][i]][0] << drsd.SUB_FRAC
            num -= sum(coef["r_sub"][j][i][0] * z[j][0] + coef["r_sub"][j][i][1] * z[j][1] for j in range(i))
            widest = max(widest, abs(num * coef["r_inv"][i][0]).bit_length())
    assert widest > 63 if r_exp > 0 else min(41 - exp for _, exp in coef["r_inv"]) < 24

    scalar = [drsd.detect(state, vector, desc) for vector in y]
    assert np.array_equal(np.array(scalar), drsd.detect_batch([state] * 4, y, desc))


def test_packet_records_in_drsd_mode():
    link, desc = drsd_packet("drsd records", SMALL, 3, 4, [1, 2, 3], 5, 2, 20.0)
    pre, records, done = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, SMALL)
    assert len(records) == 10 and done.records == 10 and done.ill_count == int(pre.ill.sum())
    states = [drsd.unpack_state(*words, 4) for words in pre.words]
    for index, beats in enumerate(records):
        llrs, user = record.unpack_record(beats)
        sym, sc = divmod(index, 5)
        y = np.zeros((4, 2), dtype=np.int64)
        y[:4] = link.y_port[sym, sc]
        assert llrs == drsd.detect(states[sc], y, desc)
        assert user["ill"] == pre.ill[sc] == states[sc]["ill"]
        assert len(llrs) == 12


# ACCURACY AND CORNERS
def test_bit_true_tracks_float_drsd():
    link, desc = drsd_packet("drsd float agreement", SMALL, 4, 4, 2, 40, 4, 20.0, rho=0.7)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    llrs, _ = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    agree = total = 0
    for sc in range(40):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        exact = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam)))
        agree += int(np.sum(np.sign(exact) == np.sign(llrs[:, sc])))
        total += exact.size
    assert agree / total >= 0.995


def dr16_link(q_level):
    """Two 16-QAM streams on two antennas, h1 = h0 + delta, delta orthogonal to h0, no noise."""
    lam = packet.REG_FLOOR_RESET / 2.0**30
    h0 = np.array([1.0, 1.0]) / np.sqrt(2.0)
    delta = np.sqrt(5.0 * lam) * np.array([1.0, -1.0])
    h = np.stack([h0, h0 + delta], axis=1).astype(np.complex128)
    point = constellation.k_mod(2) * complex(1, q_level)
    y = h @ np.array([point, point])
    h_port = np.stack([np.round(h.real * 2**IQ_FRAC), np.round(h.imag * 2**IQ_FRAC)], -1).astype(np.int64)
    y_port = np.stack([np.round(y.real * 2**IQ_FRAC), np.round(y.imag * 2**IQ_FRAC)], -1).astype(np.int64)
    return h_port[None], y_port[None, None], lam


@pytest.mark.parametrize("q_level", [-3, -1, 1, 3])
def test_dr16_channel_has_no_confident_wrong_sign(q_level):
    h_port, y_port, lam = dr16_link(q_level)
    desc = Descriptor(pkt_id=1, num_streams=2, num_rx=2, qam=[2, 2], num_sc=1, num_sym=1, mode=1)
    noise = np.zeros(4, dtype=np.int64)
    pre = packet.preprocess(desc, noise, h_port, SMALL)
    llrs, ill = packet.drsd_llrs(desc, pre.words, y_port, SMALL)
    assert pre.ingest["e"][0] == 0 and pre.ingest["lambda"][0] == packet.REG_FLOOR_RESET

    h_n = h_port[0, :2, :, 0] / 2.0**IQ_FRAC + 1j * h_port[0, :2, :, 1] / 2.0**IQ_FRAC
    y_n = y_port[0, 0, :2, 0] / 2.0**IQ_FRAC + 1j * y_port[0, 0, :2, 1] / 2.0**IQ_FRAC
    exact = drsd.maxlog_exhaustive(h_n, y_n, lam, [2, 2])
    confident = np.abs(exact) > 2
    assert confident.any()
    p = np.conj(h_n.T) @ h_n + lam * np.eye(2)
    lam_d = drsd.float_floor(np.diagonal(p), lam, 2)
    modelled = drsd.float_detect(h_n, y_n, lam_d, [2, 2], 1, drsd.float_order(h_n, lam))

    # wrong signs are allowed only on a flagged subcarrier, and the floor must flag this one
    for name, value in (("bit-true", llrs[0, 0]), ("float64", quantized(modelled))):
        wrong = confident & (np.sign(value) != np.sign(exact)) & (value != 0)
        assert ill[0] == 1 or not wrong.any(), f"{name} LLR {value} against max-log {np.round(exact, 1)}"
    assert np.all(np.sign(llrs[0, 0][confident]) != -np.sign(exact[confident]))


def one_antenna_packet(streams, weak, snr_db):
    h = channels.channel_matrices(channels.generator("drsd one antenna"), 32, 8, streams)
    h[:, 0] *= 8.0
    h[:, 1:] /= weak
    link = channels.make_link("drsd one antenna", 8, streams, 2, 32, 6, snr_db, h=h)
    desc = Descriptor(pkt_id=1, num_streams=streams, num_rx=8, qam=[2] * streams, num_sc=32, num_sym=6,
                      mode=1, counter_hyp=1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    llrs, ill = packet.drsd_llrs(desc, pre.words, link.y_port, LARGE)
    return link, desc, pre, llrs, ill


def check_flags_follow_the_rules(pre, ill):
    """DRSD flags against float64 P_kk [P^-1]_kk, the model's lambda_D and pivot clamps, at the reset value."""
    p = (pre.gram[:, :4, :4, 0] + 1j * pre.gram[:, :4, :4, 1]) / 2.0**P_FRAC
    enhancement = np.real(np.diagonal(p, axis1=-2, axis2=-1) * np.diagonal(np.linalg.inv(p), axis1=-2, axis2=-1))
    ratio = enhancement.max(axis=1) / 2.0**ILL_SHIFT_RESET
    lam = pre.ingest["lambda"]
    other_rules = np.array([chol["clamped"] | int(chol["lambda_d"] > int(value) << ILL_SHIFT_RESET)
                            for chol, value in zip(pre.chol, lam)]) | pre.inverter["clamped"]
    expected = (ratio >= 1) | other_rules.astype(bool)
    decided = np.abs(ratio - 1) >= 2.0**-6
    print(f"RESULT: {int(ill.sum())} of {len(ill)} flagged, {int((~decided).sum())} near the threshold")
    assert decided.sum() >= len(ill) - 2
    assert np.array_equal(ill[decided].astype(bool), expected[decided])


def test_one_antenna_at_full_scale():
    """The MMSE corner (antenna 0 raised 8 times, the others 64 times lower), flagged where the noise
    enhancement of a stream reaches 2^ILL_SHIFT."""
    link, desc, pre, llrs, ill = one_antenna_packet(4, 64.0, 30.0)
    assert np.all(np.abs(llrs) <= 127)
    assert np.all(pre.ingest["e"] > 0)
    assert all(drsd.unpack_state(*words, 8)["hw_exp"][k] <= 0 for words in pre.words for k in range(4))
    check_flags_follow_the_rules(pre, ill)


def test_one_antenna_well_above_the_others():
    """Antenna 0 raised 8 times and the others 8 times lower: flags follow the rules, signs follow float64 DRSD."""
    link, desc, pre, llrs, ill = one_antenna_packet(4, 8.0, 30.0)
    check_flags_follow_the_rules(pre, ill)
    agree = total = 0
    for sc in range(32):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        exact = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam)))
        agree += int(np.sum(np.sign(exact) == np.sign(llrs[:, sc])))
        total += exact.size
    assert agree / total >= 0.995


@pytest.mark.parametrize("streams", [4, 3])
def test_duplicated_columns_hit_the_pivot_floor(streams):
    link, desc = drsd_packet(f"drsd duplicated {streams}", SMALL, streams, 4, 2, 8, 4, 30.0)
    h = link.h_port.copy()
    h[:, :, 1] = h[:, :, 0]
    noise = np.zeros(4, dtype=np.int64)
    pre = packet.preprocess(desc, noise, h, SMALL)
    assert np.all(pre.ill == 1)
    for chol in pre.chol:
        used = [d for rot in chol["rot"][:streams] for d, stream in zip(rot["d"], rot["perm"]) if stream < streams]
        assert min(used) >= chol["lambda_d"]
        assert all(d > 0 for rot in chol["rot"][:streams] for d in rot["r_diag"])
    llrs, ill = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    assert np.all(ill == 1) and np.all(np.abs(llrs) <= 127)

    # float64 DRSD on the same channel flags it too
    link.h_port = h
    link.noise_port = noise
    for sc in range(8):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        modelled, info = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam),
                                           details=True)
        p = np.conj(h_n.T) @ h_n + lam * np.eye(streams)
        enhanced = np.any(np.real(np.diag(p) * np.diag(np.linalg.inv(p))) >= 2.0**ILL_SHIFT_RESET)
        assert (info["flagged"] or lam_d > lam * 2.0**ILL_SHIFT_RESET or enhanced) and np.all(np.isfinite(modelled))


def test_rank_deficient_channel():
    link, desc = drsd_packet("drsd rank deficient", LARGE, 4, 8, 3, 6, 2, 60.0)
    h = link.h_port.copy()
    h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]
    noise = np.zeros(8, dtype=np.int64)
    pre = packet.preprocess(desc, noise, h, LARGE)
    assert np.all(pre.ill == 1)
    assert np.all(pre.ingest["lambda"] >= packet.REG_FLOOR_RESET)
    _, records, done = packet.run_packet(desc, noise, h, link.y_port, LARGE)
    assert done.ill_count == 6 and len(records) == 12
    for beats in records:
        llrs, user = record.unpack_record(beats)
        assert user["ill"] == 1 and len(llrs) == 24


def test_ill_shift_moves_the_pivot_flag():
    link, desc = drsd_packet("drsd ill shift", SMALL, 4, 4, 1, 40, 1, 10.0)
    counts = [int(packet.preprocess(desc, link.noise_port, link.h_port, SMALL, ill_shift=shift).ill.sum())
              for shift in (0, 5, ILL_SHIFT_RESET)]
    assert counts[0] >= counts[1] >= counts[2] and counts[0] > counts[2]
