import numpy as np

from . import blockfloat as bf
from . import inv_post, ldl, state
from .formats import CPL_W, FEXP_W, FMANT_W, G_EXP_W, G_MANT_W, P_FRAC, saturate, ufloat_pack, ufloat_unpack

BLOCK = 4
Q_SHIFT = 7  # Q1.15 to a mantissa with 22 fraction bits
G_MANT_MAX = (1 << (G_MANT_W - 1)) - 1


def lambda_mant(lam, x):
    """lambda at a request exponent x, saturated to 24 bits."""
    lam = np.asarray(lam, dtype=np.int64)
    k = 8 + np.asarray(x, dtype=np.int64)
    right = np.clip(k, 1, 62)
    rounded = (lam + (np.int64(1) << (right - 1))) >> right
    # Any nonzero lambda shifted left by 28 or more saturates, so larger shifts are cut there.
    shifted = np.where(k <= -28, np.where(lam > 0, 1 << 28, 0), lam << np.clip(-k, 0, 27))
    value = np.where(k > 0, rounded, shifted)
    return np.minimum(value, (1 << 24) - 1)


def convert_hermitian(block):
    """A or D from P: normalized over the upper triangle, diagonal imaginary parts zero."""
    diagonal = np.eye(BLOCK, dtype=bool)
    block = np.where(diagonal[..., None] & (np.arange(2) == 1), 0, block)
    upper = np.triu(np.ones((BLOCK, BLOCK), dtype=bool))
    return bf.normalize(block, np.full(block.shape[:-3], -P_FRAC), mask=upper)


def q_blocks(h_fold, num_rx_build, num_streams_build):
    """Q_sa = 4x4 blocks of H_f^H as (mant, x), indexed [s][a]."""
    h = np.asarray(h_fold, dtype=np.int64)
    lead = h.shape[:-3]
    rx_blocks = 2 if num_rx_build > BLOCK else 1
    stream_blocks = 2 if num_streams_build > BLOCK else 1
    padded = np.zeros(lead + (BLOCK * rx_blocks, BLOCK * stream_blocks, 2), dtype=np.int64)
    padded[..., :h.shape[-3], :h.shape[-2], :] = h
    # H_f^H entry (stream, antenna) = conj(h_fold[antenna][stream])
    herm = np.swapaxes(padded, -3, -2) * np.array([1, -1])
    zero_exp = np.zeros(lead, dtype=np.int64)
    return [[(herm[..., BLOCK * s:BLOCK * (s + 1), BLOCK * a:BLOCK * (a + 1), :] << Q_SHIFT, zero_exp)
             for a in range(rx_blocks)] for s in range(stream_blocks)]


def core_call(matrix, lam, stream_base, num_streams):
    """One LDL^H core request from a (mant, x) matrix; the lower triangle is not sent."""
    mant, x = matrix
    mant = np.where(np.eye(BLOCK, dtype=bool)[..., None] & (np.arange(2) == 1), 0, mant)
    pad = np.broadcast_to(stream_base + np.arange(BLOCK) >= num_streams, np.shape(x) + (BLOCK,))
    return ldl.ldl_core(mant, x, lambda_mant(lam, x), pad)


def aligned_rows(blocks):
    """Aligned components m' (..., S, RX, 2) of G's rows, with each row's x (..., S) and p (..., S).

    x is the larger of the row's block exponents, without the block exponent e of the ingest.
    """
    rows_comp = []
    rows_x = []
    rows_p = []
    for stream_block in blocks:
        exps = np.stack([x for _, x in stream_block], axis=-1)
        x = exps.max(axis=-1)
        aligned = [m >> np.minimum(x - xa, bf.SHIFT_CAP)[..., None, None, None] for m, xa in stream_block]
        aligned = np.concatenate(aligned, axis=-2)  # (..., 4, RX, 2)
        u = np.where(aligned >= 0, aligned, -aligned - 1)
        merged = np.bitwise_or.reduce(u.reshape(u.shape[:-2] + (-1,)), axis=-1)  # (..., 4)
        rows_comp.append(aligned)
        rows_x.append(np.repeat(x[..., None], BLOCK, axis=-1))
        rows_p.append(bf.bitlen(merged))
    return np.concatenate(rows_comp, axis=-3), np.concatenate(rows_x, axis=-1), np.concatenate(rows_p, axis=-1)


