import dataclasses
import functools
from dataclasses import dataclass

import numpy as np

from . import channels, constellation
from . import packet as model_packet
from . import record as model_record
from .descriptor import LARGE, SMALL, Descriptor
from .formats import LLR_MAX, LLR_SCALE_FRAC, MODE_DRSD, MODE_MMSE, NOISE_FRAC, NOISE_W

CODE_LENGTH = 2016  # a multiple of 96, so a codeword fills whole vectors at every tested shape
COLUMN_WEIGHT = 3
ROW_WEIGHT = 6
CODE_SEED = "ldpc (3,6) 2016"
MAX_ITERATIONS = 50

# The decoder's extrinsic LLRs grow overconfident over many iterations on a word it fails to
# decode, and wrong strong priors then raise the errors of the next pass. The priors are
# taken after a few iterations and weighted down.
FEEDBACK_ITERATIONS = 4
FEEDBACK_WEIGHT = 0.5
MESSAGE_LIMIT = 30.0  # natural units, clips every message and a posteriori LLR
TANH_LIMIT = 1.0 - 1e-12


# PARITY-CHECK MATRIX
def band_rows(permutation, row_weight):
    """Rows (checks, row_weight) of one Gallager band, the columns taken in permuted order."""
    return np.asarray(permutation).reshape(-1, row_weight)


def four_cycles(rows):
    """Pairs of checks (a, b), a < b, that share two or more columns."""
    num_checks = rows.shape[0]
    num_columns = int(rows.max()) + 1
    dense = np.zeros((num_checks, num_columns), dtype=np.float32)
    dense[np.arange(num_checks)[:, None], rows] = 1.0
    overlap = dense @ dense.T
    np.fill_diagonal(overlap, 0.0)
    first, second = np.nonzero(np.triu(overlap) > 1.5)
    return list(zip(first.tolist(), second.tolist()))


@functools.lru_cache(maxsize=None)
def check_rows(length=CODE_LENGTH, column_weight=COLUMN_WEIGHT, row_weight=ROW_WEIGHT,
               seed=CODE_SEED):
    """Columns of every check (checks, row_weight) of a regular code with no 4-cycle.

    Gallager's construction: band 0 takes the columns in order and every other band a random
    permutation of them. A 4-cycle is broken by swapping one of its columns, in the band of
    the later check, with a random column of the same band, so the weights stay regular.
    """
    rng = channels.generator(seed)
    checks_per_band = length // row_weight
    bands = [np.arange(length)] + [rng.permutation(length) for _ in range(column_weight - 1)]
    for _ in range(200):
        rows = np.concatenate([band_rows(band, row_weight) for band in bands])
        cycles = four_cycles(rows)
        if not cycles:
            return rows
        for _, later in cycles:
            band = later // checks_per_band
            if band == 0:
                continue
            slot = (later % checks_per_band) * row_weight + int(rng.integers(row_weight))
            other = int(rng.integers(length))
            permutation = bands[band]
            permutation[slot], permutation[other] = permutation[other], permutation[slot]
    raise RuntimeError("4-cycles left after 200 rounds of swaps")


def dense_matrix(rows, length):
    h = np.zeros((rows.shape[0], length), dtype=np.uint8)
    h[np.arange(rows.shape[0])[:, None], rows] = 1
    return h


# SYSTEMATIC ENCODER
def gf2_row_reduce(h):
    """Reduced row echelon form of a GF(2) matrix and its pivot columns, rows packed in uint64."""
    num_rows, num_columns = h.shape
    words = (num_columns + 63) // 64
    padded = np.zeros((num_rows, words * 64), dtype=np.uint8)
    padded[:, :num_columns] = h
    packed = np.packbits(padded, axis=1, bitorder="little").view(np.uint64).copy()
    pivots = []
    rank = 0
    for column in range(num_columns):
        if rank == num_rows:
            break
        word, bit = divmod(column, 64)
        mask = np.uint64(1) << np.uint64(bit)
        candidates = np.flatnonzero(packed[rank:, word] & mask) + rank
        if not len(candidates):
            continue
        pivot = candidates[0]
        if pivot != rank:
            packed[[rank, pivot]] = packed[[pivot, rank]]
        hits = np.flatnonzero(packed[:, word] & mask)
        hits = hits[hits != rank]
        packed[hits] ^= packed[rank]
        pivots.append(column)
        rank += 1
    reduced = np.unpackbits(packed[:rank].view(np.uint8), axis=1, bitorder="little")
    return reduced[:, :num_columns], pivots


