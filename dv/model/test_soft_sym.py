import math

import numpy as np
import pytest

from gmd_model import constellation, soft_sym
from gmd_model.channels import generator

SCALES = (1, 7, 16, 40, 100, 255)
LSB = 2.0**-14


def index_natural(priors, llr_scale):
    """Priors in natural units as the table index holds them, L = sign x q / 16."""
    q = soft_sym.table_index(priors, llr_scale)
    return np.sign(np.maximum(priors, -127)) * q / 16.0


def tanh_product_form(natural, code):
    """Mean and variance of one axis in level units from tanh(L/2), float64, bits MSB first."""
    t = np.tanh(np.asarray(natural, dtype=np.float64) / 2.0)[..., ::-1]
    mean = np.ones(t.shape[:-1])
    square = np.ones(t.shape[:-1])
    for p in range(1, code):
        square = 4.0**p + 2.0 ** (p + 1) * t[..., p - 1] * mean + square
        mean = 2.0**p + t[..., p - 1] * mean
    top = code - 1
    return -t[..., top] * mean, square - (t[..., top] * mean) ** 2


def test_constants():
    for code in constellation.QAM_CODES:
        assert soft_sym.K1[code] == soft_sym.k1_exact(code)
        assert soft_sym.K2[code] == soft_sym.k2_exact(code)


def test_tables_are_clear_of_ties():
    # float64 tanh is exact to far below the distance of every entry from a rounding tie
    for q in range(soft_sym.TABLE_SIZE):
        x = q / 32.0
        for value in (math.tanh(x), 1.0 / math.cosh(x) ** 2, math.tanh(x) ** 2):
            fraction = (value * 2**15) % 1.0
            assert abs(fraction - 0.5) > 1e-6 or q == 0
    assert soft_sym.TANH[0] == 0 and soft_sym.SECH2[0] == 1 << 15 and soft_sym.TANH2[0] == 0
    assert soft_sym.TANH.max() <= 1 << 15 and soft_sym.SECH2.min() >= 0


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_zero_priors_are_exact(code):
    slots = np.zeros((256, 8, 10), dtype=np.int64)
    for llr_scale in range(256):
        xbar, variance = soft_sym.soft_symbols(slots[llr_scale], [code] * 8, 8, llr_scale)
        assert np.all(xbar == 0) and np.all(variance == 1 << 14)


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_product_form_matches_levels(code):
    natural = generator(f"soft product {code}").normal(0.0, 4.0, (4000, 2 * code))
    mean, variance = soft_sym.exact_soft(natural, code, 16)
    k = constellation.k_mod(code)
    mean_i, var_i = tanh_product_form(natural[:, :code], code)
    mean_q, var_q = tanh_product_form(natural[:, code:], code)
    assert np.allclose(mean.real, k * mean_i, atol=1e-12) and np.allclose(mean.imag, k * mean_q, atol=1e-12)
    assert np.allclose(variance, k * k * (var_i + var_q), atol=1e-12)


@pytest.mark.parametrize("code", constellation.QAM_CODES)
@pytest.mark.parametrize("llr_scale", SCALES)
def test_bit_true_against_float(code, llr_scale):
    priors = generator(f"soft float {code} {llr_scale}").integers(-128, 128, (5000, 2 * code))
    xbar, variance = soft_sym.stream_soft(priors, code, llr_scale)
    mean, exact_variance = soft_sym.exact_soft(index_natural(priors, llr_scale), code, 16)
    assert np.abs(xbar[:, 0] * LSB - mean.real).max() < 1.5 * LSB
    assert np.abs(xbar[:, 1] * LSB - mean.imag).max() < 1.5 * LSB
    assert np.abs(variance * LSB - exact_variance).max() < 1.5 * LSB
    if llr_scale == 16:
        mean, exact_variance = soft_sym.exact_soft(priors, code, llr_scale)
        assert np.abs(xbar[:, 0] * LSB - mean.real).max() < 1.5 * LSB
        assert np.abs(variance * LSB - exact_variance).max() < 1.5 * LSB


def test_lowest_prior_reads_as_127():
    priors = np.array([[-128, 5, -128, 60, 3, -128]])
    same = np.where(priors == -128, -127, priors)
    for llr_scale in (3, 16, 255):
        assert all(np.array_equal(a, b) for a, b in zip(soft_sym.stream_soft(priors, 3, llr_scale),
                                                        soft_sym.stream_soft(same, 3, llr_scale)))


def test_unused_streams_and_codes():
    rng = generator("soft unused")
    slots = rng.integers(-128, 128, (50, 8, 10))
    qam = [2, 0, 3, 6, 5, 1, 4, 2]
    xbar, variance = soft_sym.soft_symbols(slots, qam, 6, 16)
    for stream in (1, 3, 6, 7):
        assert np.all(xbar[:, stream] == 0) and np.all(variance[:, stream] == 1 << 14)
    assert np.any(xbar[:, 0] != 0) and np.any(variance[:, 4] != 1 << 14)


def test_large_priors_give_hard_symbols():
    code = 4
    bits = generator("soft hard").integers(0, 2, (100, 2 * code))
    xbar, variance = soft_sym.stream_soft(np.where(bits == 0, 127, -127), code, 16)
    symbols = constellation.map_bits(bits, code)
    assert np.abs(xbar[:, 0] * LSB - symbols.real).max() < 2 * LSB
    assert np.abs(xbar[:, 1] * LSB - symbols.imag).max() < 2 * LSB
    assert variance.max() <= 2
