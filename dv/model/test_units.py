import numpy as np
import pytest

from gmd_model import constellation, demapper, linear_det, state, theory
from gmd_model.channels import generator
from gmd_model.formats import ufloat_pack, ufloat_unpack, ufloat_value


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_demapper_constants(code):
    k = constellation.k_mod(code)
    assert demapper.RECIP_KMOD[code] == round(2048 / k)
    mant, exp = demapper.KMOD_SQ[code]
    assert 2**15 <= mant < 2**16
    assert abs(mant * 2.0**exp / k**2 - 1) < 2**-15


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_axis_metric_matches_sliced_form(code):
    rng = generator(f"axis metric {code}")
    count = 1 << code
    z = rng.integers(-(count + 2) * 1024, (count + 2) * 1024, 4000)
    metrics = demapper.axis_metrics(z, code)
    amp = constellation.levels(code)
    labels = constellation.gray_labels(code)
    for bit in range(code):
        ones = (labels >> bit) & 1 == 1
        near1 = amp[ones][np.argmin((z[:, None] - 1024 * amp[ones]) ** 2, axis=1)]
        near0 = amp[~ones][np.argmin((z[:, None] - 1024 * amp[~ones]) ** 2, axis=1)]
        assert np.array_equal(metrics[:, bit], (near0 - near1) * (2 * z - 1024 * (near0 + near1)))


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_demapper_tracks_float_maxlog(code):
    rng = generator(f"demapper float {code}")
    span = (1 << code) * constellation.k_mod(code)
    est = np.round(rng.uniform(-span, span, (4000, 2)) * 2**14).astype(np.int64)
    sinr = 10 ** rng.uniform(0.0, 3.0, 4000)
    exp = np.floor(np.log2(sinr)).astype(np.int64)
    mant = np.floor(sinr / 2.0 ** (exp - 15)).astype(np.int64)
    llrs = demapper.demap_stream(est, mant, exp, code, 24)
    values = (est[:, 0] + 1j * est[:, 1]) / 2**14
    exact = theory.scale_llrs(theory.maxlog_stream(values, mant * 2.0 ** (exp - 15), code), 24)

    # Z carries 10 fraction bits of a grid unit, so the error grows with SINR / k_mod
    bound = 1.0 + 2.0 * sinr[:, None] * 1.5 * 2.0**-10 / constellation.k_mod(code) * 0.5
    assert np.all(np.abs(llrs - exact) <= bound)
    assert np.all(np.abs(llrs) <= 127)


def test_demapper_lanes_and_erasure():
    est = np.array([[8000, -3000]] * 8, dtype=np.int64)
    mant = np.full(8, 40000)
    exp = np.full(8, 4)
    qam = [1, 5, 2, 0, 3, 4, 5, 1]
    lanes = demapper.demap_lanes(est, mant, exp, qam, 6, 16)
    assert np.all(lanes[0, 2:] == 0) and np.any(lanes[1] != 0)
    assert np.all(lanes[3] == 0) and np.all(lanes[6:] == 0)
    assert lanes[0, 0] < 0 and lanes[0, 1] > 0
    assert np.all(demapper.demap_lanes(est, mant, exp, qam, 6, 16, erasure=1) == 0)
    assert np.all(demapper.demap_lanes(est, mant, exp, qam, 6, 0) == 0)


@pytest.mark.parametrize("num_rx", [8, 4, 2])
def test_state_words_round_trip(num_rx):
    rng = generator(f"state words {num_rx}")
    streams = [state.StreamState(g=[tuple(int(v) for v in rng.integers(-2048, 2048, 2))
                                    for _ in range(num_rx)],
                                 g_exp=int(rng.integers(-32, 32)),
                                 bias=int(rng.integers(0, 1 << 22)), noise=int(rng.integers(0, 1 << 22)))
               for _ in range(num_rx)]
    pairs = [pair for word in state.pair_lists(num_rx) for pair in word]
    coupling = {pair: tuple(int(v) for v in rng.integers(-512, 512, 2)) for pair in pairs}
    entry = state.SubcarrierState(streams=streams, order=list(rng.permutation(num_rx)), ill=1,
                                  c_sh=int(rng.integers(0, 16)), coupling=coupling)
    words = state.pack_words(entry, num_rx, num_rx)
    assert state.unpack_words(words, num_rx, num_rx) == entry
    assert (words[1] >> state.ill_bit(num_rx, num_rx)) & 1 == 1
    assert words[1] >> (state.ill_bit(num_rx, num_rx) + 1) == 0
    assert words[0] >> (state.coupling_base(num_rx, num_rx) + 4 + 20 * len(state.pair_lists(num_rx)[0])) == 0


