import random

import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top import packets, regs
from top.env import long_holds, random_gaps
from top.packets import LARGE, SMALL, Packet, gmd_model, make_repass, with_priors
from top.test_drsd import arrival, budget
from top.test_prior import chain_problems, start_chains, wait_for_slot
from top.test_top import build_of, run_build

channels = gmd_model.channels
constellation = gmd_model.constellation
formats = gmd_model.formats
ingest = gmd_model.ingest
priors = gmd_model.priors
soft_sym = gmd_model.soft_sym
theory = gmd_model.theory

# TOLERANCE
# A weak stream's LLRs are checked against the float64 LLRs of every estimate and SINR that
# the error bounds below allow, so the band follows the formats and not the results.
EST_STEP = 2.0**-19  # Q5.19 biased estimate, rounded before and after the cancellation, over mu
G_STEP = 2.0**-11  # 12-bit G mantissas, sqrt(2 NUM_RX) times this of the row's norm
INVERSE_ERROR = 2.0**-20  # LDL^H residual bound over cond(P), on lambda [P^-1]_kj and so on mu
BIAS_STEP = 2.0**-15  # 16-bit bias mantissa, truncated
COUPLING_STEP = 2.0**-9  # two 10-bit coupling steps, for a c_sh one off the float64 level
SOFT_ERROR = 2.0**-12  # x_bar and v at LLR scale 1.0 (Soft-symbol unit)
NOISE_STEP = 2.0**-16  # 16-bit q of the rows that N_k is formed from, and the stored mantissa
SINR_ERROR = 2.0**-12  # V'' of 18 bits, V_m, bias and SINR of 16, the 20-bit reciprocal
OUT_STEP = 2.0**-14  # Q4.14 unbiased estimate
EST_MAX = ((1 << (formats.EST_W - 1)) - 1) / 2.0**formats.EST_FRAC
MU_POINTS = 9  # values of mu across its bound at which the band is evaluated
LLR_SLACK = 1  # the demapper's grid rounding and 16-bit scale mantissa
TIGHT_BAND = 8  # band width, in LLR steps, up to which a check counts as tight
MAX_EXAMPLES = 6

# Fixed tolerance, as in the model's weak-stream test
# record rounding, demapper grid and the Q5.19 biased estimate's step at lambda up to 2^17 sigma^2
LLR_TOLERANCE = 1.5
# SINR and bias where the weak column's power is at least 2^-17 of P's largest entry (24-bit blocks)
LLR_RELATIVE = 1 / 16

# REPORTED PACKET, AS PORT WORDS
REPORTED_FLOOR = 0x40000000  # 1.0
REPORTED_NOISE = 0x00002000  # 2^-19
REPORTED = {
    4: {"desc": (0x10420001, 0x00000009, 0x00020001),
        "rows": ((0x00006000, 0), (0x20000000, 0), (0, 0x00000040), (0, 0x0000FFC0)),
        "vectors": ((0x43E243E2, 0x16A1E95F, 0x002D002D, 0xFFD3FFD3),
                    (0x43E243E2, 0x16A1E95F, 0xFFD3002D, 0x002DFFD3))},
    8: {"desc": (0x10820001, 0x00000009, 0x00020001),
        "rows": ((0x00006000, 0), (0x20000000, 0), (0x00002000, 0), (0xE0000000, 0),
                 (0, 0x0000002D), (0, 0x0000FFD3), (0, 0x0000002D), (0, 0x0000FFD3)),
        "vectors": ((0x43E243E2, 0x16A1E95F, 0x16A116A1, 0xE95F16A1,
                     0x00200020, 0xFFE0FFE0, 0x00200020, 0xFFE0FFE0),
                    (0x43E243E2, 0x16A1E95F, 0x16A116A1, 0xE95F16A1,
                     0xFFE00020, 0x0020FFE0, 0xFFE00020, 0x0020FFE0))},
}
REPORTED_WEAK = 1

# SWEEP
SWEEP_SYM = 2
LLR_SCALE = 16  # 1.0, where the soft-symbol bound holds
STRONG_PEAK = 0.7  # largest strong component, before the scale of a setting
COUPLING = (0.05, 0.3)  # range of the weak columns' mixing