def g_rows(blocks, e):
    """Rows of G (mant (..., S, RX, 2) 12-bit, g_exp (..., S)) from the G_sa blocks."""
    aligned, x, p = aligned_rows(blocks)
    r = (p - (G_MANT_W - 1))[..., None, None]
    right = np.clip(r, 1, 62)
    rounded = np.minimum((aligned + (np.int64(1) << (right - 1))) >> right, G_MANT_MAX)
    mant = np.where(r > 0, rounded, aligned << np.clip(-r, 0, 62))
    zero = np.all(aligned == 0, axis=(-2, -1))
    g_exp = np.clip(x + p - bf.MANT_FRAC + np.asarray(e)[..., None],
                    -(1 << (G_EXP_W - 1)), (1 << (G_EXP_W - 1)) - 1)
    return np.where(zero[..., None, None], 0, mant), np.where(zero, 0, g_exp)


def invert(p, h_fold, e, lam, num_streams, num_rx_build, num_streams_build):
    """Inverter of a batch of subcarriers, bit for bit.

    p: int64 (n, S, S, 2) full Gram matrices (as from gram.gram), h_fold: int64 (n, NUM_RX, S, 2),
    e, lam: int64 (n,) from the tag, num_streams: int of the packet.
    Returns a dict of int64 arrays: g (n, S, NUM_RX, 2), g_exp (n, S), the post-processing
    inputs diag_mant (n, S) and diag_exp (n, S), clamped (n,) from the core calls, and the
    intermediate matrices.
    """
    p = np.asarray(p, dtype=np.int64)
    count = p.shape[0]
    lam = np.asarray(lam, dtype=np.int64)
    q = q_blocks(h_fold, num_rx_build, num_streams_build)
    rx_blocks = len(q[0])
    trace = {}

    if num_streams_build > BLOCK:
        a = convert_hermitian(p[:, :BLOCK, :BLOCK])
        d = convert_hermitian(p[:, BLOCK:, BLOCK:])
        b = bf.normalize(p[:, :BLOCK, BLOCK:], np.full(count, -P_FRAC))
        a_inv, clamped_a = core_call(a, lam, 0, num_streams)
        a_inv_h = (bf.hermitian(a_inv[0]), a_inv[1])
        x = bf.multiply((bf.conj_transpose(b[0]), b[1]), a_inv_h)
        xb = bf.multiply(x, b)
        e_mat = bf.add((bf.hermitian(d[0]), d[1]), xb, 1, -1)
        e_inv, clamped_e = core_call(e_mat, lam, BLOCK, num_streams)
        e_inv_h = (bf.hermitian(e_inv[0]), e_inv[1])
        y = bf.multiply(e_inv_h, x)
        z = bf.multiply((bf.conj_transpose(x[0]), x[1]), y)
        f = bf.add(a_inv_h, z)
        y_h = (bf.conj_transpose(y[0]), y[1])
        blocks = [[bf.add(bf.multiply(f, q[0][blk]), bf.multiply(y_h, q[1][blk]), 1, -1)
                   for blk in range(rx_blocks)],
                  [bf.add(bf.multiply(y, q[0][blk]), bf.multiply(e_inv_h, q[1][blk]), -1, 1)
                   for blk in range(rx_blocks)]]
        diag_mant = np.concatenate([np.diagonal(f[0][..., 0], axis1=-2, axis2=-1),
                                    np.diagonal(e_inv[0][..., 0], axis1=-2, axis2=-1)], axis=-1)
        diag_exp = np.concatenate([np.repeat(f[1][:, None], BLOCK, axis=1),
                                   np.repeat(e_inv[1][:, None], BLOCK, axis=1)], axis=-1)
        clamped = clamped_a | clamped_e
        trace.update(a=a, b=b, d=d, a_inv=a_inv, x=x, xb=xb, e=e_mat, e_inv=e_inv, y=y, z=z, f=f)
    else:
        size = p.shape[-2]
        padded = np.zeros((count, BLOCK, BLOCK, 2), dtype=np.int64)
        padded[:, range(BLOCK), range(BLOCK), 0] = 1 << P_FRAC
        padded[:, :size, :size] = p
        a = convert_hermitian(padded)
        a_inv, clamped = core_call(a, lam, 0, num_streams)
        a_inv_h = (bf.hermitian(a_inv[0]), a_inv[1])
        blocks = [[bf.multiply(a_inv_h, q[0][blk]) for blk in range(rx_blocks)]]
        diag_mant = np.diagonal(a_inv[0][..., 0], axis1=-2, axis2=-1)[:, :size]
        diag_exp = np.repeat(a_inv[1][:, None], size, axis=1)
        trace.update(a=a, a_inv=a_inv)

    g, g_exp = g_rows(blocks, e)
    streams = p.shape[-2]
    rx = np.asarray(h_fold).shape[-3]
    trace.update(g_blocks=blocks, g_aligned=aligned_rows(blocks))
    return {"g": g[:, :streams, :rx], "g_exp": g_exp[:, :streams], "diag_mant": diag_mant,
            "diag_exp": diag_exp, "clamped": np.asarray(clamped, dtype=np.int64), "trace": trace}


