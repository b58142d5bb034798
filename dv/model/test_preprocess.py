import numpy as np
import pytest

from gmd_model import channels, gram, ingest


def test_rsqrt_over_every_mantissa():
    mant = np.arange(1 << 18, 1 << 20, dtype=np.int64)
    r = ingest.rsqrt(mant)
    exact = 2.0**20 / np.sqrt(mant / 2.0**20)
    assert np.abs(r - exact).max() <= 4


def test_seed_table_ends():
    assert ingest.SEED[16] == 504 and ingest.SEED[63] == 257


@pytest.mark.parametrize("spread", [0.0, 12.0, 40.0])
def test_whitening_factors(spread):
    rng = channels.generator(f"whitening {spread}")
    noise = np.floor(2.0 ** rng.uniform(-27, -1, 8) * 10 ** (rng.uniform(0, spread, 8) / 10) * 2**32)
    noise = np.minimum(noise, 2**32 - 1).astype(np.int64)
    white = ingest.whitening(noise, 8)
    raised = np.maximum(noise, 16)
    assert white["sigma_min2"] == raised.min()
    exact = np.sqrt(raised.min() / raised)
    assert np.abs(white["w"] / 2**16 - exact).max() <= 3 * 2.0**-16
    assert white["w"].max() <= 1 << 16


def test_whitening_floor_and_unused_antennas():
    white = ingest.whitening(np.array([0, 3, 16, 64, 0, 0, 0, 0]), 4)
    assert white["sigma_min2"] == 16 and white["m"] == 0
    assert np.all(white["w"][4:] == 0)
    assert abs(white["w"][3] - 2**15) <= 2


def test_block_exponent_and_rows():
    link = channels.make_link("ingest rows", 8, 8, 3, 64, 1, 25.0, spread_db=10.0,
                              sc_gain=[1.0, 0.2, 0.01, 1e-4])
    white = ingest.whitening(link.noise_port, 8)
    h_norm, h_fold, e = ingest.normalize_rows(link.h_port, white["w"], 8, 8)
    assert e.max() - e.min() >= 8
    w = white["w"][None, :, None, None] / 2**16
    exact = link.h_port / 2**15 * w * 2.0 ** e[:, None, None, None]
    assert np.abs(h_norm / 2**15 - exact).max() <= 2.0**-16 + 1e-12
    assert np.abs(h_fold / 2**15 - exact * w).max() <= 2.0**-15 + 1e-12
    largest = np.abs(h_norm).reshape(64, -1).max(axis=1)
    assert np.all((largest >= 2**14 - 1) | (e == 15))


def test_padding_and_lambda():
    link = channels.make_link("ingest padding", 8, 8, 2, 4, 1, 20.0)
    white = ingest.whitening(link.noise_port, 5)
    h_norm, h_fold, e = ingest.normalize_rows(link.h_port, white["w"], 5, 3)
    assert np.all(h_norm[:, 5:] == 0) and np.all(h_norm[:, :, 3:] == 0) and np.all(h_fold[:, 5:] == 0)
    lam = ingest.tag_lambda(white["sigma_min2"], e, 0x400)
    assert np.all(lam == np.maximum((white["sigma_min2"] << (2 * e)) >> 2, 0x400))
    assert ingest.tag_lambda(2**32 - 1, 15, 0) == 2**36 - 1


def test_gram_matches_float():
    link = channels.make_link("gram float", 8, 8, 2, 16, 1, 20.0)
    h_norm, _, e = ingest.normalize_rows(link.h_port, np.full(8, 1 << 16), 8, 6)
    lam = np.full(16, 12345)
    p = gram.gram(h_norm, lam, 6)
    hc = (h_norm[..., 0] + 1j * h_norm[..., 1]) / 2**15
    exact = np.conj(np.swapaxes(hc, -1, -2)) @ hc * 2**30 + np.eye(8) * 12345
    exact[:, 6:, :] = 0
    exact[:, :, 6:] = 0
    exact[:, range(6, 8), range(6, 8)] = 2**30
    assert np.array_equal(p[..., 0] + 1j * p[..., 1], exact)
    upper = gram.upper_triangle(p)
    assert upper.shape == (16, 36, 2)
    assert np.array_equal(upper[:, gram.upper_index(2, 5, 8)], p[:, 2, 5])


def test_gram_upper_round_trip():
    link = channels.make_link("gram upper", 4, 4, 2, 8, 1, 20.0)
    h_norm, _, _ = ingest.normalize_rows(link.h_port, np.full(4, 1 << 16), 4, 4)
    p = gram.gram(h_norm, np.full(8, 99), 4)
    assert np.array_equal(gram.from_upper(gram.upper_triangle(p), 4), p)