# KNOWN FAILURES
BELOW_BLOCKS = (2,)  # settings by index
ESTIMATE_STEP = (6, 8)
BELOW_BLOCKS_REASON = (
    "At REG_FLOOR 2^-10 with the noise at its floor, the weak columns' power is 2^-20 to 2^-26 "
    "of P's largest entry, within a few steps of P's 24-bit blocks beside the strong columns. The "
    "weak streams' bias is zero (SINR 0) or gives a mu 0.006 to 1.8 times float64, and their "
    "coupling terms are zero, so T and the cancellation are lost. The G rows and N_k stay within "
    "0.1 % of float64")
ESTIMATE_STEP_REASON = (
    "At REG_FLOOR 1.0 and just under 4, lambda is about 2^19 sigma^2 and the weak streams' mu "
    "is 2^-18 to 2^-15, a few steps of lambda [P^-1]_kk. The biased estimate is then only 1 to "
    "22 steps of its Q5.19 format and the bias a few percent off, so LLRs of a few units miss "
    "the fixed tolerance")


class OffFloat(Exception):
    """Weak-stream LLRs beyond the fixed tolerance of float64, in settings where a format
    limit of the specification puts them."""


class Setting:
    """REG_FLOOR, the noise beats of the weak and strong antennas and the weak SINR by subcarrier.

    scale shrinks the whole channel, so that the block exponent raises the noise at its
    floor against REG_FLOOR.
    """

    def __init__(self, name, floor, weak_noise, strong_noise, sinr, scale=1.0):
        self.name = name
        self.floor = floor
        self.weak_noise = weak_noise
        self.strong_noise = strong_noise
        self.sinr = sinr
        self.scale = scale


SETTINGS = (
    Setting("REG_FLOOR 2^-12 at the noise floor", 0x00040000, 0, 0x40, (16, 32, 64, 100),
            scale=2.0**-6),
    Setting("REG_FLOOR 2^-12, weak |h|^2 about 2^-15 at SINR 16", 0x00040000, 0x2000, 0x4000,
            (0.25, 1, 4, 16, 100)),
    Setting("REG_FLOOR 2^-10 at the noise floor", 0x00100000, 0, 0, (4, 16, 64, 100)),
    Setting("REG_FLOOR 2^-5, not far above the noise", 0x02000000, 0x40000, 0x40000,
            (0.25, 1, 4, 16, 100)),
    Setting("REG_FLOOR 0.25", 0x10000000, 0x2000, 0x2000, (1, 4, 16, 64, 100)),
    Setting("REG_FLOOR 1.0 at 2^16 times the noise", 0x40000000, 0x10000, 0x10000,
            (0.25, 0.5, 1, 2, 4)),
    Setting("REG_FLOOR 1.0", 0x40000000, 0x2000, 0x3000, (2, 4, 8, 16, 64)),
    Setting("REG_FLOOR 2.0", 0x80000000, 0x4000, 0x4000, (1, 4, 16, 64, 100)),
    Setting("REG_FLOOR just under 4", 0xFFFFFFFF, 0x8000, 0x8000, (2, 4, 16, 32, 100)),
    Setting("REG_FLOOR 2^-20, not binding", 0x00000400, 0x400000, 0x400000,
            (0.25, 1, 4, 16, 100)),
)

# (strong streams, their antennas, weak streams, their antennas) by build size
SHAPES = {4: ((1, 2, 2, 2), (2, 2, 2, 2), (1, 1, 3, 3), (1, 2, 1, 2)),
          8: ((2, 4, 3, 4), (4, 4, 4, 4), (1, 4, 1, 4), (3, 3, 3, 5), (2, 2, 4, 6))}


# REPORTED PACKET
def unpack_iq(word):
    return formats.unpack_complex(word, formats.IQ_W)


def port_link(h_port, y_port, noise_port, qam, x=None, bits=None):
    """A link whose port values are given, with the float values read back from them."""
    num_sym, num_sc = y_port.shape[:2]
    streams = h_port.shape[2]
    if x is None:
        x = np.zeros((num_sym, num_sc, streams), dtype=np.complex128)
        bits = [np.zeros((num_sym, num_sc, 2 * code), dtype=np.int8) for code in qam]
    noise_var = np.maximum(noise_port, ingest.NOISE_FLOOR) / 2.0**formats.NOISE_FRAC
    link = channels.Link(qam=np.asarray(qam, dtype=np.int64), h=None, noise_var=noise_var, x=x,
                         bits=bits, y=None, scale=1.0, h_port=h_port, y_port=y_port,
                         noise_port=np.asarray(noise_port, dtype=np.int64))
    link.h = link.h_quantized()
    link.y = link.y_quantized()
    return link