@dataclass(frozen=True)
class Code:
    """A systematic LDPC code: message bits first, parity bits after them."""

    rows: np.ndarray  # columns of each check (checks, row_weight), in codeword order
    parity_map: np.ndarray  # (parity bits, message bits), parity = parity_map @ message mod 2

    @property
    def length(self):
        return int(self.rows.max()) + 1

    @property
    def message_length(self):
        return self.parity_map.shape[1]

    @property
    def rate(self):
        return self.message_length / self.length

    def matrix(self):
        return dense_matrix(self.rows, self.length)

    def encode(self, messages):
        """Codewords (..., length) of message bits (..., message_length)."""
        messages = np.asarray(messages, dtype=np.int64)
        parity = (messages @ self.parity_map.T.astype(np.int64)) & 1
        return np.concatenate([messages, parity], axis=-1).astype(np.int8)

    def syndromes(self, words):
        """Parity-check results (..., checks) of hard words, zero for a codeword."""
        words = np.asarray(words, dtype=np.int64)
        return np.bitwise_xor.reduce(words[..., self.rows], axis=-1)


@functools.lru_cache(maxsize=None)
def project_code():
    """The testbench's rate-1/2 code, built once per process.

    The columns are reordered so that the pivots of the row reduction come last: the free
    columns then carry the message and the pivot columns the parity bits. A check that the
    reduction finds dependent only raises the message length.
    """
    rows = check_rows()
    length = CODE_LENGTH
    reduced, pivots = gf2_row_reduce(dense_matrix(rows, length))
    free = np.setdiff1d(np.arange(length), pivots)
    order = np.concatenate([free, pivots])
    position = np.empty(length, dtype=np.int64)
    position[order] = np.arange(length)
    parity_map = reduced[:, free]
    return Code(rows=position[rows], parity_map=parity_map)


# DECODER
@dataclass
class Decoded:
    posterior: np.ndarray  # a posteriori LLRs (words, length), natural log of P(0) / P(1)
    extrinsic: np.ndarray  # posterior less the channel LLRs
    bits: np.ndarray  # hard decisions (words, length)
    iterations: np.ndarray  # per word, up to the first clean syndrome
    converged: np.ndarray  # per word, every check satisfied


def check_messages(incoming):
    """Sum-product check update on (words, checks, row_weight) LLRs, each edge leaving itself out.

    The products of tanh(L / 2) before and after each edge replace a division by its own term,
    which fails for a message of zero.
    """
    t = np.clip(np.tanh(incoming / 2.0), -TANH_LIMIT, TANH_LIMIT)
    ones = np.ones(t.shape[:-1] + (1,))
    before = np.cumprod(np.concatenate([ones, t[..., :-1]], axis=-1), axis=-1)
    after = np.cumprod(np.concatenate([ones, t[..., :0:-1]], axis=-1), axis=-1)[..., ::-1]
    product = np.clip(before * after, -TANH_LIMIT, TANH_LIMIT)
    return np.clip(2.0 * np.arctanh(product), -MESSAGE_LIMIT, MESSAGE_LIMIT)


def decode(code, channel_llrs, max_iterations=MAX_ITERATIONS):
    """Flooding sum-product decoding of channel LLRs (words, length) or (length,).

    A word stops at its first hard decision with a clean syndrome, so that word's LLRs are
    those of that iteration. Every word takes at least one iteration, because a word that
    arrives clean would otherwise return no extrinsic information at all.
    """
    channel_llrs = np.asarray(channel_llrs, dtype=np.float64)
    single = channel_llrs.ndim == 1
    llrs = np.clip(np.atleast_2d(channel_llrs), -MESSAGE_LIMIT, MESSAGE_LIMIT)
    num_words, length = llrs.shape
    rows = code.rows
    edge_columns = rows.ravel()
    order = np.argsort(edge_columns, kind="stable")
    column_weight = len(edge_columns) // length

    to_variables = np.zeros((num_words,) + rows.shape)
    posterior = llrs.copy()
    iterations = np.zeros(num_words, dtype=np.int64)
    active = np.ones(num_words, dtype=bool)
    for iteration in range(1, max_iterations + 1):
        if not active.any():
            break
        live = np.flatnonzero(active)
        to_checks = posterior[live][:, rows] - to_variables[live]
        to_variables[live] = check_messages(to_checks)
        sums = to_variables[live].reshape(len(live), -1)[:, order]
        totals = sums.reshape(len(live), length, column_weight).sum(axis=-1)
        posterior[live] = np.clip(llrs[live] + totals, -MESSAGE_LIMIT, MESSAGE_LIMIT)
        iterations[live] = iteration
        active[live] = code.syndromes(posterior[live] < 0).any(axis=-1)

    bits = (posterior < 0).astype(np.int8)
    result = Decoded(posterior=posterior, extrinsic=posterior - llrs, bits=bits,
                     iterations=iterations, converged=~active)
    if single:
        return Decoded(*(np.asarray(value)[0] for value in vars(result).values()))
    return result