def test_state_layout_positions():
    assert [len(word) for word in state.pair_lists(8)] == [14, 14]
    assert [len(word) for word in state.pair_lists(4)] == [3, 3]
    assert [len(word) for word in state.pair_lists(2)] == [1, 0]
    assert state.coupling_base(8, 8) == 968 and state.coupling_base(4, 4) == 292
    assert state.order_base(8, 8) == 1252 and state.order_base(4, 4) == 356
    assert state.ill_bit(8, 8) + 1 + state.order_base(8, 8) == 2529
    assert state.pair_lists(8)[0][:7] == [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), (0, 4)]
    assert state.pair_lists(8)[1][6:8] == [(2, 4), (2, 5)]
    every = sorted(pair for word in state.pair_lists(8) for pair in word)
    assert every == [(k, j) for k in range(8) for j in range(k + 1, 8)]


def test_linear_det_matches_float():
    rng = generator("linear det float")
    g = rng.integers(-2048, 2048, (500, 8, 2))
    y = rng.integers(-4096, 4096, (500, 8, 2))
    g_exp = rng.integers(-2, 8, 500)
    bias_mant = rng.integers(32768, 65536, 500)
    bias_exp = rng.integers(-1, 2, 500)
    x, _ = linear_det.linear_det(g, g_exp, bias_mant, bias_exp, y)
    gc = (g[..., 0] + 1j * g[..., 1]) * 2.0 ** (g_exp[:, None] - 11)
    yc = (y[..., 0] + 1j * y[..., 1]) / 2**15
    exact = (gc * yc).sum(axis=1) * bias_mant * 2.0 ** (bias_exp - 15)
    inside = (np.abs(exact.real) < 7.9) & (np.abs(exact.imag) < 7.9) & (np.abs(exact / (bias_mant * 2.0 ** (bias_exp - 15))) < 15.9)
    assert inside.sum() > 300
    assert np.allclose(x[inside, 0] / 2**14, exact[inside].real, atol=2.0**-13 + 2.0**-19 * 4)
    assert np.allclose(x[inside, 1] / 2**14, exact[inside].imag, atol=2.0**-13 + 2.0**-19 * 4)


def test_linear_det_vector_zero_bias_stream():
    entry = state.SubcarrierState(
        streams=[state.StreamState(g=[(1024, 0)] * 8, g_exp=0, bias=ufloat_pack(32768, 0),
                                   noise=ufloat_pack(32768, -1)) for _ in range(4)]
        + [state.StreamState(g=[(0, 0)] * 8) for _ in range(4)],
        order=list(range(8)), ill=1)
    words = state.pack_words(entry, 8, 8)
    y = np.array([[1024, -512]] * 8)
    est, sinr, ill = linear_det.linear_det_vector(words, y, 8, 8)
    # sum over 8 antennas of 0.5 x y, bias 1, N_k = 1/8 alone (stored as 1/2)
    assert est[0].tolist() == [2048, -1024]
    assert np.all(est[4:] == 0) and ill == 1
    # beta^2 V is exactly 1/8, where the reciprocal saturates just below 2^20
    assert ufloat_unpack(sinr[0]) == ((1 << 16) - 1, 2)
    assert all(word == 0 for word in sinr[4:])


def test_cancellation_matches_float():
    rng = generator("linear det cancel")
    count = 400
    s = rng.integers(-(1 << 21), 1 << 21, (count, 8, 2))
    coupling = rng.integers(-512, 512, (count, 8, 8, 2)) * (1 - np.eye(8, dtype=np.int64))[..., None]
    c_sh = rng.integers(0, 16, count)
    xbar = rng.integers(-(1 << 15), 1 << 15, (count, 8, 2))
    z = linear_det.cancel(s, coupling, c_sh, xbar)
    c = (coupling[..., 0] + 1j * coupling[..., 1]) * np.exp2(-10.0 - c_sh)[:, None, None]
    x = (xbar[..., 0] + 1j * xbar[..., 1]) / 2**14
    exact = (s[..., 0] + 1j * s[..., 1]) / 2**19 + np.einsum("nkj,nj->nk", c, x)
    inside = (np.abs(exact.real) < 15.9) & (np.abs(exact.imag) < 15.9)
    assert inside.mean() > 0.9
    assert np.abs(z[..., 0] / 2**19 - exact.real)[inside].max() <= 2.0**-20
    assert np.abs(z[..., 1] / 2**19 - exact.imag)[inside].max() <= 2.0**-20
    assert np.all(np.abs(z[~inside]).max(axis=-1) >= (1 << 23) - 1)