def reported_packet(pkt_id, build, num_rx):
    words = REPORTED[num_rx]
    h_port = np.zeros((1, num_rx, 2, 2), dtype=np.int64)
    for antenna, row in enumerate(words["rows"]):
        for stream, word in enumerate(row):
            h_port[0, antenna, stream] = unpack_iq(word)
    y_port = np.zeros((len(words["vectors"]), 1, num_rx, 2), dtype=np.int64)
    for sym, vector in enumerate(words["vectors"]):
        for antenna, word in enumerate(vector):
            y_port[sym, 0, antenna] = unpack_iq(word)
    link = port_link(h_port, y_port, np.full(num_rx, REPORTED_NOISE), [1, 1])
    return packets.run_model(Packet(pkt_id, link, build, reg_floor=REPORTED_FLOOR))


def reported_beats(num_rx):
    words = REPORTED[num_rx]
    noise = sum(REPORTED_NOISE << (formats.NOISE_W * lane) for lane in range(num_rx))
    rows = [sum(word << (formats.CPLX_W * lane) for lane, word in enumerate(row))
            for row in words["rows"]]
    vec = [sum(word << (formats.CPLX_W * lane) for lane, word in enumerate(vector))
           for vector in words["vectors"]]
    return [noise] + rows, vec


# SWEEP CHANNELS
def weak_link(name, setting, shape, qam):
    """Strong streams alone on their own antennas, and coupled weak streams on the others.

    Each strong stream takes every n-th strong antenna, so the strong columns are orthogonal
    after rounding too, and the weak columns are orthonormal ones mixed by up to the COUPLING
    range. Weak stream k of subcarrier n gets |h|^2 of about setting.sinr[n] times its
    antennas' noise, so that its SINR without priors is about that less the coupling.
    """
    strong, strong_rx, weak, weak_rx = shape
    rng = channels.generator(name)
    num_rx = strong_rx + weak_rx
    num_sc = len(setting.sinr)
    streams = strong + weak
    noise_port = np.zeros(num_rx, dtype=np.int64)
    for antenna in range(num_rx):
        beat = setting.strong_noise if antenna < strong_rx else setting.weak_noise
        noise_port[antenna] = int(beat * rng.uniform(1.0, 1.5))
    noise_var = np.maximum(noise_port, ingest.NOISE_FLOOR) / 2.0**formats.NOISE_FRAC

    h = np.zeros((num_sc, num_rx, streams), dtype=np.complex128)
    for sc, sinr in enumerate(setting.sinr):
        for stream in range(strong):
            rows = np.arange(stream, strong_rx, strong)
            column = channels.complex_normal(rng, len(rows))
            peak = np.abs(np.concatenate([column.real, column.imag])).max()
            h[sc, rows, stream] = column * STRONG_PEAK * setting.scale / peak
        basis, _ = np.linalg.qr(channels.complex_normal(rng, (weak_rx, weak)))
        mix = np.eye(weak) + rng.uniform(*COUPLING) * channels.complex_normal(rng, (weak, weak))
        np.fill_diagonal(mix, 1.0)
        columns = basis @ mix
        power = sinr * noise_var[strong_rx:].mean() * 2.0 ** rng.uniform(-0.5, 0.5, weak)
        h[sc, strong_rx:, strong:] = columns * np.sqrt(power / np.sum(np.abs(columns)**2, axis=0))

    h_port = channels.to_port_iq(h, 1.0)
    x = np.zeros((SWEEP_SYM, num_sc, streams), dtype=np.complex128)
    bits = []
    for stream in range(streams):
        symbols, stream_bits = constellation.random_symbols(rng, qam[stream], (SWEEP_SYM, num_sc))
        x[..., stream] = symbols
        bits.append(stream_bits)
    h_quantized = (h_port[..., 0] + 1j * h_port[..., 1]) / 2.0**formats.IQ_FRAC
    y = np.einsum("crs,ncs->ncr", h_quantized, x)
    y += channels.complex_normal(rng, y.shape, noise_var)
    return port_link(h_port, channels.to_port_iq(y, 1.0), noise_port, qam, x, bits)


