import numpy as np

from . import constellation, soft_sym
from .formats import LLR_MAX, LLR_SCALE_FRAC


def whiten(h, noise_var):
    """Whitened channel W H and the common noise variance, w_k = sqrt(sigma_min^2 / sigma_k^2)."""
    noise_var = np.asarray(noise_var, dtype=np.float64)
    sigma2 = noise_var.min()
    weights = np.sqrt(sigma2 / noise_var)
    return h * weights[:, None], weights, sigma2


def mmse(h, noise_var, lam=None):
    """Float64 MMSE of every subcarrier of h, shape (..., rx, streams).

    Returns G (on the raw received vector), diag(P^-1), the bias mu and the post-detection
    SINR, with lambda = sigma^2 of the whitened system, and which streams have gain.
    lam (...) replaces that lambda, as where REG_FLOOR binds, and the SINR is then mu^2 over
    the filtered noise of every antenna plus the interference lambda [P^-1]_kj leaves.
    """
    h_white, weights, sigma2 = whiten(h, noise_var)
    streams = h.shape[-1]
    lam_matrix = sigma2 if lam is None else np.asarray(lam, dtype=np.float64)[..., None, None]
    gram = np.conj(np.swapaxes(h_white, -1, -2)) @ h_white + lam_matrix * np.eye(streams)
    p_inv = np.linalg.inv(gram)
    g = p_inv @ np.conj(np.swapaxes(h_white, -1, -2)) * weights
    p_inv_diag = np.real(np.diagonal(p_inv, axis1=-2, axis2=-1))
    lam_diag = sigma2 if lam is None else lam_matrix[..., 0]

    # A zero column has mu = [P^-1 H^H H]_kk = 0 exactly, where 1 - lambda [P^-1]_kk only rounds
    # near it, so such a stream gets mu and SINR of zero.
    gain = np.any(h_white != 0, axis=-2)
    mu = np.where(gain, 1.0 - lam_diag * p_inv_diag, 0.0)
    if lam is None:
        sinr = np.where(gain, 1.0 / (sigma2 * p_inv_diag) - 1.0, 0.0)
    else:
        noise = (np.abs(g) ** 2 * np.asarray(noise_var, dtype=np.float64)).sum(axis=-1)
        interference = (np.abs(lam_matrix * p_inv * (1.0 - np.eye(streams))) ** 2).sum(axis=-1)
        sinr = divide_with_gain(mu**2, noise + interference, gain)
    return {"g": g, "p_inv": p_inv, "p_inv_diag": p_inv_diag, "mu": mu, "sinr": sinr,
            "sigma2": sigma2, "lambda": lam_diag, "gain": gain}


def divide_with_gain(numerator, denominator, gain):
    """numerator / denominator on streams with gain, zero without, and no 0 / 0 on the way."""
    numerator, denominator, gain = np.broadcast_arrays(numerator, denominator, gain)
    out = np.zeros(numerator.shape, dtype=np.result_type(numerator, denominator))
    return np.divide(numerator, denominator, out=out, where=gain)


def unbiased_estimates(h, y, noise_var):
    """Unbiased MMSE estimates x = (G y) / mu and the SINR, per vector.

    h has shape (sc, rx, streams) and y (sym, sc, rx).
    """
    result = mmse(h, noise_var)
    biased = np.einsum("csr,ncr->ncs", result["g"], y)
    return divide_with_gain(biased, result["mu"], result["gain"]), result["sinr"]