# IDD FRAMES
@dataclass(frozen=True)
class IddPoint:
    """One configuration of the detection and decoding loop."""

    name: str
    build: object
    mode: int
    num_streams: int
    qam: int
    snr_db: float
    codewords: int = 32
    num_sc: int = 168
    rho: float = 0.7
    llr_scale: int = 32
    counter_hyp: int = 1
    pair: int = 0

    @property
    def num_rx(self):
        return self.num_streams

    @property
    def vector_bits(self):
        return 2 * self.qam * self.num_streams

    @property
    def num_sym(self):
        bits = self.codewords * CODE_LENGTH
        vectors, left = divmod(bits, self.vector_bits)
        symbols, partial = divmod(vectors, self.num_sc)
        if left or partial:
            raise ValueError(f"{self.name}: {bits} bits fill no whole number of symbols")
        return symbols

    def descriptor(self, pkt_id=0, prior=False):
        return Descriptor(pkt_id=pkt_id, num_streams=self.num_streams, num_rx=self.num_rx,
                          qam=[self.qam] * self.num_streams, num_sc=self.num_sc,
                          num_sym=self.num_sym, llr_scale=self.llr_scale, mode=self.mode,
                          counter_hyp=self.counter_hyp if self.mode == MODE_DRSD else 0,
                          prior=int(prior), pair=self.pair)


# First-pass SNRs chosen on the bit-true model, before any RTL run (see the numerics study)
IDD_FIRST_PASS_BER = (1e-3, 1e-1)
IDD_SNR_STEP_DB = 0.5
IDD_POINTS = (
    IddPoint("idd mmse 8x8 16-QAM", LARGE, MODE_MMSE, 8, 2, 21.0),
    IddPoint("idd mmse 8x8 64-QAM", LARGE, MODE_MMSE, 8, 3, 28.0),
    IddPoint("idd mmse 4x4 16-QAM", SMALL, MODE_MMSE, 4, 2, 19.5),
    IddPoint("idd mmse 4x4 64-QAM", SMALL, MODE_MMSE, 4, 3, 26.0),
    IddPoint("idd drsd 4x4 16-QAM", LARGE, MODE_DRSD, 4, 2, 18.5),
    IddPoint("idd drsd 4x4 64-QAM", LARGE, MODE_DRSD, 4, 3, 26.0),
    # Pair points: first-pass coded BER 2.86e-2 at 16.5 dB and 2.48e-2 at 24.0 dB on the pair model
    IddPoint("idd pair 4x4 16-QAM", LARGE, MODE_DRSD, 4, 2, 16.5, pair=1),
    IddPoint("idd pair 4x4 64-QAM", LARGE, MODE_DRSD, 4, 3, 24.0, pair=1),
)


@dataclass
class IddFrame:
    point: IddPoint
    messages: np.ndarray  # (codewords, message bits)
    codewords: np.ndarray  # (codewords, length)
    permutation: np.ndarray  # record-order position of each packet bit
    link: channels.Link


def packet_permutation(total, seed):
    """Interleaver over a packet's coded bits: bit i of the codewords in turn goes to record
    position permutation[i]."""
    return channels.generator(seed).permutation(total)


def to_records(point, permutation, values):
    """Codeword-order values (codewords, length) at their record positions (sym, sc, bits)."""
    flat = np.empty(permutation.size, dtype=np.asarray(values).dtype)
    flat[permutation] = np.asarray(values).ravel()
    return flat.reshape(point.num_sym, point.num_sc, point.vector_bits)


def from_records(point, permutation, values):
    """Record-order values (sym, sc, bits) back in codeword order (codewords, length)."""
    return np.asarray(values).reshape(-1)[permutation].reshape(point.codewords, CODE_LENGTH)


def coded_link(name, point, record_bits):
    """A link that sends given bits (sym, sc, bits) on the point's channel and noise.

    The draws and the scale to the ports follow the model's own packet generator, with the
    coded bits in place of random ones.
    """
    rng = channels.generator(name)
    qam = np.full(point.num_streams, point.qam, dtype=np.int64)
    h = channels.channel_matrices(rng, point.num_sc, point.num_rx, point.num_streams, point.rho)
    noise_var = channels.noise_variances(rng, point.num_rx, point.num_streams, point.snr_db)
    size = 2 * point.qam
    bits = [np.ascontiguousarray(record_bits[..., size * s:size * (s + 1)]).astype(np.int8)
            for s in range(point.num_streams)]
    x = np.stack([constellation.map_bits(b, point.qam) for b in bits], axis=-1)
    noise = channels.complex_normal(rng, (point.num_sym, point.num_sc, point.num_rx), noise_var)
    y = np.einsum("crs,ncs->ncr", h, x) + noise
    largest = max(np.abs(h.real).max(), np.abs(h.imag).max(), np.abs(y.real).max(),
                  np.abs(y.imag).max())
    scale = 0.9 / largest
    noise_port = np.clip(np.floor(noise_var * scale**2 * 2.0**NOISE_FRAC + 0.5), 0,
                         2.0**NOISE_W - 1).astype(np.int64)
    return channels.Link(qam=qam, h=h, noise_var=noise_var, x=x, bits=bits, y=y, scale=scale,
                         h_port=channels.to_port_iq(h, scale),
                         y_port=channels.to_port_iq(y, scale), noise_port=noise_port)