def sweep_cases(build, chosen, first_id=1):
    """One packet per chosen setting, the shapes of the build in turn by setting index."""
    shapes = SHAPES[build.num_rx]
    cases = []
    for index in chosen:
        setting = SETTINGS[index]
        shape = shapes[index % len(shapes)]
        streams = shape[0] + shape[2]
        qam = [1 + (stream + index) % 2 for stream in range(streams)]
        name = f"weak-stream-{build.num_rx}-{index}"
        link = weak_link(name, setting, shape, qam)
        packet = Packet(first_id + 2 * index, link, build, llr_scale=LLR_SCALE,
                        reg_floor=setting.floor)
        cases.append((setting, shape, packet))
    return cases


def weak_streams(shape):
    return list(range(shape[0], shape[0] + shape[2]))


def full_confidence(packet, streams, seed):
    """Random priors, with every bit of the given streams at +-127 (some as -128)."""
    values = priors.random_priors(f"{seed}-random", (packet.num_sym, packet.num_sc,
                                                     packet.llr_count))
    saturated = priors.saturated_priors(f"{seed}-saturated", values.shape)
    for stream, bits in enumerate(bit_ranges(packet)):
        if stream in streams:
            values[..., bits] = saturated[..., bits]
    return values


def bit_ranges(packet):
    ranges = []
    start = 0
    for code in packet.qam[:packet.num_streams]:
        ranges.append(slice(start, start + 2 * code))
        start += 2 * code
    return ranges


# FLOAT64 REFERENCE
def coupling_shift(coupling):
    """c_sh of the inverter, from the float64 coupling terms."""
    parts = np.abs(np.concatenate([coupling.real.ravel(), coupling.imag.ravel()]))
    parts = parts[parts > 0]
    if not len(parts):
        return 15
    level = int(np.floor(np.log2(parts.max())))
    return min(15, max(0, -level - 2))


def float_mmse(packet):
    """Float64 MMSE with lambda = max(lambda_0, REG_FLOOR) and each antenna's own noise.

    Returns arrays (sym, sc, streams): the biased estimate z = [G y]_k + sum of c_kj x_bar_j,
    mu, V = N_k + sum of |c_kj|^2 v_j, and the bounds of the formats on them, dz (per
    component), dmu and dv. The whitening gives every antenna the noise lambda_0, so
    N_k = lambda_0 |g_k|^2.
    """
    streams = packet.num_streams
    shape = (packet.num_sym, packet.num_sc, streams)
    xbar = np.zeros(shape, dtype=np.complex128)
    variance = np.ones(shape)
    if packet.prior:
        values = packet.effective_priors()
        for stream, bits in enumerate(bit_ranges(packet)):
            xbar[..., stream], variance[..., stream] = soft_sym.exact_soft(
                values[..., bits], packet.qam[stream], packet.llr_scale)

    result = {name: np.zeros(shape) for name in ("mu", "residual", "dz", "dmu", "dv")}
    result["z"] = np.zeros(shape, dtype=np.complex128)
    noise = np.maximum(packet.link.noise_port, ingest.NOISE_FLOOR) / 2.0**formats.NOISE_FRAC
    others = 1.0 - np.eye(streams)
    for sc in range(packet.num_sc):
        h, y, lam, _ = packets.float_system(packet, sc)
        lam0 = 4.0 ** int(packet.exponents[sc]) * noise.min()
        gram = np.conj(h.T) @ h + lam * np.eye(streams)
        p_inv = np.linalg.inv(gram)
        g = p_inv @ np.conj(h.T)
        mu = np.real(np.einsum("ki,ik->k", g, h))
        coupling = lam * p_inv * others
        filtered = lam0 * np.sum(np.abs(g)**2, axis=1)
        residual = filtered + variance[:, sc] @ (np.abs(coupling)**2).T

        # Bounds of the formats
        inverse = INVERSE_ERROR * np.linalg.cond(gram)
        row = np.linalg.norm(g, axis=1)
        support = np.abs(g) > 1e-12 * row[:, None]
        g_error = (np.sqrt(2 * packet.build.num_rx) * G_STEP + inverse) * row
        c_error = COUPLING_STEP * 2.0**-coupling_shift(coupling) + inverse
        dz = EST_STEP + g_error * np.sqrt(np.abs(y)**2 @ support.T) \
            + np.sqrt(2) * (c_error * np.abs(xbar[:, sc]) @ others
                            + SOFT_ERROR * np.abs(coupling).sum(axis=1))
        row_error = np.sqrt(2 * packet.build.num_rx) * NOISE_STEP * row \
            + inverse * np.linalg.norm(g, 2)
        coupled = (2 * np.sqrt(2) * np.abs(coupling) * c_error + 2 * c_error**2) * others
        dv = lam0 * (2 * row * row_error + row_error**2) + NOISE_STEP * filtered \
            + variance[:, sc] @ coupled.T + SOFT_ERROR * (np.abs(coupling)**2).sum(axis=1) \
            + SINR_ERROR * residual

        result["z"][:, sc] = y @ g.T + xbar[:, sc] @ coupling.T
        result["mu"][:, sc] = mu
        result["residual"][:, sc] = residual
        result["dz"][:, sc] = dz
        result["dmu"][:, sc] = inverse + BIAS_STEP * mu
        result["dv"][:, sc] = dv
    return result


