import dataclasses
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

MODEL = Path(__file__).resolve().parents[1] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

import gmd_model  # noqa: E402
from gmd_model import channels, constellation, descriptor, drsd, formats  # noqa: E402
from gmd_model import ingest, theory  # noqa: E402
from gmd_model import packet as model_packet  # noqa: E402

from top import regs  # noqa: E402
from top.scoreboard import Record  # noqa: E402

LLR_SCALE_ONE = 1 << formats.LLR_SCALE_FRAC
REG_FLOOR_RESET = model_packet.REG_FLOOR_RESET
# Packets take the register map's ILL_SHIFT unless their test writes CONFIG, because that is
# what the block copies at a packet's start
REGISTER_MAP = regs.load()
ILL_SHIFT_RESET = REGISTER_MAP.field("CONFIG", "ILL_SHIFT").get(REGISTER_MAP.reg("CONFIG").reset)
MODE_MMSE = formats.MODE_MMSE
MODE_DRSD = formats.MODE_DRSD


Build = descriptor.Build
LARGE = descriptor.LARGE
SMALL = descriptor.SMALL


@dataclass
class Packet:
    pkt_id: int
    link: channels.Link
    build: Build
    llr_scale: int = LLR_SCALE_ONE
    reg_floor: int = REG_FLOOR_RESET
    ill_shift: int = ILL_SHIFT_RESET
    mode: int = formats.MODE_MMSE
    counter_hyp: int = 0
    pair: bool = False
    records: list = field(default_factory=list)
    junk_seed: int = None  # fill ignored lanes with noise
    ill: np.ndarray = None  # per subcarrier, from the model
    words: list = None  # state words per subcarrier, from the model
    completion: object = None  # completion entry, from the model
    exponents: np.ndarray = None  # block exponent e per subcarrier, from the model
    keep: bool = False
    prior: bool = False
    repass: bool = False
    source_id: int = 0
    first_pass: object = None  # for a repass, the chain's first pass, whose bank it reads
    priors: np.ndarray = None  # (sym, sc, llrs) sent on s_axis_prior, 8-bit
    prior_fault: str = None
    staged_shape: object = None  # shape fields a repass writes to the staging registers
    detected_priors: np.ndarray = None  # priors the vectors get when a fault upstream moved them
    prior_frame_expected: bool = None  # PRIOR_FRAME of a pass hit by an earlier pass's fault

    @property
    def num_rx(self):
        return self.link.num_rx

    @property
    def num_streams(self):
        return self.link.num_streams

    @property
    def num_sc(self):
        return self.link.num_sc

    @property
    def num_sym(self):
        return self.link.num_sym

    @property
    def vectors(self):
        return self.num_sc * self.num_sym

    @property
    def qam(self):
        codes = [int(code) for code in self.link.qam]
        return codes + [0] * (formats.MAX_STREAMS - len(codes))

    @property
    def ill_count(self):
        return int(np.count_nonzero(self.ill)) if self.ill is not None else 0

    @property
    def llr_count(self):
        return gmd_model.record.record_llr_count(self.qam, self.num_streams)

    def descriptor(self):
        desc = descriptor.Descriptor(
            pkt_id=self.pkt_id, num_streams=self.num_streams, num_rx=self.num_rx, qam=self.qam,
            num_sc=self.num_sc, num_sym=self.num_sym, llr_scale=self.llr_scale, mode=self.mode,
            counter_hyp=self.counter_hyp, keep=int(self.keep), prior=int(self.prior),
            repass=int(self.repass), source_id=self.source_id)
        # Set after construction, so that a refusal can be staged on a model without the field
        desc.pair = int(self.pair)
        return desc

    def staged(self):
        """The descriptor as software writes it, which for a repass may carry another shape."""
        desc = self.descriptor()
        if self.repass and self.staged_shape is not None:
            for name, value in self.staged_shape.items():
                setattr(desc, name, value)
        return desc

    # PORT BEATS
    def junk(self, lanes_used, lanes, width, salt):
        """Random fill of the lanes that the block must ignore, zero unless junk_seed is set."""
        if self.junk_seed is None or lanes_used >= lanes:
            return 0
        rng = np.random.default_rng([self.junk_seed, salt])
        word = 0
        for lane in range(lanes_used, lanes):
            word |= int(rng.integers(0, 1 << width)) << (lane * width)
        return word

    def chan_beats(self):
        lanes = self.build.axis_w // formats.CPLX_W
        beats = [beat for beat, _ in descriptor.channel_beats(
            self.link.noise_port, self.link.h_port, self.num_rx)]
        beats[0] |= self.junk(self.num_rx, lanes, formats.NOISE_W, 0)
        for index in range(1, len(beats)):
            beats[index] |= self.junk(self.num_streams, lanes, formats.CPLX_W, index)
        return beats

    def vec_beats(self):
        lanes = self.build.axis_w // formats.CPLX_W
        beats = [beat for beat, _ in descriptor.vector_beats(self.link.y_port)]
        return [beat | self.junk(self.num_rx, lanes, formats.CPLX_W, 1 << 20 | index)
                for index, beat in enumerate(beats)]

    @staticmethod
    def framed(beats, fault):
        """tlast per beat: on the last beat, or moved by a framing fault.

        "missing" drops it, "early" moves it one beat ahead, and "first" adds one on the
        first beat, which is where a late tlast of the previous packet lands.
        """
        tlasts = [False] * len(beats)
        tlasts[-1] = fault not in ("missing", "early")
        if fault == "early":
            tlasts[-2] = True
        if fault == "first":
            tlasts[0] = True
        return beats, tlasts

    def chan_stream(self, fault=None):
        return self.framed(self.chan_beats(), fault)

    def vec_stream(self, fault=None):
        return self.framed(self.vec_beats(), fault)

    def prior_beats(self, priors=None):
        """One beat per prior record in the LLR record layout, junk in the lanes past the count."""
        priors = self.priors if priors is None else priors
        beats = []
        lanes = formats.LLR_LANES
        for index, values in enumerate(np.reshape(priors, (-1, self.llr_count))):
            for start in range(0, self.llr_count, lanes):
                chunk = [int(v) for v in values[start:start + lanes]]
                word = formats.pack_lanes(chunk, formats.LLR_W)
                beats.append(word | self.junk(len(chunk), lanes, formats.LLR_W, 1 << 21 | index))
        return beats

    def prior_stream(self, fault=None):
        """(beats, tlasts) of the pass's prior records with a framing fault.

        "drop" loses the middle record and "add" repeats the last one, each with tlast on the
        last beat sent. "missing" and "early" move tlast on an intact stream.
        """
        fault = self.prior_fault if fault is None else fault
        records = list(np.reshape(self.priors, (-1, self.llr_count)))
        if fault == "drop":
            del records[len(records) // 2]
        elif fault == "add":
            records.append(records[-1])
        beats = self.prior_beats(np.array(records, dtype=np.int64))
        return self.framed(beats, fault if fault in ("missing", "early") else None)

    def effective_priors(self):
        """Priors each vector is detected with, after the realignment of a framing fault.

        A record lost upstream shifts the later ones by one vector, and the vector whose
        record never comes is detected with zero priors. An early tlast on the first beat of
        a two-beat last record leaves that record incomplete, which also counts as lost.
        """
        if not self.prior:
            return np.zeros((self.num_sym, self.num_sc, self.llr_count), dtype=np.int64)
        if self.detected_priors is not None:
            return np.clip(self.detected_priors, -formats.LLR_MAX, formats.LLR_MAX)
        records = np.reshape(np.clip(self.priors, -formats.LLR_MAX, formats.LLR_MAX),
                             (-1, self.llr_count)).astype(np.int64)
        vectors = self.vectors
        if self.prior_fault == "drop":
            middle = vectors // 2
            kept = np.concatenate([records[:middle], records[middle + 1:]])
            records = np.concatenate([kept, np.zeros((1, self.llr_count), dtype=np.int64)])
        elif self.prior_fault == "early":
            records = records.copy()
            records[-1:] = 0
        return records.reshape(self.num_sym, self.num_sc, self.llr_count)

    @property
    def prior_framing_error(self):
        if self.prior_frame_expected is not None:
            return self.prior_frame_expected
        return bool(self.prior and self.prior_fault)

    # EXPECTATIONS
    def set_erasable(self):
        for record in self.records:
            record.erasable = True


def expected_records(packet, llrs, ill):
    """Records of every vector of a packet from LLRs (sym, sc, bits) and flags per subcarrier."""
    records = []
    last_index = packet.vectors - 1
    for sym in range(packet.num_sym):
        for sc in range(packet.num_sc):
            index = sym * packet.num_sc + sc
            records.append(Record(packet.pkt_id, sym, sc, tuple(int(v) for v in llrs[sym, sc]),
                                  ill=bool(ill[sc]), first=index == 0, last=index == last_index))
    return records


def erasure_records(packet):
    """Erasure records of every vector of a packet, which need no model run."""
    count = gmd_model.record.record_llr_count(packet.qam, packet.num_streams)
    records = expected_records(packet, np.zeros((packet.num_sym, packet.num_sc, count), int),
                               np.zeros(packet.num_sc, bool))
    return [record.erased() for record in records]


def record_of(beats):
    """Scoreboard record of the model's beats."""
    llrs, user = gmd_model.record.unpack_record(beats)
    return Record(user["pkt_id"], user["sym"], user["sc"], tuple(int(v) for v in llrs),
                  ill=bool(user["ill"]), erasure=bool(user["erasure"]), first=bool(user["first"]),
                  last=bool(user["last"]))


def model_has_pair():
    """True when the reference model's descriptor carries PAIR and its pair form is present."""
    fields = getattr(descriptor.Descriptor, "__dataclass_fields__", {})
    try:
        from gmd_model import drsd_pair  # noqa: F401
    except ImportError:
        return False
    return "pair" in fields


def run_model(packet):
    """Bit-true state, records and completion of a packet from the reference model.

    A repass runs on its first pass's channel and settings, with its own vectors.
    """
    if packet.pair and not model_has_pair():
        raise RuntimeError(f"packet {packet.pkt_id} has PAIR set, and the reference model has "
                           "no pair form to give its records")
    first = packet.first_pass if packet.repass else packet
    priors = packet.effective_priors() if packet.prior else None
    pre, beats, completion = model_packet.run_packet(
        packet.descriptor(), first.link.noise_port, first.link.h_port, packet.link.y_port,
        first.build, floor=first.reg_floor, ill_shift=first.ill_shift, priors=priors)
    if packet.repass:
        completion.ill_count = 0
    packet.ill = np.asarray(pre.ill, dtype=bool)
    packet.words = pre.words
    packet.records = [record_of(record) for record in beats]
    packet.completion = completion
    packet.exponents = np.asarray(pre.ingest["e"], dtype=np.int64)
    return packet


def zero_priors(packet):
    return np.zeros((packet.num_sym, packet.num_sc, packet.llr_count), dtype=np.int64)


def make_repass(first, pkt_id, keep=False, prior=False, priors=None, num_sym=None,
                llr_scale=None, counter_hyp=None, vector_seed=None, model=True, prior_fault=None):
    """A repass of first's chain: its vectors again (or fewer symbols, or new noise).

    vector_seed adds a small random offset to every received sample, as a new reception of
    the same channel would. priors default to zero when prior is set.
    """
    link = first.link
    num_sym = num_sym or link.num_sym
    if num_sym != link.num_sym or vector_seed is not None:
        if num_sym > link.num_sym:
            raise ValueError("a repass takes at most its first pass's symbols")
        y_port = np.array(link.y_port[:num_sym])
        if vector_seed is not None:
            rng = np.random.default_rng(vector_seed)
            y_port = np.clip(y_port + rng.integers(-96, 97, size=y_port.shape),
                             -(1 << (formats.IQ_W - 1)), (1 << (formats.IQ_W - 1)) - 1)
        link = dataclasses.replace(link, x=link.x[:num_sym], y=link.y[:num_sym], y_port=y_port,
                                   bits=[bits[:num_sym] for bits in link.bits])
    packet = Packet(pkt_id, link, first.build,
                    llr_scale=first.llr_scale if llr_scale is None else llr_scale,
                    reg_floor=first.reg_floor, ill_shift=first.ill_shift, mode=first.mode,
                    counter_hyp=first.counter_hyp if counter_hyp is None else counter_hyp,
                    pair=first.pair, keep=keep, prior=prior, repass=True, source_id=first.pkt_id,
                    first_pass=first, prior_fault=prior_fault)
    if prior:
        packet.priors = zero_priors(packet) if priors is None else np.asarray(priors)
    return run_model(packet) if model else packet


def with_priors(packet, priors, prior_fault=None, model=True):
    """The packet as a pass with PRIOR and the given priors (sym, sc, llrs)."""
    packet.prior = True
    packet.priors = np.asarray(priors, dtype=np.int64)
    packet.prior_fault = prior_fault
    return run_model(packet) if model else packet


def model_estimates(packet):
    """Bit-true Q4.14 estimates of every vector, complex (sym, sc, streams), with any priors."""
    priors = packet.effective_priors() if packet.prior else None
    est, _, _ = model_packet.estimates(packet.words, packet.link.y_port, packet.build,
                                       packet.descriptor(), priors)
    return est[..., 0] + 1j * est[..., 1]


def make_packet(name, pkt_id, build, num_rx=None, num_streams=None, qam=3, num_sc=16, num_sym=2,
                snr_db=25.0, rho=0.0, peak=0.9, spread_db=0.0, sc_gain=None, llr_scale=None,
                reg_floor=REG_FLOOR_RESET, ill_shift=ILL_SHIFT_RESET, model=True,
                mode=MODE_MMSE, counter_hyp=0, keep=False, pair=False):
    """A random packet on a seed named by name, with its expected records when model is set."""
    link = channels.make_link(name, num_rx or build.num_rx, num_streams or build.num_streams,
                              qam, num_sc, num_sym, snr_db, rho=rho, peak=peak,
                              spread_db=spread_db, sc_gain=sc_gain)
    packet = Packet(pkt_id, link, build, llr_scale=llr_scale or LLR_SCALE_ONE,
                    reg_floor=reg_floor, ill_shift=ill_shift, mode=mode, counter_hyp=counter_hyp,
                    keep=keep, pair=pair)
    return run_model(packet) if model else packet


def link_from_channel(name, h, noise_var, qam, num_sym, peak=0.9, bits=None):
    """A packet's link on a given channel (sc, rx, streams) and noise, in the model's formats.

    The scale to the ports follows the model's generator: the largest I or Q component of H
    and y lands at peak of full scale, and the noise variances follow its square. bits, one
    array (sym, sc, 2c) per stream, replaces the random symbols.
    """
    rng = channels.generator(name)
    num_sc, num_rx, num_streams = h.shape
    noise_var = np.asarray(noise_var, dtype=np.float64)
    qam = np.broadcast_to(np.asarray(qam, dtype=np.int64), (num_streams,)).copy()
    x = np.zeros((num_sym, num_sc, num_streams), dtype=np.complex128)
    if bits is None:
        bits = []
        for stream in range(num_streams):
            symbols, stream_bits = constellation.random_symbols(rng, qam[stream],
                                                                (num_sym, num_sc))
            x[..., stream] = symbols
            bits.append(stream_bits)
    else:
        bits = [np.asarray(stream_bits, dtype=np.int8) for stream_bits in bits]
        for stream, stream_bits in enumerate(bits):
            x[..., stream] = constellation.map_bits(stream_bits, qam[stream])
    noise = channels.complex_normal(rng, (num_sym, num_sc, num_rx), noise_var)
    y = np.einsum("crs,ncs->ncr", h, x) + noise
    largest = max(np.abs(h.real).max(), np.abs(h.imag).max(), np.abs(y.real).max(),
                  np.abs(y.imag).max())
    scale = peak / largest
    noise_port = np.clip(np.floor(noise_var * scale**2 * 2.0**formats.NOISE_FRAC + 0.5), 0,
                         2.0**formats.NOISE_W - 1).astype(np.int64)
    return channels.Link(qam=qam, h=h, noise_var=noise_var, x=x, bits=bits, y=y, scale=scale,
                         h_port=channels.to_port_iq(h, scale), y_port=channels.to_port_iq(y, scale),
                         noise_port=noise_port)


def packet_from_channel(name, pkt_id, build, h, noise_var, qam, num_sym, peak=0.9, model=True,
                        bits=None, **options):
    packet = Packet(pkt_id, link_from_channel(name, h, noise_var, qam, num_sym, peak, bits),
                    build, **options)
    return run_model(packet) if model else packet


def twin(packet, pkt_id, mode, counter_hyp=None, model=True, pair=False):
    """The same link, vectors and settings sent as another packet in the given mode."""
    other = Packet(pkt_id, packet.link, packet.build, llr_scale=packet.llr_scale,
                   reg_floor=packet.reg_floor, ill_shift=packet.ill_shift, mode=mode,
                   counter_hyp=packet.counter_hyp if counter_hyp is None else counter_hyp,
                   pair=pair)
    return run_model(other) if model else other


def link_from_symbols(h, bits, qam):
    """A noise-free link on a channel already in port units (sc, rx, streams).

    bits holds each stream's bits (sym, sc, 2c). y = H x is quantized like H, and the noise
    beat is zero, which ingest raises to its noise floor.
    """
    h = np.asarray(h, dtype=np.complex128)
    num_rx = h.shape[1]
    qam = np.asarray(qam, dtype=np.int64)
    x = np.stack([constellation.map_bits(stream_bits, code)
                  for stream_bits, code in zip(bits, qam)], axis=-1)
    y = np.einsum("crs,ncs->ncr", h, x)
    return channels.Link(qam=qam, h=h, noise_var=np.zeros(num_rx), x=x, bits=list(bits), y=y,
                         scale=1.0, h_port=channels.to_port_iq(h, 1.0),
                         y_port=channels.to_port_iq(y, 1.0),
                         noise_port=np.zeros(num_rx, dtype=np.int64))


# FLOAT64 REFERENCES
def float_system(packet, sc):
    """Scaled, whitened float64 channel (rx, streams) and vectors (sym, rx) of one subcarrier.

    Also returns lambda and the DRSD floor lambda_D. The block exponent is the model's, and
    everything else is computed in float64 from the port values.
    """
    link = packet.link
    noise = np.maximum(link.noise_port, ingest.NOISE_FLOOR) / 2.0**formats.NOISE_FRAC
    weights = np.sqrt(noise.min() / noise)
    gain = 2.0 ** int(packet.exponents[sc])
    h_n = gain * weights[:, None] * link.h_quantized()[sc]
    y_n = gain * weights * link.y_quantized()[:, sc]
    lam = max(gain**2 * noise.min(), packet.reg_floor / 2.0**formats.FLOOR_FRAC)
    p = np.conj(h_n.T) @ h_n + lam * np.eye(packet.num_streams)
    return h_n, y_n, lam, drsd.float_floor(np.diagonal(p), lam, packet.num_streams)


def drsd_float_llrs(packet):
    """Natural-log LLRs (sym, sc, bits) of the float64 DRSD model with the packet's settings."""
    llrs = []
    for sc in range(packet.num_sc):
        h_n, y_n, lam, lam_d = float_system(packet, sc)
        llrs.append(drsd.float_detect(h_n, y_n, lam_d, packet.qam, packet.counter_hyp,
                                      drsd.float_order(h_n, lam)))
    return np.stack(llrs, axis=1)


def maxlog_float_llrs(packet):
    """Natural-log LLRs (sym, sc, bits) of brute-force max-log over all transmit vectors."""
    llrs = []
    for sc in range(packet.num_sc):
        h_n, y_n, lam, _ = float_system(packet, sc)
        llrs.append(drsd.maxlog_exhaustive(h_n, y_n, lam, packet.qam))
    return np.stack(llrs, axis=1)


def quantized_llrs(llrs, llr_scale):
    """sat(round(ls x L)) of float LLRs, with ls the U4.4 scale and round half up."""
    scaled = np.asarray(llrs, dtype=np.float64) * llr_scale / 2.0**formats.LLR_SCALE_FRAC
    return np.clip(np.floor(scaled + 0.5), -formats.LLR_MAX, formats.LLR_MAX)


def sign_agreement(rtl_llrs, float_llrs, llr_scale):
    """Bits whose 8-bit LLR has the sign of sat(round(ls x L_float)), zero being its own sign."""
    expected = np.sign(quantized_llrs(float_llrs, llr_scale))
    seen = np.sign(np.asarray(rtl_llrs).reshape(expected.shape))
    return int(np.count_nonzero(seen == expected)), int(expected.size)


def bit_errors(packet, llrs):
    """Hard decisions of a packet's LLRs (sym, sc, bits) that differ from the sent bits."""
    sent = np.concatenate(packet.link.bits, axis=-1)
    return int(np.count_nonzero(theory.hard_bits(np.reshape(llrs, sent.shape)) != sent)), sent.size