def subcarrier_flags(inv, p, lam, num_streams, ill_shift):
    """Post-processing of invert()'s result and the inverter's ill-conditioned flag.

    p is the Gram matrix given to invert(). The flag is set when a core pivot was clamped or a
    used stream has P_kk [P^-1]_kk at or above 2^ill_shift. It is stored in inv["ill"], and the
    post-processing result is returned.
    """
    streams = inv["diag_mant"].shape[-1]
    p_diag = np.diagonal(np.asarray(p, dtype=np.int64)[..., 0], axis1=-2, axis2=-1)[:, :streams]
    post = inv_post.post(inv["diag_mant"], inv["diag_exp"], lam, num_streams, ill_shift, p_diag)
    inv["ill"] = inv["clamped"] | post["ill"]
    return post


# COUPLING TERMS AND FILTERED NOISE
CPL_SH_MAX = 15
NORM_MANT_W = 16  # |q| <= 2^16
GNOISE_EXP_W = 12
UFLOAT_MAX = ((1 << FMANT_W) - 1, (1 << (FEXP_W - 1)) - 1)


def inverse_entry(inv, sc, k, j):
    """[P^-1]_kj for k < j as (real mantissa, imaginary mantissa, matrix exponent), Python ints."""
    trace = inv["trace"]
    if "f" not in trace:
        mant, x = trace["a_inv"]
        real, imag = mant[sc, k, j]
    elif j < BLOCK:
        mant, x = trace["f"]
        real, imag = mant[sc, k, j]
    elif k >= BLOCK:
        mant, x = trace["e_inv"]
        real, imag = mant[sc, k - BLOCK, j - BLOCK]
    else:
        # minus the conjugate of Y's entry (j - 4, k)
        mant, x = trace["y"]
        real, imag = -mant[sc, j - BLOCK, k, 0], mant[sc, j - BLOCK, k, 1]
    return int(real), int(imag), int(x[sc])


def coupling_shift(products):
    """c_sh of a subcarrier from the exact products (L m, x) of its used pairs' components."""
    levels = [abs(value).bit_length() + x - 53 for value, x in products if value != 0]
    if not levels:
        return CPL_SH_MAX
    return min(CPL_SH_MAX, max(0, -max(levels) - 2))


def stored_component(value, x, c_sh):
    """sat_10(round(L m / 2^(42 - x - c_sh)))."""
    shift = 42 - x - c_sh
    rounded = (value + (1 << (shift - 1))) >> shift if shift > 0 else value << -shift
    return saturate(rounded, CPL_W)


def noise_float(n, weight):
    """N_k = n x 2^weight as a mantissa and a gnoise_t exponent, unclamped, n a non-negative Python int."""
    if n <= 0:
        return 0, 0
    b = n.bit_length()
    mant = (n + (1 << (b - 17))) >> (b - 16) if b > 16 else n << (16 - b)
    exp = b + weight - 1
    if mant == 1 << FMANT_W:
        mant, exp = 1 << (FMANT_W - 1), exp + 1
    if not -(1 << (GNOISE_EXP_W - 1)) <= exp < 1 << (GNOISE_EXP_W - 1):
        raise ValueError(f"filtered noise exponent {exp} outside gnoise_t")
    return mant, exp


def stored_noise(mant, exp, bias_exp):
    """The state's noise N_k x 4^(b_e + 1) as a ufloat_t (mant, exp), from noise_float() and b_e."""
    # A zero N_k is stored as zero. Scaling its exponent would clamp it to the largest value at b_e >= 15.
    if mant == 0:
        return 0, 0
    exp += 2 * bias_exp + 2
    if exp < -(1 << (FEXP_W - 1)):
        return 0, 0
    if exp > UFLOAT_MAX[1]:
        return UFLOAT_MAX
    return mant, exp


def noise_value(noise, bias):
    """N_k in float from the state's noise and bias fields, (..., 2) (mant, exp) arrays."""
    noise = np.asarray(noise, dtype=np.int64)
    bias_exp = np.asarray(bias, dtype=np.int64)[..., 1]
    return noise[..., 0] * np.exp2(noise[..., 1] - 15.0 - 2.0 * bias_exp - 2.0)