def float_llrs(reference, code, sym, sc, stream):
    """Float64 max-log LLRs of one stream of one vector, natural units."""
    mu = reference["mu"][sym, sc, stream]
    sinr = mu**2 / reference["residual"][sym, sc, stream]
    return theory.maxlog_stream(reference["z"][sym, sc, stream] / mu, sinr, code)


def axis_gap_range(low, high, code):
    """Smallest and largest per-bit distance gap of one axis over [low, high]."""
    edges = constellation.k_mod(code) * (constellation.levels(code)[:-1] + 1.0)
    points = np.concatenate([[low, high], edges[(edges > low) & (edges < high)]])
    gaps = theory.axis_distance_gaps(points, code)
    return gaps.min(axis=0), gaps.max(axis=0)


def llr_band(reference, code, llr_scale, sym, sc, stream):
    """Lowest and highest record LLR of each bit of one stream that the bounds allow."""
    z = reference["z"][sym, sc, stream]
    mu = reference["mu"][sym, sc, stream]
    dz = reference["dz"][sym, sc, stream]
    dmu = reference["dmu"][sym, sc, stream]
    residual = reference["residual"][sym, sc, stream]
    dv = reference["dv"][sym, sc, stream]
    lowest = np.full(2 * code, np.inf)
    highest = np.full(2 * code, -np.inf)
    for bias in np.linspace(max(mu - dmu, mu * 2.0**-20), mu + dmu, MU_POINTS):
        sinr_low = bias**2 / (residual + dv)
        sinr_high = bias**2 / (residual - dv) if residual > dv else np.inf
        ranges = []
        for part in (z.real, z.imag):
            ends = np.clip([(part - dz) / bias - OUT_STEP, (part + dz) / bias + OUT_STEP],
                           -EST_MAX, EST_MAX)
            ranges.append(axis_gap_range(*ends, code))
        gap_low = np.concatenate([ranges[0][0], ranges[1][0]])
        gap_high = np.concatenate([ranges[0][1], ranges[1][1]])
        with np.errstate(invalid="ignore"):
            low = np.minimum(sinr_low * gap_low, sinr_high * gap_low)
            high = np.maximum(sinr_low * gap_high, sinr_high * gap_high)
        lowest = np.minimum(lowest, np.nan_to_num(low, nan=0.0, neginf=-np.inf))
        highest = np.maximum(highest, np.nan_to_num(high, nan=0.0, posinf=np.inf))
    scale = llr_scale / 2.0**formats.LLR_SCALE_FRAC
    bounds = [np.clip(np.floor(values * scale + 0.5), -formats.LLR_MAX, formats.LLR_MAX)
              for values in (lowest, highest)]
    return bounds[0] - LLR_SLACK, bounds[1] + LLR_SLACK


def enhancement(packet):
    """Largest float64 noise enhancement P_kk [P^-1]_kk of each subcarrier."""
    largest = []
    for sc in range(packet.num_sc):
        h, _, lam, _ = packets.float_system(packet, sc)
        gram = np.conj(h.T) @ h + lam * np.eye(packet.num_streams)
        largest.append(np.max(np.real(np.diagonal(gram) * np.diagonal(np.linalg.inv(gram)))))
    return np.array(largest)


