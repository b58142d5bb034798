import numpy as np

from gmd_model import blockfloat as bf
from gmd_model.channels import generator


def random_matrix(rng, count, exps):
    mant = rng.integers(-(1 << 22), 1 << 22, (count, 4, 4, 2))
    return bf.normalize(mant, np.asarray(exps) - 22)


def test_normalize_keeps_value_and_range():
    rng = generator("normalize")
    for bits in (3, 21, 22, 23, 40):
        comp = rng.integers(-(1 << bits), 1 << bits, (200, 4, 4, 2))
        mant, x = bf.normalize(comp, np.full(200, -30))
        assert np.abs(mant).max() <= 1 << 22
        value = bf.to_complex((mant, x))
        exact = (comp[..., 0] + 1j * comp[..., 1]) * 2.0**-30
        scale = np.abs(exact).reshape(200, -1).max(axis=1)[:, None, None]
        assert np.all(np.abs(value - exact) <= scale * 2.0**-21)
        # the largest component uses the top mantissa bit
        u = np.where(mant >= 0, mant, -mant - 1).reshape(200, -1)
        assert np.all(np.bitwise_or.reduce(u, axis=1) >= 1 << 21)


def test_normalize_zero_and_clamp():
    mant, x = bf.normalize(np.zeros((1, 4, 4, 2), dtype=np.int64), np.array([5]))
    assert np.all(mant == 0) and x[0] == -128
    mant, x = bf.normalize(np.ones((1, 4, 4, 2), dtype=np.int64), np.array([200]))
    assert x[0] == 127


def test_normalize_rounds_ties_up():
    comp = np.zeros((1, 4, 4, 2), dtype=np.int64)
    comp[0, 0, 0, 0] = (1 << 23) - 1  # p = 23, r = 1
    comp[0, 1, 1, 0] = 3
    comp[0, 2, 2, 0] = -3
    mant, x = bf.normalize(comp, np.array([0]))
    assert mant[0, 0, 0, 0] == 1 << 22 and mant[0, 1, 1, 0] == 2 and mant[0, 2, 2, 0] == -1
    assert x[0] == 23


def test_multiply_and_add_track_float():
    rng = generator("matrix units")
    a = random_matrix(rng, 100, rng.integers(-10, 10, 100))
    b = random_matrix(rng, 100, rng.integers(-10, 10, 100))
    product = bf.multiply(a, b)
    exact = bf.to_complex(a) @ bf.to_complex(b)
    scale = np.abs(exact).reshape(100, -1).max(axis=1)[:, None, None]
    assert np.all(np.abs(bf.to_complex(product) - exact) <= scale * 2.0**-20)
    total = bf.add(a, b, 1, -1)
    exact = bf.to_complex(a) - bf.to_complex(b)
    scale = np.maximum(np.abs(bf.to_complex(a)), np.abs(bf.to_complex(b))).reshape(100, -1).max(axis=1)
    assert np.all(np.abs(bf.to_complex(total) - exact) <= scale[:, None, None] * 2.0**-19)


def test_hermitian_expansion():
    rng = generator("hermitian")
    mant = rng.integers(-100, 100, (4, 4, 2))
    full = bf.hermitian(mant)
    value = full[..., 0] + 1j * full[..., 1]
    assert np.array_equal(value, value.conj().T)
    assert np.array_equal(full[np.triu_indices(4, 1)], mant[np.triu_indices(4, 1)])
    assert np.array_equal(np.diagonal(full[..., 0]), np.diagonal(mant[..., 0]))
