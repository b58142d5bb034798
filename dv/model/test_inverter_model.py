from fractions import Fraction

import numpy as np
import pytest

from gmd_model import blockfloat as bf
from gmd_model import channels, gram, ingest, inv_post, inverter, ldl, recip, theory
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import ufloat_unpack, ufloat_value
from gmd_model.packet import REG_FLOOR_RESET, preprocess, unpack_states

import study


@pytest.mark.parametrize("in_w, out_w", [(31, 26), (30, 20)])
def test_recip_within_two_lsb(in_w, out_w):
    rng = channels.generator(f"recip {in_w} {out_w}")
    inputs = np.concatenate([rng.integers(1 << (in_w - 1), 1 << in_w, 20000),
                             [(1 << (in_w - 1)) + 1, (1 << in_w) - 1]])
    for x in inputs:
        y = recip.recip(int(x), in_w, out_w)
        assert abs(y - 2.0 ** (in_w + out_w - 1) / int(x)) <= 2
    assert recip.recip(1 << (in_w - 1), in_w, out_w) == (1 << out_w) - 1


def test_recip_seed_table():
    assert recip.SEEDS[0] == 1016 and recip.SEEDS[1] == 1001 and recip.SEEDS[63] == 514


def study_blocks(rho, snr_db, count=60):
    """A and Schur-complement blocks as the inverter sees them on a study channel."""
    link = channels.make_link(f"core blocks {rho} {snr_db}", 8, 8, 2, count, 1, snr_db, rho=rho)
    rows = ingest.ingest(link.noise_port, link.h_port, 8, 8, REG_FLOOR_RESET)
    p = gram.gram(rows["h_norm"], rows["lambda"], 8)
    out = inverter.invert(p, rows["h_fold"], rows["e"], rows["lambda"], 8, 8, 8)
    return out["trace"], rows["lambda"]


def residual(request, response):
    """max |A A^-1 - I| of a core request and its response, both (mant, x)."""
    a = bf.to_complex((bf.hermitian(request[0]), request[1]))
    a_inv = bf.to_complex((bf.hermitian(response[0]), response[1]))
    return np.abs(a @ a_inv - np.eye(4)).max(axis=(-2, -1)), np.linalg.cond(a)


@pytest.mark.parametrize("rho", [0.0, 0.7])
@pytest.mark.parametrize("snr_db", [10, 35])
def test_core_residual_on_study_blocks(rho, snr_db):
    trace, _ = study_blocks(rho, snr_db)
    for request, response in ((trace["a"], trace["a_inv"]), (trace["e"], trace["e_inv"])):
        mant = np.where(np.eye(4, dtype=bool)[..., None] & (np.arange(2) == 1), 0, request[0])
        error, cond = residual((mant, request[1]), response)
        assert np.all(error < 1e-3)
        assert np.all(error < 2.0**-16 * cond)


def test_core_residual_on_random_matrices():
    rng = channels.generator("core random")
    for cond_db in (0, 20, 40, 60):
        base = channels.complex_normal(rng, (40, 4, 4))
        q, _ = np.linalg.qr(base)
        spread = 10 ** (np.linspace(0, cond_db / 10, 4))
        exact = q @ (spread[:, None] * np.conj(np.swapaxes(q, -1, -2)))
        upper = np.stack([exact.real, exact.imag], -1)
        request = bf.normalize(np.round(upper * 2**20).astype(np.int64), np.full(40, -20),
                               mask=np.triu(np.ones((4, 4), dtype=bool)))
        mant = np.where(np.eye(4, dtype=bool)[..., None] & (np.arange(2) == 1), 0, request[0])
        response, clamped = ldl.ldl_core(mant, request[1], np.zeros(40, dtype=np.int64),
                                         np.zeros((40, 4), dtype=bool))
        error, cond = residual((mant, request[1]), response)
        assert np.all(error < 2.0**-16 * cond), (cond_db, error.max())
        assert not clamped.any()