# CHECKS
class Tally:
    """Weak-stream LLRs against their bands, and the ill bits, over the passes of one test."""

    def __init__(self):
        self.rows = {}  # counts and band widths by setting
        self.deviations = []
        self.misses = {}  # LLRs beyond the fixed tolerance by setting, and the worst of them
        self.examples = []
        self.records = 0
        self.missing = 0
        self.flagged = 0
        self.flag_errors = []
        self.largest_enhancement = 0.0

    def check(self, env, label, packet, streams):
        kept = env.scoreboard.kept.get(packet.pkt_id, [])
        if len(kept) != packet.vectors:
            self.missing += 1
            return
        self.records += len(kept)
        seen = arrival(env, packet)
        reference = float_mmse(packet)
        ranges = bit_ranges(packet)
        row = self.rows.setdefault(label, {"checked": 0, "out": 0, "tight": 0, "open": 0,
                                           "worst": 0.0, "widths": []})
        scale = packet.llr_scale / 2.0**formats.LLR_SCALE_FRAC
        pass_kind = "repass" if packet.repass else "first pass" if packet.prior else "plain"
        for sym in range(packet.num_sym):
            for sc in range(packet.num_sc):
                for stream in streams:
                    code = packet.qam[stream]
                    low, high = llr_band(reference, code, packet.llr_scale, sym, sc, stream)
                    values = seen[sym, sc, ranges[stream]]
                    exact = float_llrs(reference, code, sym, sc, stream) * scale
                    out = (values < low) | (values > high)
                    row["checked"] += len(values)
                    row["out"] += int(np.count_nonzero(out))
                    row["tight"] += int(np.count_nonzero(high - low <= TIGHT_BAND))
                    row["open"] += int(np.count_nonzero((low < -formats.LLR_MAX)
                                                        & (high > formats.LLR_MAX)))
                    row["widths"] += list(high - low)
                    miss = self.misses.setdefault(label, {"count": 0, "excess": 0.0,
                                                          "worst": None})
                    for bit, value in enumerate(values):
                        place = (f"{label}, {pass_kind}, packet {packet.pkt_id} symbol {sym} "
                                 f"subcarrier {sc} stream {stream} bit {bit}: seen {value}, "
                                 f"float64 {exact[bit]:.2f}, band [{low[bit]:.0f}, "
                                 f"{high[bit]:.0f}]")
                        expected = np.clip(exact[bit], -formats.LLR_MAX, formats.LLR_MAX)
                        deviation = abs(value - expected)
                        self.deviations.append((deviation, place))
                        row["worst"] = max(row["worst"], deviation)
                        if out[bit] and len(self.examples) < MAX_EXAMPLES:
                            self.examples.append(place)

                        # Fixed tolerance
                        excess = deviation - LLR_TOLERANCE - LLR_RELATIVE * abs(expected)
                        if excess > 0:
                            miss["count"] += 1
                            if excess > miss["excess"]:
                                miss["excess"] = excess
                                miss["worst"] = place

        # No subcarrier flagged where float64 keeps the noise enhancement below 2^ILL_SHIFT
        largest = enhancement(packet)
        self.largest_enhancement = max(self.largest_enhancement, float(largest.max()))
        for record in kept:
            self.flagged += int(record.ill)
            if record.ill and largest[record.sc] < 2.0 ** packet.ill_shift:
                self.flag_errors.append(f"{label}: packet {packet.pkt_id} subcarrier "
                                        f"{record.sc} flagged at a noise enhancement of "
                                        f"{largest[record.sc]:.2f}")

    def report(self, log, name):
        checked = sum(row["checked"] for row in self.rows.values())
        out = sum(row["out"] for row in self.rows.values())
        tight = sum(row["tight"] for row in self.rows.values())
        wide = sum(row["open"] for row in self.rows.values())
        log.info(f"RESULT: {name}: {self.records} records, {checked} weak-stream LLRs against "
                 f"float64, {out} out of band, {tight} with a band of at most {TIGHT_BAND} steps "
                 f"and {wide} with a band over the whole range; {self.flagged} records flagged, "
                 f"largest float64 noise enhancement {self.largest_enhancement:.2f}")
        for label, row in self.rows.items():
            log.info(f"RESULT: {name}: {label}: {row['out']} of {row['checked']} out of band, "
                     f"{row['tight']} tight, {row['open']} open, median band "
                     f"{np.median(row['widths']):.0f} steps, largest deviation "
                     f"{row['worst']:.2f}")
        for deviation, place in sorted(self.deviations, key=lambda item: -item[0])[:MAX_EXAMPLES]:
            log.info(f"RESULT: {name} worst: {deviation:.2f} from float64 at {place}")
        for place in self.examples:
            log.info(f"RESULT: {name} out of band: {place}")
        for label, miss in self.misses.items():
            checked = self.rows[label]["checked"]
            text = f", worst {miss['excess']:.2f} beyond at {miss['worst']}" if miss["count"] else ""
            log.info(f"RESULT: {name}: {label}: {miss['count']} of {checked} beyond "
                     f"{LLR_TOLERANCE} + |LLR| x {LLR_RELATIVE} of float64{text}")

    def off_float(self, name):
        """Settings with LLRs beyond the fixed tolerance, or an empty string."""
        found = [f"{label}: {miss['count']}, worst at {miss['worst']}"
                 for label, miss in self.misses.items() if miss["count"]]
        return f"{name}: weak-stream LLRs beyond the fixed tolerance in " + "; ".join(found) \
            if found else ""

    def failures(self, name):
        found = []
        checked = sum(row["checked"] for row in self.rows.values())
        out = sum(row["out"] for row in self.rows.values())
        if not checked:
            found.append(f"{name}: no weak-stream LLR was checked")
        if out:
            found.append(f"{name}: {out} of {checked} weak-stream LLRs out of band; first: "
                         f"{self.examples[0]}")
        if self.missing:
            found.append(f"{name}: {self.missing} passes without all their records")
        found += self.flag_errors[:MAX_EXAMPLES]
        return found