def row_norm(aligned, x, p, e, variance):
    """Filtered noise of one row as (n_k, weight), N_k = n_k x 2^weight, Python ints.

    aligned holds the row's components (RX, 2) before G is rounded, and variance the floored
    U0.32 variance X' of each antenna (0 above num_rx). The components are rounded to 16 bits
    of magnitude, and every antenna's |q|^2 is weighted by its own X', so the sum is exact and
    has no cancellation.
    """
    comp = [[int(v) for v in antenna] for antenna in aligned]
    if not any(any(antenna) for antenna in comp):
        return 0, 0
    r = int(p) - NORM_MANT_W
    if r > 0:
        q = [[(v + (1 << (r - 1))) >> r for v in antenna] for antenna in comp]
    else:
        q = [[v << -r for v in antenna] for antenna in comp]
    n = sum((re * re + im * im) * int(x_r) for (re, im), x_r in zip(q, variance))
    return n, 2 * int(x) + 2 * int(p) + 2 * int(e) - 108


def filtered_noise(inv, e, variance, num_streams):
    """N_k of every used stream as noise_float() pairs, int64 (n, S, 2), from G's rows before their
    rounding and the rows' variances (n, NUM_RX)."""
    aligned, x, p = inv["trace"]["g_aligned"]
    count, streams, rx_padded, _ = aligned.shape
    variance = np.asarray(variance, dtype=np.int64).reshape(count, -1)
    padded = np.zeros((count, rx_padded), dtype=np.int64)
    padded[:, :variance.shape[-1]] = variance
    e = np.broadcast_to(np.asarray(e, dtype=np.int64), (count,))
    noise = np.zeros((count, streams, 2), dtype=np.int64)
    for sc in range(count):
        for k in range(num_streams):
            n, weight = row_norm(aligned[sc, k], x[sc, k], p[sc, k], e[sc], padded[sc])
            noise[sc, k] = noise_float(n, weight)
    return noise


def coupling_terms(inv, lam, num_streams):
    """c_sh (n,) and the stored pairs {(k, j): (real, imag)} per subcarrier."""
    count = inv["g"].shape[0]
    shifts = np.zeros(count, dtype=np.int64)
    couplings = []
    for sc in range(count):
        big_l = int(lam[sc])
        products = {}
        for k in range(num_streams):
            for j in range(k + 1, num_streams):
                real, imag, x = inverse_entry(inv, sc, k, j)
                products[(k, j)] = ((big_l * real, x), (big_l * imag, x))
        c_sh = coupling_shift([part for pair in products.values() for part in pair])
        couplings.append({pair: tuple(stored_component(value, x, c_sh) for value, x in parts)
                          for pair, parts in products.items()})
        shifts[sc] = c_sh
    return shifts, couplings


def state_words(p, h_fold, e, lam, variance, num_streams, ill_shift, num_rx_build, num_streams_build):
    """Both state words of every subcarrier, as the inverter writes them.

    Arguments as for invert(), the rows' floored variances (n, NUM_RX) and the packet's
    ill_shift. Returns ([(word0, word1)] Python ints per subcarrier, ill (n,), the invert()
    result and the post-processing result). The coupling terms and the filtered noise are
    added to the invert() result as c_sh, coupling and noise.
    """
    inv = invert(p, h_fold, e, lam, num_streams, num_rx_build, num_streams_build)
    post = subcarrier_flags(inv, p, lam, num_streams, ill_shift)
    inv["c_sh"], inv["coupling"] = coupling_terms(inv, lam, num_streams)
    inv["noise"] = filtered_noise(inv, e, variance, num_streams)
    words = []
    for sc in range(inv["g"].shape[0]):
        streams = []
        for k in range(num_streams_build):
            used = k < num_streams
            g = [tuple(int(v) for v in inv["g"][sc, k, j]) if used else (0, 0) for j in range(num_rx_build)]
            bias = int(post["bias"][sc, k]) if used else 0
            mant, exp = (int(v) for v in inv["noise"][sc, k])
            noise = stored_noise(mant, exp, ufloat_unpack(bias)[1]) if used else (0, 0)
            streams.append(state.StreamState(g=g, g_exp=int(inv["g_exp"][sc, k]) if used else 0,
                                             bias=bias, noise=ufloat_pack(*noise)))
        entry = state.SubcarrierState(streams=streams, order=[int(v) for v in post["order"][sc]],
                                      ill=int(inv["ill"][sc]), c_sh=int(inv["c_sh"][sc]),
                                      coupling=inv["coupling"][sc])
        words.append(tuple(state.pack_words(entry, num_rx_build, num_streams_build)))
    return words, inv["ill"].copy(), inv, post