def test_core_flags_clamps_and_pads():
    a = np.zeros((3, 4, 4, 2), dtype=np.int64)
    a[:, range(4), range(4), 0] = 1 << 21
    a[1, 3, 3, 0] = 1 << 10  # pivot of stream 3 below lambda
    a[2, 3, 3, 0] = 1 << 12  # pivot of stream 3 equal to lambda
    lam = np.full(3, 1 << 12)
    pad = np.array([[False] * 4, [False, False, False, True], [False] * 4])
    (_, _), clamped = ldl.ldl_core(a, np.zeros(3, dtype=np.int64), lam, np.zeros((3, 4), bool))
    assert clamped.tolist() == [0, 1, 0]
    (_, _), clamped = ldl.ldl_core(a, np.zeros(3, dtype=np.int64), lam, pad)
    assert clamped.tolist() == [0, 0, 0]


@pytest.mark.parametrize("rho", [0.0, 0.7])
def test_bit_true_inverse_residual(rho):
    """P times the inverter's P^-1 = [F, -Y^H; -Y, E^-1]."""
    link = channels.make_link(f"inverse residual {rho}", 8, 8, 2, 60, 1, 35.0, rho=rho)
    rows = ingest.ingest(link.noise_port, link.h_port, 8, 8, REG_FLOOR_RESET)
    p = gram.gram(rows["h_norm"], rows["lambda"], 8)
    trace = inverter.invert(p, rows["h_fold"], rows["e"], rows["lambda"], 8, 8, 8)["trace"]
    f = bf.to_complex(trace["f"])
    y = bf.to_complex(trace["y"])
    e_inv = bf.to_complex((bf.hermitian(trace["e_inv"][0]), trace["e_inv"][1]))
    p_inv = np.block([[f, -np.conj(np.swapaxes(y, -1, -2))], [-y, e_inv]])
    p_float = (p[..., 0] + 1j * p[..., 1]) / 2.0**30
    error = np.abs(p_float @ p_inv - np.eye(8)).max(axis=(-2, -1))
    assert np.all(error < 2.0**-16 * np.linalg.cond(p_float))


def test_post_bias_sinr_and_order():
    rng = channels.generator("post")
    lam = 1 << 24
    diag = rng.uniform(2.0**-10, 60.0, (200, 8))  # [P^-1]_kk in units of 1/lambda
    exp = np.floor(np.log2(diag / 2**24 * 2**30)).astype(np.int64) + 1
    mant = np.floor(diag / 2**24 * 2**30 / 2.0 ** (exp - 22)).astype(np.int64)
    q = rng.integers(lam, 1 << 36, (200, 8))  # P_kk with 30 fraction bits
    out = inv_post.post(mant, exp, np.full(200, lam), 6, 16, q)
    t = lam / 2**30 * mant * 2.0 ** (exp - 22)
    expected = np.array([[Fraction(int(q[row, k]) * int(mant[row, k])) * Fraction(2) ** int(exp[row, k] - 52) >= 2**16
                          for k in range(6)] for row in range(200)]).any(axis=1)
    assert 0 < expected.sum() < 200
    assert out["ill"].tolist() == expected.astype(int).tolist()
    bias = np.array([[ufloat_value(*ufloat_unpack(v)) for v in row] for row in out["bias"]])
    sinr = np.array([[ufloat_value(*ufloat_unpack(v)) for v in row] for row in out["sinr"]])
    inside = t[:, :6] < 1
    assert np.allclose(bias[:, :6][inside], 1 / (1 - t[:, :6][inside]), rtol=2.0**-14)
    assert np.allclose(sinr[:, :6][inside], ((1 - t) / t)[:, :6][inside], rtol=2.0**-14)
    assert np.all(bias[:, :6][~inside] == 0) and np.all(sinr[:, :6][~inside] == 0)
    assert np.all(out["bias"][:, 6:] == 0) and np.all(out["sinr"][:, 6:] == 0)
    for row in range(200):
        expected = sorted(range(6), key=lambda k: (mant[row, k] * 2.0 ** exp[row, k], k)) + [6, 7]
        assert out["order"][row].tolist() == expected