def test_vector_sinr_matches_float():
    rng = generator("linear det sinr")
    count = 3000
    noise_mant = rng.integers(1 << 15, 1 << 16, (count, 8))
    noise_exp = rng.integers(-32, 32, (count, 8))
    bias_mant = rng.integers(1 << 15, 1 << 16, (count, 8))
    bias_exp = rng.integers(-4, 24, (count, 8))
    coupling = rng.integers(-512, 512, (count, 8, 8, 2)) * (1 - np.eye(8, dtype=np.int64))[..., None]
    c_sh = rng.integers(0, 16, count)
    variance = rng.integers(0, 1 << 16, (count, 8))
    g = np.ones((count, 8, 8, 2), dtype=np.int64)
    mant, exp = linear_det.vector_sinr(g, noise_mant, noise_exp, bias_mant, bias_exp, coupling, c_sh, variance)

    # the stored noise is N_k x 4^(b_e + 1)
    power = ((coupling[..., 0] ** 2 + coupling[..., 1] ** 2) * np.exp2(-20.0 - 2 * c_sh)[:, None, None])
    noise = noise_mant * np.exp2(noise_exp - 17.0 - 2 * bias_exp)
    interference = (power * variance[:, None, :] / 2**14).sum(axis=-1)
    beta = bias_mant * np.exp2(bias_exp - 15.0)
    exact = 1.0 / (beta**2 * (noise + interference))
    inside = (exact < 2.0**31) & (exact > 2.0**-32)
    assert inside.mean() > 0.5
    ratio = noise[inside] / interference[inside]
    assert (ratio > 2.0**18).any() and (ratio < 2.0**-18).any() and ((ratio > 0.5) & (ratio < 2)).any()
    value = ufloat_value(mant, exp)
    assert np.abs(value[inside] / exact[inside] - 1).max() < 2.0**-13
    assert np.all((mant[inside] >= 1 << 15) & (mant[inside] < 1 << 16))
    assert np.all(value[exact >= 2.0**32] == ufloat_value(65535, 31)) and np.all(mant[exact < 2.0**-33] == 0)


def test_vector_sinr_limits():
    pairs = np.zeros((4, 2, 2, 2), dtype=np.int64)
    pairs[3, 0, 1] = pairs[3, 1, 0] = (-512, 511)
    variance = np.full((4, 2), 1 << 14)
    g = np.zeros((4, 2, 3, 2), dtype=np.int64)
    g[..., 2, 1] = -1
    noise_mant = np.array([[0, 65535], [1 << 15, 1 << 15], [1 << 15, 1 << 15], [1 << 15, 0]])
    noise_exp = np.array([[0, 31], [-32, 10], [-2, -2], [0, 0]])
    bias_mant = np.array([[1 << 15, 1 << 15], [1 << 15, 1 << 15], [0, 1 << 15], [1 << 15, 0]])
    bias_exp = np.array([[0, 0], [0, 31], [0, 0], [31, 0]])
    mant, exp = linear_det.vector_sinr(g, noise_mant, noise_exp, bias_mant, bias_exp, pairs,
                                       np.zeros(4, dtype=np.int64), variance)
    assert (mant[0, 0], exp[0, 0]) == (65535, 31)  # V = 0
    assert ufloat_value(mant[0, 1], exp[0, 1]) == pytest.approx(2.0**-30, rel=2.0**-14)  # largest stored noise
    assert (mant[1, 0], exp[1, 0]) == (65535, 31)  # 2^34, above the range
    assert ufloat_value(mant[1, 1], exp[1, 1]) == pytest.approx(2.0**-8, rel=2.0**-14)  # N_k = 2^-54 at beta = 2^31
    assert (mant[2, 0], exp[2, 0]) == (0, 0)  # zero bias
    assert (mant[3, 0], exp[3, 0]) == (0, 0)  # far below the range
    assert (mant[3, 1], exp[3, 1]) == (0, 0)  # zero bias
    assert ufloat_value(mant[2, 1], exp[2, 1]) == pytest.approx(16.0, rel=2.0**-14)


def test_vector_sinr_of_a_zero_g_row():
    # lanes 0 to 2 have V = 0 at the largest, a large and a unit bias, lane 3 a zero bias,
    # and lanes 4 and 5 have V > 0 from the noise and from a coupling term
    noise_mant = np.array([0, 0, 0, 0, 1 << 15, 0])
    noise_exp = np.array([0, 0, 0, 0, 0, 0])
    bias_mant = np.array([65535, 40000, 1 << 15, 0, 1 << 15, 1 << 15])
    bias_exp = np.array([31, 20, 0, 0, 0, 0])
    variance = np.full((2, 6), 1 << 14)
    pairs = np.zeros((2, 6, 6, 2), dtype=np.int64)
    pairs[:, 5, 4] = pairs[:, 4, 5] = (-512, 511)
    g = np.zeros((2, 6, 4, 2), dtype=np.int64)
    g[0, :, 3, 0] = 1
    mant, exp = linear_det.vector_sinr(g, noise_mant, noise_exp, bias_mant, bias_exp, pairs,
                                       np.zeros(2, dtype=np.int64), variance)

    # with gain
    assert [(mant[0, k], exp[0, k]) for k in range(4)] == [(65535, 31)] * 3 + [(0, 0)]
    coupling = (512**2 + 511**2) / 2.0**20
    assert ufloat_value(mant[0, 4], exp[0, 4]) == pytest.approx(1 / (0.25 + coupling), rel=2.0**-13)
    assert ufloat_value(mant[0, 5], exp[0, 5]) == pytest.approx(1 / coupling, rel=2.0**-13)

    # without gain every lane is zero, whatever V and the bias hold
    assert not mant[1].any() and not exp[1].any()