def idd_frame(point, seed=None):
    """Random messages of the point, encoded, interleaved and sent over its channel."""
    seed = point.name if seed is None else seed
    code = project_code()
    rng = channels.generator(f"{seed} messages")
    messages = rng.integers(0, 2, size=(point.codewords, code.message_length), dtype=np.int8)
    codewords = code.encode(messages)
    permutation = packet_permutation(codewords.size, f"{seed} interleaver")
    link = coded_link(f"{seed} channel", point, to_records(point, permutation, codewords))
    return IddFrame(point, messages, codewords, permutation, link)


# IDD LOOP
def natural_llrs(llrs, llr_scale):
    """8-bit LLRs of the block in natural units, L / (ls / 16)."""
    return np.asarray(llrs, dtype=np.float64) * (1 << LLR_SCALE_FRAC) / llr_scale


def quantized_priors(natural, llr_scale):
    """Natural LLRs at a pass's scale: round(L ls / 16), round half up, saturated to +-127."""
    scaled = np.asarray(natural, dtype=np.float64) * llr_scale / (1 << LLR_SCALE_FRAC)
    return np.clip(np.floor(scaled + 0.5), -LLR_MAX, LLR_MAX).astype(np.int64)


def detect_pass(frame, priors=None, pkt_id=0):
    """Bit-true LLRs (sym, sc, bits) of one pass of the frame, with priors (sym, sc, bits) or
    without."""
    point, link = frame.point, frame.link
    desc = point.descriptor(pkt_id, prior=priors is not None)
    _, records, _ = model_packet.run_packet(desc, link.noise_port, link.h_port, link.y_port,
                                            point.build, priors=priors)
    llrs = [model_record.unpack_record(beats)[0] for beats in records]
    return np.array(llrs, dtype=np.int64).reshape(point.num_sym, point.num_sc, -1)


@dataclass
class DecodedPass:
    channel: np.ndarray  # decoder input (codewords, length), natural units
    decoded: Decoded
    bit_errors: int  # message bits
    block_errors: int
    message_bits: int

    @property
    def ber(self):
        return self.bit_errors / self.message_bits

    @property
    def bler(self):
        return self.block_errors / len(self.decoded.bits)


def decode_pass(frame, llrs):
    """Decode a pass's LLR records and count the message bits and words in error."""
    code = project_code()
    point = frame.point
    channel = from_records(point, frame.permutation, natural_llrs(llrs, point.llr_scale))
    decoded = decode(code, channel)
    wrong = decoded.bits[:, :code.message_length] != frame.messages
    return DecodedPass(channel, decoded, int(wrong.sum()), int(wrong.any(axis=1).sum()),
                       wrong.size)


def feedback_priors(frame, decoded_pass):
    """Weighted extrinsic LLRs of a short decoding at the record positions, quantized as the
    priors of the next pass."""
    point = frame.point
    short = decode(project_code(), decoded_pass.channel, max_iterations=FEEDBACK_ITERATIONS)
    extrinsic = to_records(point, frame.permutation, FEEDBACK_WEIGHT * short.extrinsic)
    return quantized_priors(extrinsic, point.llr_scale)


def run_loop(frame):
    """Two detection passes with one decoding after each: (first pass, second pass) results
    and the priors of the second pass."""
    first = decode_pass(frame, detect_pass(frame))
    priors = feedback_priors(frame, first)
    second = decode_pass(frame, detect_pass(frame, priors))
    return first, second, priors


# SNR CHOICE
def first_pass_sweep(point, snrs_db):
    """First-pass decoding results of the point's frame at each SNR."""
    return [(snr_db, decode_pass(frame, detect_pass(frame)))
            for snr_db in snrs_db
            for frame in [idd_frame(dataclasses.replace(point, snr_db=float(snr_db)))]]


def chosen_snr(sweep):
    """The swept SNR whose first-pass coded BER lies in range and is nearest 10^-2 on a log
    scale, or None."""
    low, high = IDD_FIRST_PASS_BER
    inside = [(abs(np.log10(result.ber) + 2.0), snr_db) for snr_db, result in sweep
              if low <= result.ber <= high]
    return min(inside)[1] if inside else None