@pytest.mark.parametrize("build, streams", [(LARGE, 8), (LARGE, 5), (SMALL, 4), (SMALL, 3)])
def test_state_tracks_float_mmse(build, streams):
    qam = [3] * 8
    link = channels.make_link(f"state float {build.num_rx} {streams}", build.num_rx, streams, 3, 40,
                              1, 30.0, spread_db=8.0)
    desc = Descriptor(pkt_id=3, num_streams=streams, num_rx=build.num_rx, qam=qam, num_sc=40, num_sym=1)
    pre = preprocess(desc, link.noise_port, link.h_port, build)
    exact = theory.mmse(link.h_quantized(), link.noise_quantized())
    g = pre.inverter["g"][:, :streams, :build.num_rx]
    g_exp = pre.inverter["g_exp"][:, :streams]
    g_value = (g[..., 0] + 1j * g[..., 1]) * 2.0 ** (g_exp[..., None] - 11)
    # loose: the folded rows are rounded to Q1.15 before P^-1 multiplies them
    scale = np.abs(exact["g"]).max(axis=-1, keepdims=True)
    assert np.all(np.abs(g_value - exact["g"]) <= scale * 2.0**-6)
    sinr = np.array([[ufloat_value(*ufloat_unpack(v)) for v in row[:streams]] for row in pre.post["sinr"]])
    assert np.allclose(sinr, exact["sinr"], rtol=2.0**-8)
    assert np.all(pre.post["order"][:, :streams] == np.argsort(exact["p_inv_diag"], axis=-1, kind="stable"))


# FILTERED NOISE
NOISE_BOUND = (2.0**-14, 2.0**-16)  # relative error of N_k, constant and per unit of cond(P)
NOISE_POINTS = ([(size, channel, snr_db, {}) for size in study.SIZES for channel in study.CHANNELS
                 for snr_db in study.SNRS_DB]
                + [(size, channel, 35, {"spread_db": spread}) for spread in (10.0, 20.0) for size in study.SIZES
                   for channel in study.CHANNELS]
                + [(size, "iid", 35, {"noise_scale": 0.0}) for size in study.SIZES])


@pytest.mark.parametrize("size, channel, snr_db, options", NOISE_POINTS)
def test_noise_tracks_float_filtered_noise(size, channel, snr_db, options):
    """N_k against float64 sum over antennas of |G_kr|^2 X_r' / 2^32, G = 2^e P^-1 H_f^H on the inverter's inputs.

    A noise scale of zero sends zero variances, so ingest raises every antenna to its floor and
    the regularization floor binds.
    """
    name = f"wordlength {channel} {snr_db} dB" + ("" if size == "8x8" else f" {size}")
    scale = options.get("noise_scale")
    link, desc, build = study.make_point(name, size, channel, snr_db, num_sym=1,
                                         **{k: v for k, v in options.items() if k != "noise_scale"})
    noise_port = link.noise_port if scale is None else np.floor(link.noise_port * scale).astype(np.int64)
    pre = preprocess(desc, noise_port, link.h_port, build)
    streams = desc.num_streams
    fields = unpack_states(pre.words, build)
    noise = inverter.noise_value(fields["noise"], fields["bias"])[:, :streams]
    if scale == 0.0:
        assert np.all(pre.ingest["noise_var"][:, :desc.num_rx] == ingest.NOISE_FLOOR)
        assert np.all(pre.ingest["lambda"] == REG_FLOOR_RESET)

    p = (pre.gram[..., 0] + 1j * pre.gram[..., 1])[:, :streams, :streams] / 2.0**30
    h_fold = pre.ingest["h_fold"][:, :, :streams]
    h_fold = (h_fold[..., 0] + 1j * h_fold[..., 1]) / 2.0**15
    gain = 2.0 ** pre.ingest["e"][:, None, None]
    g = gain * np.linalg.solve(p, np.conj(np.swapaxes(h_fold, -1, -2)))
    variance = pre.ingest["noise_var"][:, None, :] / 2.0**32
    exact = (np.abs(g) ** 2 * variance).sum(axis=-1)

    error = np.abs(noise / exact - 1)
    cond = np.linalg.cond(p)[:, None]
    ratio = error / (NOISE_BOUND[0] + NOISE_BOUND[1] * cond)
    print(f"RESULT: N_k {size} {channel} {snr_db} dB {options or ''}: largest relative error {error.max():.2e}, "
          f"{ratio.max():.3f} of the bound, cond(P) up to {cond.max():.0f}")
    assert np.all(ratio <= 1)