def backpressure(env, seed):
    rng = random.Random(seed)
    env.set_output_pause(long_holds(rng, 0.25, 100, period=500))
    env.set_input_gaps(chan=random_gaps(rng, 0.15), vec=random_gaps(rng, 0.2),
                       prior=random_gaps(rng, 0.2))


# REPORTED PACKET
@cocotb.test()
async def reported_case(dut):
    """Stream 1 at SINR 4 under REG_FLOOR 1.0 must get LLRs near float64, not full scale."""
    env = await start_chains(dut, 91)
    build = build_of(env)
    backpressure(env, 191)
    await env.write("REG_FLOOR", REPORTED_FLOOR)

    failures = []
    sent = []
    for num_rx in sorted(REPORTED):
        if num_rx > build.num_rx:
            continue
        pkt_id = 1 + len(sent)
        packet = reported_packet(pkt_id, build, num_rx)
        words = list(regs.descriptor_words(env.map, packet.descriptor()))
        want = list(REPORTED[num_rx]["desc"])
        want[0] += pkt_id - 1
        if words != want:
            failures.append(f"{num_rx} antennas: descriptor {[hex(word) for word in words]}, "
                            f"report {[hex(word) for word in want]}")
        if [packet.chan_beats(), packet.vec_beats()] != list(reported_beats(num_rx)):
            failures.append(f"{num_rx} antennas: beats differ from the report")
        sent.append(packet)
        await env.submit(packet)
    await env.wait_records(budget(sent, slowdown=4))

    tally = Tally()
    for packet in sent:
        label = f"reported packet on {packet.num_rx} antennas"
        tally.check(env, label, packet, [REPORTED_WEAK])
        kept = env.scoreboard.kept.get(packet.pkt_id, [])
        reference = float_mmse(packet)
        for record in kept:
            exact = float_llrs(reference, 1, record.sym, 0, REPORTED_WEAK)
            dut._log.info(f"RESULT: {label}: symbol {record.sym} LLRs "
                          f"{' '.join(str(value) for value in record.llrs)}, ill "
                          f"{int(record.ill)}, float64 stream 1 "
                          f"{' '.join(f'{value:.2f}' for value in exact)}")
            strong = record.llrs[bit_ranges(packet)[0]]
            if any(abs(value) != formats.LLR_MAX for value in strong):
                failures.append(f"{label}: symbol {record.sym} stream 0 LLRs {strong} are not "
                                "saturated")
            if record.ill:
                failures.append(f"{label}: symbol {record.sym} flagged")
    tally.report(dut._log, "reported packet")
    failures += tally.failures("reported packet")
    off = tally.off_float("reported packet")
    if off:
        failures.append(off)
    failures += await chain_problems(env)
    env.finish(*failures)


# SWEEPS
PASSING = tuple(index for index in range(len(SETTINGS))
                if index not in BELOW_BLOCKS + ESTIMATE_STEP)
PLAIN_IDS = 2 * len(SETTINGS) + 1  # plain passes beside chains in one test