def mmse_with_priors(h, y, noise_var, priors, qam, llr_scale, coupling_format=None, lam=None):
    """Float64 MMSE with soft interference cancellation from priors, per vector.

    h (sc, rx, S), y (sym, sc, rx) and noise_var (rx,) are the quantized port values, priors
    int64 (sym, sc, bits) the prior records in record order (-128 read as -127), qam the code of
    every stream and llr_scale the pass's U4.4 scale. The first-pass filter G and
    c_kj = lambda [P^-1]_kj cancel x_bar_j of every other stream, and the SINR of the unbiased
    estimate counts the filtered noise and the residual of each x_j - x_bar_j at variance v_j.
    coupling_format, if given, maps the coupling matrices (sc, S, S) to the values used, and
    lam (sc,) is the regularization of mmse().
    Returns the unbiased estimates (sym, sc, S) and their SINR (sym, sc, S).
    """
    result = mmse(h, noise_var, lam)
    streams = h.shape[-1]
    lam_matrix = result["sigma2"] if lam is None else result["lambda"][..., None]
    coupling = lam_matrix * result["p_inv"] * (1.0 - np.eye(streams))
    if coupling_format is not None:
        coupling = coupling_format(coupling)
    noise = (np.abs(result["g"]) ** 2 * np.asarray(noise_var, dtype=np.float64)).sum(axis=-1)

    # soft symbols of every stream
    priors = np.asarray(priors)
    xbar = np.zeros(priors.shape[:-1] + (streams,), dtype=np.complex128)
    variance = np.ones(priors.shape[:-1] + (streams,))
    first = 0
    for stream in range(streams):
        code = int(qam[stream])
        xbar[..., stream], variance[..., stream] = soft_sym.exact_soft(
            priors[..., first:first + 2 * code], code, llr_scale)
        first += 2 * code

    biased = np.einsum("csr,ncr->ncs", result["g"], y) + np.einsum("ckj,ncj->nck", coupling, xbar)
    residual = noise + np.einsum("ckj,ncj->nck", np.abs(coupling) ** 2, variance)
    return (divide_with_gain(biased, result["mu"], result["gain"]),
            divide_with_gain(result["mu"] ** 2, residual, result["gain"]))


def error_sinr(estimates, x):
    """Error-vector SINR per stream, E|x|^2 / E|x_hat - x|^2 over the leading axes."""
    axes = tuple(range(estimates.ndim - 1))
    error = np.mean(np.abs(estimates - x) ** 2, axis=axes)
    return np.mean(np.abs(x) ** 2, axis=axes) / error


def axis_distance_gaps(value, code):
    """Per-bit min distance with bit 1 minus min distance with bit 0, on one axis.

    value holds normalized axis amplitudes. Returns shape (..., c), MSB first.
    """
    amp = constellation.k_mod(code) * constellation.levels(code)
    table = constellation.level_bits(code).astype(bool)
    dist = (np.asarray(value)[..., None] - amp) ** 2
    gaps = []
    for bit in range(constellation.axis_bits(code)):
        ones = table[:, bit]
        gaps.append(dist[..., ones].min(axis=-1) - dist[..., ~ones].min(axis=-1))
    return np.stack(gaps, axis=-1)


def maxlog_stream(estimate, sinr, code):
    """Max-log LLRs of one stream under the Gaussian model of the unbiased estimate.

    The estimate's error is taken as circular Gaussian with variance 1 / SINR, so every axis
    is demapped on its own and LLR = SINR x (d_min(b=1) - d_min(b=0)). Returns (..., 2c) in
    the record's bit order, I bits MSB first, then Q bits.
    """
    sinr = np.asarray(sinr)[..., None]
    gap_i = axis_distance_gaps(np.real(estimate), code)
    gap_q = axis_distance_gaps(np.imag(estimate), code)
    return sinr * np.concatenate([gap_i, gap_q], axis=-1)


def maxlog_brute(estimate, variance, code):
    """Max-log LLRs over all M points in two dimensions, for checking maxlog_stream."""
    symbols, bits = constellation.points(code)
    dist = np.abs(np.asarray(estimate)[..., None] - symbols) ** 2
    llrs = []
    for bit in range(bits.shape[1]):
        ones = bits[:, bit] == 1
        llrs.append(dist[..., ones].min(axis=-1) - dist[..., ~ones].min(axis=-1))
    return np.stack(llrs, axis=-1) / np.asarray(variance)[..., None]


def maxlog_record(estimates, sinr, qam):
    """Float LLRs of every vector, streams concatenated in record order, shape (..., bits)."""
    parts = [maxlog_stream(estimates[..., s], sinr[..., s], qam[s]) for s in range(len(qam))]
    return np.concatenate(parts, axis=-1)


def scale_llrs(llrs, llr_scale):
    """Float LLRs times the packet's LLR scale (U4.4 code), saturated to the 8-bit range."""
    return np.clip(np.asarray(llrs) * llr_scale / 2.0**LLR_SCALE_FRAC, -LLR_MAX, LLR_MAX)


def hard_bits(llrs):
    """Hard decisions, bit 0 where the LLR is positive."""
    return (np.asarray(llrs) < 0).astype(np.int8)
