import numpy as np

LATENCY = 13
SEED_BITS = 10


def rnd(value, shift):
    """floor((v + 2^(s-1)) / 2^s) for s > 0, v x 2^-s otherwise, on Python ints."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def bitlen(value):
    return int(value).bit_length()


def seed(index):
    """U1.9 seed of table entry index = 0..63."""
    return (2 * (1 << 17) + (129 + 2 * index)) // (2 * (129 + 2 * index))


SEEDS = [seed(index) for index in range(64)]


def iterate(x, y, in_w, a, b, a_out):
    """One Newton-Raphson step y (2 - x y) as gmd_recip forms it."""
    e = rnd(x * y, in_w + a - 1 - b)
    f = (1 << (b + 1)) - e
    return min(rnd(y * f, b + a - a_out), (1 << a_out) - 1)


def recip(x, in_w, out_w):
    """Reciprocal Y (U1.(out_w - 1)) of x (in_w bits, top bit set), about 2^(in_w + out_w - 1) / x."""
    x = int(x)
    assert x >> (in_w - 1) == 1, "recip input must have its top bit set"
    y = SEEDS[(x >> (in_w - 7)) - 64]
    y = iterate(x, y, in_w, SEED_BITS, 20, 20)
    return iterate(x, y, in_w, 20, out_w + 4, out_w)


# ARRAYS


def iterate_array(x, y, in_w, a, b, a_out):
    e = (x * y + (1 << (in_w + a - 2 - b))) >> (in_w + a - 1 - b)
    f = (1 << (b + 1)) - e
    return np.minimum((y * f + (1 << (b + a - a_out - 1))) >> (b + a - a_out), (1 << a_out) - 1)


def recip_array(x, in_w, out_w):
    """recip() of an int64 array, every entry with its top bit set."""
    x = np.asarray(x, dtype=np.int64)
    assert np.all(x >> (in_w - 1) == 1), "recip input must have its top bit set"
    y = np.asarray(SEEDS, dtype=np.int64)[(x >> (in_w - 7)) - 64]
    y = iterate_array(x, y, in_w, SEED_BITS, 20, 20)
    return iterate_array(x, y, in_w, 20, out_w + 4, out_w)