def chain_passes(build, packet, weak):
    """A first pass with random priors and KEEP, and a repass with the weak streams certain."""
    packet.keep = True
    record_shape = (packet.num_sym, packet.num_sc, packet.llr_count)
    first = with_priors(packet, priors.random_priors(
        f"weak-random-{build.num_rx}-{packet.pkt_id}", record_shape))
    repass = make_repass(first, packet.pkt_id + 1, prior=True, model=False)
    repass.priors = full_confidence(repass, weak, f"weak-{build.num_rx}-{packet.pkt_id}")
    return [first, packets.run_model(repass)]


async def sweep(dut, seed, name, chosen, modes):
    """Send the chosen settings in each mode (plain passes, chains) and check every pass.

    Returns the environment's failures and the fixed-tolerance misses, which the caller
    treats as a failure or as the known one.
    """
    env = await start_chains(dut, seed)
    build = build_of(env)
    backpressure(env, 100 + seed)

    # REG_FLOOR is taken when a packet starts, so every setting runs alone
    runs = []
    for chain in modes:
        first_id = 1 if chain or len(modes) == 1 else PLAIN_IDS
        for setting, shape, packet in sweep_cases(build, chosen, first_id):
            weak = weak_streams(shape)
            passes = chain_passes(build, packet, weak) if chain else [packets.run_model(packet)]
            dut._log.info(f"RESULT: {name}: {setting.name}: REG_FLOOR {setting.floor:#010x}, "
                          f"noise beats {[int(value) for value in packet.link.noise_port]}, "
                          f"{shape[0]} strong streams on {shape[1]} antennas and {shape[2]} weak "
                          f"on {shape[3]}, qam {packet.qam[:packet.num_streams]}, weak SINR "
                          f"{setting.sinr}, block exponents "
                          f"{sorted(set(int(value) for value in packet.exponents))}")
            await env.write("REG_FLOOR", setting.floor)
            if chain:
                await wait_for_slot(env)
            for item in passes:
                await env.submit(item)
            await env.wait_records(budget(passes, slowdown=4))
            runs.append((setting, shape, passes))

    tally = Tally()
    for setting, shape, passes in runs:
        for packet in passes:
            tally.check(env, setting.name, packet, weak_streams(shape))
    dut._log.info(f"RESULT: {name}: {sum(len(passes) for _, _, passes in runs)} passes, "
                  f"{env.scoreboard.received} records against the model, "
                  f"{env.scoreboard.mismatched} mismatched")
    tally.report(dut._log, name)
    failures = tally.failures(name)
    failures += await chain_problems(env)
    return env, failures, tally.off_float(name)


@cocotb.test()
async def weak_stream_sweep(dut):
    """Weak streams beside strong ones in plain passes, REG_FLOOR 2^-12 to just under 4."""
    env, failures, off = await sweep(dut, 92, "sweep without priors", PASSING, (False,))
    env.finish(*failures, *([off] if off else []))


@cocotb.test()
async def weak_stream_prior_sweep(dut):
    """The same channels as a first pass with random priors and KEEP, then a repass whose
    priors hold every weak stream at full confidence, so that T is zero."""
    env, failures, off = await sweep(dut, 93, "sweep with priors", PASSING, (True,))
    env.finish(*failures, *([off] if off else []))


async def known_miss(dut, seed, name, chosen):
    """Both kinds of pass of the chosen settings, where only the fixed tolerance may fail."""
    env, failures, off = await sweep(dut, seed, name, chosen, (False, True))
    env.finish(*failures)
    if off:
        raise OffFloat(off)


@cocotb.xfail(raises=OffFloat, reason=BELOW_BLOCKS_REASON)
@cocotb.test()
async def weak_stream_below_blocks(dut):
    """REG_FLOOR 2^-10 with the noise at its floor, plain passes and chains."""
    await known_miss(dut, 94, "weak columns below P's blocks", BELOW_BLOCKS)


@cocotb.xfail(raises=OffFloat, reason=ESTIMATE_STEP_REASON)
@cocotb.test()
async def weak_stream_estimate_step(dut):
    """REG_FLOOR 1.0 and just under 4 at about 2^19 times the noise, plain passes and chains."""
    await known_miss(dut, 95, "lambda at 2^19 sigma^2", ESTIMATE_STEP)


# RUNNERS
WEAK_STREAM_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", WEAK_STREAM_TESTS)
def test_weak_stream_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_weak_stream")


@pytest.mark.parametrize("testcase", WEAK_STREAM_TESTS)
def test_weak_stream_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_weak_stream")
