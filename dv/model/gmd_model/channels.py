import zlib
from dataclasses import dataclass

import numpy as np

from . import constellation
from .formats import IQ_FRAC, IQ_W, NOISE_FRAC, NOISE_W, quantize


def seed_of(name):
    """Stable 32-bit seed of a readable name."""
    return zlib.crc32(name.encode("utf-8"))


def generator(name):
    return np.random.default_rng(seed_of(name))


def exp_correlation(size, rho):
    """Exponential correlation matrix, R_ij = rho^|i-j|."""
    index = np.arange(size)
    return float(rho) ** np.abs(index[:, None] - index[None, :])


def complex_normal(rng, shape, variance=1.0):
    scale = np.sqrt(np.asarray(variance, dtype=np.float64) / 2.0)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def channel_matrices(rng, count, num_rx, num_streams, rho=0.0):
    """count channel matrices with unit-power entries, Kronecker correlated when rho > 0."""
    white = complex_normal(rng, (count, num_rx, num_streams))
    if rho == 0.0:
        return white
    root_rx = np.linalg.cholesky(exp_correlation(num_rx, rho))
    root_tx = np.linalg.cholesky(exp_correlation(num_streams, rho))
    return root_rx @ white @ root_tx.conj().T


def noise_variances(rng, num_rx, num_streams, snr_db, spread_db=0.0):
    """Per-antenna noise variances for unit-power channel entries.

    snr_db is the average received SNR per antenna, num_streams x E|h|^2 / sigma^2, on the
    quietest possible antenna. Each antenna is raised by a uniform draw in [0, spread_db] dB.
    """
    base = num_streams / 10.0 ** (snr_db / 10.0)
    rise = rng.uniform(0.0, spread_db, num_rx) if spread_db > 0 else np.zeros(num_rx)
    return base * 10.0 ** (rise / 10.0)


@dataclass
class Link:
    """One packet's worth of channel, symbols and received vectors, in floats and port integers.

    Complex integer arrays have a last axis of two, real part first.
    """

    qam: np.ndarray  # code per stream
    h: np.ndarray  # (sc, rx, streams) complex, before port scaling
    noise_var: np.ndarray  # (rx,) before port scaling
    x: np.ndarray  # (sym, sc, streams) normalized symbols
    bits: list  # per stream, (sym, sc, 2c)
    y: np.ndarray  # (sym, sc, rx) complex, before port scaling
    scale: float  # port value = scale x float value
    h_port: np.ndarray  # (sc, rx, streams, 2) Q1.15
    y_port: np.ndarray  # (sym, sc, rx, 2) Q1.15
    noise_port: np.ndarray  # (rx,) U0.32

    @property
    def num_sc(self):
        return self.h.shape[0]

    @property
    def num_sym(self):
        return self.x.shape[0]

    @property
    def num_rx(self):
        return self.h.shape[1]

    @property
    def num_streams(self):
        return self.h.shape[2]

    def h_quantized(self):
        """Channel as the block sees it, in port units."""
        return (self.h_port[..., 0] + 1j * self.h_port[..., 1]) / 2.0**IQ_FRAC

    def y_quantized(self):
        return (self.y_port[..., 0] + 1j * self.y_port[..., 1]) / 2.0**IQ_FRAC

    def noise_quantized(self):
        return self.noise_port / 2.0**NOISE_FRAC


def to_port_iq(values, scale):
    scaled = np.asarray(values) * scale
    return np.stack([quantize(scaled.real, IQ_FRAC, IQ_W), quantize(scaled.imag, IQ_FRAC, IQ_W)], -1)


def make_link(name, num_rx, num_streams, qam, num_sc, num_sym, snr_db, rho=0.0, peak=0.9,
              spread_db=0.0, sc_gain=None, fit="all", h=None):
    """Random packet on a fixed seed derived from name.

    One scale per packet maps floats to the ports: the largest I or Q component of H and y
    over the whole packet lands at peak of full scale, and the noise variances are scaled by
    its square, so they are in the units of y^2. sc_gain, cycled over the subcarriers, scales
    each subcarrier's channel and not its noise, as a frequency-selective gain would. A
    subcarrier with gain g then peaks near g of the packet's peak, at snr_db + 20 log10(g).
    With fit="h" only H sets the scale, so H reaches peak and y may saturate. A given h
    (sc, rx, streams) replaces the random channel, and the noise still follows snr_db.
    """
    rng = generator(name)
    qam = np.broadcast_to(np.asarray(qam, dtype=np.int64), (num_streams,)).copy()

    random_h = channel_matrices(rng, num_sc, num_rx, num_streams, rho)
    h = random_h if h is None else np.asarray(h, dtype=np.complex128)
    if sc_gain is not None:
        gains = np.resize(np.asarray(sc_gain, dtype=np.float64), num_sc)
        h = h * gains[:, None, None]
    noise_var = noise_variances(rng, num_rx, num_streams, snr_db, spread_db)

    x = np.zeros((num_sym, num_sc, num_streams), dtype=np.complex128)
    bits = []
    for stream in range(num_streams):
        symbols, stream_bits = constellation.random_symbols(rng, qam[stream], (num_sym, num_sc))
        x[..., stream] = symbols
        bits.append(stream_bits)
    noise = complex_normal(rng, (num_sym, num_sc, num_rx), noise_var)
    y = np.einsum("crs,ncs->ncr", h, x) + noise

    largest = max(np.abs(h.real).max(), np.abs(h.imag).max())
    if fit == "all":
        largest = max(largest, np.abs(y.real).max(), np.abs(y.imag).max())
    scale = peak / largest
    noise_port = np.clip(np.floor(noise_var * scale**2 * 2.0**NOISE_FRAC + 0.5), 0,
                         2.0**NOISE_W - 1).astype(np.int64)
    return Link(qam=qam, h=h, noise_var=noise_var, x=x, bits=bits, y=y, scale=scale,
                h_port=to_port_iq(h, scale), y_port=to_port_iq(y, scale), noise_port=noise_port)

