import numpy as np

from .formats import INV_EXP_W, INV_MANT_W

MANT_FRAC = 22  # entry value = m x 2^(x - 22)
EXP_MIN = -(1 << (INV_EXP_W - 1))
EXP_MAX = (1 << (INV_EXP_W - 1)) - 1
SHIFT_CAP = 31
assert INV_MANT_W == 24


def bitlen(value):
    """Number of bits of non-negative int64 values, 0 for zero."""
    value = np.asarray(value, dtype=np.int64)
    length = np.zeros(value.shape, dtype=np.int64)
    for bit in range(63):
        length = np.where((value >> bit) & 1 == 1, bit + 1, length)
    return length


def normalize(comp, weight, mask=None):
    """Block normalization N(c, t) of exact components.

    comp: int64 (..., rows, cols, 2), weight: int64 (...) exponent t of the components' unit.
    mask: bool (rows, cols) of the entries that take part, the others come out zero.
    Returns (mant int64 (..., rows, cols, 2), x int64 (...)).
    """
    comp = np.asarray(comp, dtype=np.int64)
    if mask is not None:
        comp = np.where(np.asarray(mask)[..., None], comp, 0)
    u = np.where(comp >= 0, comp, -comp - 1)
    merged = np.bitwise_or.reduce(u.reshape(u.shape[:-3] + (-1,)), axis=-1)
    p = bitlen(merged)
    r = (p - MANT_FRAC)[..., None, None, None]
    right = np.clip(r, 1, 62)
    rounded = (comp + (np.int64(1) << (right - 1))) >> right
    mant = np.where(r > 0, rounded, comp << np.clip(-r, 0, 62))
    zero = np.all(comp == 0, axis=(-3, -2, -1))
    x = np.clip(np.asarray(weight, dtype=np.int64) + p, EXP_MIN, EXP_MAX)
    return np.where(zero[..., None, None, None], 0, mant), np.where(zero, EXP_MIN, x)


def hermitian(mant):
    """H(U): the upper triangle mirrored, diagonal imaginary parts zero."""
    mant = np.asarray(mant, dtype=np.int64)
    size = mant.shape[-2]
    upper = np.triu(np.ones((size, size), dtype=bool), 1)
    lower = upper.T
    mirrored = np.swapaxes(mant, -3, -2) * np.array([1, -1])
    out = np.where(lower[..., None], mirrored, mant)
    diagonal = np.eye(size, dtype=bool)
    return np.where(diagonal[..., None] & (np.arange(2) == 1), 0, out)


def conj_transpose(mant):
    return np.swapaxes(np.asarray(mant, dtype=np.int64), -3, -2) * np.array([1, -1])


def multiply(a, b):
    """Multiply unit: a = (mant, x), b = (mant, x), result normalized."""
    (ma, xa), (mb, xb) = a, b
    re = ma[..., 0] @ mb[..., 0] - ma[..., 1] @ mb[..., 1]
    im = ma[..., 0] @ mb[..., 1] + ma[..., 1] @ mb[..., 0]
    return normalize(np.stack([re, im], axis=-1), np.asarray(xa) + np.asarray(xb) - 2 * MANT_FRAC)


def add(a, b, sign_a=1, sign_b=1):
    """Add unit: sign_a a + sign_b b at the larger exponent, result normalized."""
    (ma, xa), (mb, xb) = a, b
    xa = np.asarray(xa, dtype=np.int64)
    xb = np.asarray(xb, dtype=np.int64)
    x = np.maximum(xa, xb)
    shifted_a = ma >> np.minimum(x - xa, SHIFT_CAP)[..., None, None, None]
    shifted_b = mb >> np.minimum(x - xb, SHIFT_CAP)[..., None, None, None]
    return normalize(sign_a * shifted_a + sign_b * shifted_b, x - MANT_FRAC)


def to_complex(matrix):
    """Float value of a block floating-point matrix, for checks."""
    mant, x = matrix
    scale = np.exp2(np.asarray(x, dtype=np.float64) - MANT_FRAC)[..., None, None]
    return (mant[..., 0] + 1j * mant[..., 1]) * scale
