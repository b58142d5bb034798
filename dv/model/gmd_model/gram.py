import numpy as np

from .formats import P_FRAC

LATENCY = 4  # last row to gram.valid
PAD_ONE = 1 << P_FRAC


def upper_index(i, j, size):
    """Element of p_upper that holds entry (i, j), i <= j."""
    return i * size - i * (i - 1) // 2 + (j - i)


def gram(h_norm, lam, num_streams):
    """Regularized Gram matrix, bit for bit.

    h_norm: int64 (..., NUM_RX, NUM_STREAMS, 2) Q1.15, lam: int64 (...) tag lambda.
    Returns the full Hermitian P as int64 (..., S, S, 2) with 30 fraction bits. The unit
    sends only the upper triangle, see upper_triangle().
    """
    h = np.asarray(h_norm, dtype=np.int64)
    size = h.shape[-2]
    re, im = h[..., 0], h[..., 1]
    p_re = np.einsum("...ki,...kj->...ij", re, re) + np.einsum("...ki,...kj->...ij", im, im)
    p_im = np.einsum("...ki,...kj->...ij", re, im) - np.einsum("...ki,...kj->...ij", im, re)

    used = np.arange(size) < num_streams
    both = used[:, None] & used[None, :]
    p_re = np.where(both, p_re, 0)
    p_im = np.where(both, p_im, 0)
    diagonal = np.eye(size, dtype=bool)
    lam = np.asarray(lam, dtype=np.int64)[..., None, None]
    p_re = np.where(diagonal & both, p_re + lam, p_re)
    p_re = np.where(diagonal & ~both, PAD_ONE, p_re)
    p_im = np.where(diagonal, 0, p_im)
    return np.stack([p_re, p_im], axis=-1)


def upper_triangle(p):
    """p_upper order, (..., S (S + 1) / 2, 2), row-major over i <= j."""
    size = p.shape[-2]
    rows, cols = np.triu_indices(size)
    return p[..., rows, cols, :]


def from_upper(p_upper, size):
    """Full Hermitian P (..., S, S, 2) from p_upper (..., S (S + 1) / 2, 2)."""
    p_upper = np.asarray(p_upper, dtype=np.int64)
    rows, cols = np.triu_indices(size)
    full = np.zeros(p_upper.shape[:-2] + (size, size, 2), dtype=np.int64)
    full[..., rows, cols, :] = p_upper
    full[..., cols, rows, 0] = p_upper[..., 0]
    full[..., cols, rows, 1] = -p_upper[..., 1]
    return full
