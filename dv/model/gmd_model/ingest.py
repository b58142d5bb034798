import numpy as np

from .formats import leading_zeros

NOISE_FLOOR = 16  # U0.32, 2^-28
W_ONE = 1 << 16  # whitening factor 1.0, U1.16
LAMBDA_MAX = (1 << 36) - 1
EXP_MAX = 15
ROW_LATENCY = 11  # last row beat taken to row 0 on rows


def noise_ready_latency(num_rx):
    return 2 * num_rx + 13


def rsqrt_seed_table():
    """SEED[i] for i = 16..63, U1.8, indexed directly by i (entries below 16 are unused)."""
    index = np.arange(64)
    table = np.floor(256.0 / np.sqrt((index + 0.5) / 64.0) + 0.5).astype(np.int64)
    table[:16] = 0
    return table


SEED = rsqrt_seed_table()


def round_bits(value, bits):
    """round_n(v) = (v + 2^(n-1)) >> n, element-wise on int64 arrays or ints."""
    value = np.asarray(value, dtype=np.int64)
    bits = np.asarray(bits, dtype=np.int64)
    return (value + (np.int64(1) << (bits - 1))) >> bits


def rsqrt(mant):
    """r, U2.20, of mantissas M in [2^18, 2^20) after two Newton-Raphson steps."""
    mant = np.asarray(mant, dtype=np.int64)
    y0 = SEED[mant >> 14]
    s0 = y0 * y0
    q0 = (mant * s0) >> 16
    t0 = 3 * (1 << 20) - q0
    y1 = (y0 * t0) >> 9
    s1 = (y1 * y1) >> 20
    q1 = (mant * s1) >> 20
    t1 = 3 * (1 << 20) - q1
    return (y1 * t1) >> 21


def whitening(noise, num_rx):
    """Whitening factors of one packet's noise beat.

    noise: int64 (NUM_RX,) U0.32 variances as on the port. Returns a dict with w (NUM_RX,)
    U1.16 and the floored variances X' (NUM_RX,) U0.32, both zero for antennas at or above
    num_rx, sigma_min2 (U0.32 int), the quietest antenna m and the per-antenna z, M and r.
    """
    noise = np.asarray(noise, dtype=np.int64)
    count = noise.shape[0]
    raised = np.maximum(noise[:num_rx], NOISE_FLOOR)
    quietest = int(np.argmin(raised))
    z = leading_zeros(raised, 32) >> 1
    mant = (raised << (2 * z)) >> 12
    r = rsqrt(mant)
    s_min = (int(mant[quietest]) * int(r[quietest])) >> 20
    w = np.zeros(count, dtype=np.int64)
    for antenna in range(num_rx):
        product = int(r[antenna]) * s_min
        shift = 24 + int(z[quietest]) - int(z[antenna])
        w[antenna] = min(W_ONE, (product + (1 << (shift - 1))) >> shift)
    variance = np.zeros(count, dtype=np.int64)
    variance[:num_rx] = raised
    return {"w": w, "sigma_min2": int(raised[quietest]), "m": quietest, "z": z, "mant": mant, "r": r,
            "noise_var": variance}


def normalize_rows(h, w, num_rx, num_streams):
    """Rows of subcarriers as ingest emits them.

    h: int64 (..., NUM_RX, NUM_STREAMS, 2) channel rows as on the port, w: (NUM_RX,) U1.16.
    Returns h_norm, h_fold (same shape, Q1.15) and e (...).
    """
    h = np.asarray(h, dtype=np.int64)
    rx_total, stream_total = h.shape[-3], h.shape[-2]
    used = np.zeros((rx_total, stream_total, 1), dtype=bool)
    used[:num_rx, :num_streams] = True
    w = np.asarray(w, dtype=np.int64)[:, None, None]

    # whitening, Q1.31
    v = np.where(used, w * h, 0)

    # block exponent
    u = np.where(v >= 0, v, -v - 1)
    merged = np.bitwise_or.reduce(u.reshape(u.shape[:-3] + (-1,)), axis=-1)
    e = np.minimum(EXP_MAX, leading_zeros(merged, 31))

    # emitted rows
    shifted = v << e[..., None, None, None]
    h_norm = np.minimum(32767, round_bits(shifted, 16))
    h_fold = round_bits(w * h_norm, 16)
    return h_norm, np.where(used, h_fold, 0), e


def tag_lambda(sigma_min2, e, floor):
    """lambda of the tag, unsigned with 30 fraction bits."""
    e = np.asarray(e, dtype=np.int64)
    scaled = (np.int64(sigma_min2) << (2 * e)) >> 2
    return np.minimum(LAMBDA_MAX, np.maximum(scaled, np.int64(floor)))


def ingest(noise, h, num_rx, num_streams, floor):
    """Whitening, normalized rows, e and lambda of every subcarrier of a packet.

    noise: (NUM_RX,) U0.32, h: int64 (sc, NUM_RX, NUM_STREAMS, 2) Q1.15, floor: U2.30.
    Every row carries its antenna's floored variance, so noise_var has shape (sc, NUM_RX).
    """
    white = whitening(noise, num_rx)
    h_norm, h_fold, e = normalize_rows(h, white["w"], num_rx, num_streams)
    variance = np.broadcast_to(white["noise_var"], e.shape + white["noise_var"].shape).copy()
    return {"w": white["w"], "sigma_min2": white["sigma_min2"], "h_norm": h_norm,
            "h_fold": h_fold, "e": e, "lambda": tag_lambda(white["sigma_min2"], e, floor),
            "noise_var": variance}
