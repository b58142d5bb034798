import numpy as np

QAM_CODES = (1, 2, 3, 4, 5)
QAM_NAMES = {1: "QPSK", 2: "16-QAM", 3: "64-QAM", 4: "256-QAM", 5: "1024-QAM"}


def axis_bits(code):
    """Bits per axis of a constellation code, 0 for an unknown code."""
    return int(code) if int(code) in QAM_CODES else 0


def symbol_bits(code):
    return 2 * axis_bits(code)


def levels(code):
    """Integer amplitudes a_i = 2i - (2^c - 1), indexed by level i."""
    count = 1 << axis_bits(code)
    return 2 * np.arange(count, dtype=np.int64) - (count - 1)


def gray_labels(code):
    """Gray label of every level, g = i ^ (i >> 1)."""
    index = np.arange(1 << axis_bits(code), dtype=np.int64)
    return index ^ (index >> 1)


def level_bits(code):
    """Bit table of one axis, shape (levels, c), MSB first."""
    bits = axis_bits(code)
    labels = gray_labels(code)
    return np.stack([(labels >> (bits - 1 - b)) & 1 for b in range(bits)], axis=1).astype(np.int8)


def k_mod(code):
    """Scale that gives the constellation unit average energy."""
    return 1.0 / np.sqrt(2.0 * (4.0 ** axis_bits(code) - 1.0) / 3.0)


def level_of_label(code):
    """Level index of every Gray label."""
    labels = gray_labels(code)
    inverse = np.empty_like(labels)
    inverse[labels] = np.arange(labels.size)
    return inverse


def map_bits(bits, code):
    """Normalized symbols of bit groups, bits shape (..., 2c): I bits MSB first, then Q bits."""
    bits = np.asarray(bits, dtype=np.int64)
    count = axis_bits(code)
    weights = 1 << np.arange(count - 1, -1, -1)
    label_i = (bits[..., :count] * weights).sum(axis=-1)
    label_q = (bits[..., count:] * weights).sum(axis=-1)
    to_level = level_of_label(code)
    amp = levels(code)
    return k_mod(code) * (amp[to_level[label_i]] + 1j * amp[to_level[label_q]])


def random_symbols(rng, code, shape):
    """Uniform random bits and their normalized symbols, bits shape (*shape, 2c)."""
    bits = rng.integers(0, 2, size=tuple(shape) + (symbol_bits(code),), dtype=np.int8)
    return map_bits(bits, code), bits


def slice_levels(value, code):
    """Level index nearest to a normalized axis value."""
    count = 1 << axis_bits(code)
    index = np.floor((np.asarray(value) / k_mod(code) + count) / 2.0)
    return np.clip(index, 0, count - 1).astype(np.int64)


def points(code):
    """Every normalized point and its bit pattern, ordered by (I level, Q level)."""
    count = 1 << axis_bits(code)
    amp = k_mod(code) * levels(code)
    table = level_bits(code)
    index_i, index_q = np.meshgrid(np.arange(count), np.arange(count), indexing="ij")
    symbols = (amp[index_i] + 1j * amp[index_q]).ravel()
    bits = np.concatenate([table[index_i.ravel()], table[index_q.ravel()]], axis=1)
    return symbols, bits
