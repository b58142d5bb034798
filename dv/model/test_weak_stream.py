import numpy as np
import pytest

from gmd_model import channels, constellation, packet, priors, record, theory
from gmd_model.descriptor import LARGE, SMALL, Descriptor, channel_beats, unpack_iq_beat, unpack_noise_beat
from gmd_model.formats import FLOOR_FRAC, IQ_FRAC, LLR_MAX, NOISE_FRAC, ufloat_value
from gmd_model.ingest import NOISE_FLOOR
from gmd_model.inverter import UFLOAT_MAX

# record rounding, demapper grid and the Q5.19 biased estimate's step at lambda up to 2^17 sigma^2
LLR_TOLERANCE = 1.5
# SINR and bias where the weak column's power is at least 2^-17 of P's largest entry (24-bit blocks)
LLR_RELATIVE = 1 / 16
LLR_SCALE = 16

# PACKET OF PORT WORDS
WORDS_FLOOR = 0x40000000
WORDS_NOISE = 0x00002000
PORT_WORDS = {
    "small": (SMALL, (0x10420001, 0x00000009, 0x00020001),
              (0x00006000, 0x20000000, 0, 0), (0, 0, 0x00000040, 0x0000FFC0),
              ((0x43E243E2, 0x16A1E95F, 0x002D002D, 0xFFD3FFD3),
               (0x43E243E2, 0x16A1E95F, 0xFFD3002D, 0x002DFFD3))),
    "large": (LARGE, (0x10820001, 0x00000009, 0x00020001),
              (0x00006000, 0x20000000, 0x00002000, 0xE0000000, 0, 0, 0, 0),
              (0, 0, 0, 0, 0x0000002D, 0x0000FFD3, 0x0000002D, 0x0000FFD3),
              ((0x43E243E2, 0x16A1E95F, 0x16A116A1, 0xE95F16A1, 0x00200020, 0xFFE0FFE0, 0x00200020, 0xFFE0FFE0),
               (0x43E243E2, 0x16A1E95F, 0x16A116A1, 0xE95F16A1, 0xFFE00020, 0x0020FFE0, 0xFFE00020, 0x0020FFE0))),
}

# SWEEP
FLOORS = {"2^-12": 1 << 18, "2^-6": 1 << 24, "1/4": 1 << 28, "1": 1 << 30, "4 - 2^-30": (1 << 32) - 1}  # U2.30
NOISES = {"2^-28": NOISE_FLOOR, "2^-19": 1 << 13, "2^-14": 1 << 18}  # U0.32, on the quietest antenna
BINDING_MARGIN = 64  # REG_FLOOR over the quietest antenna's noise, at least
SHAPES = [(SMALL, 3, 1, 2), (LARGE, 5, 2, 3)]  # build, streams, weak stream, antennas of the weak stream
WEAK_QAM = {"QPSK": 1, "16-QAM": 2}
STRONG_QAM = 2
PRIOR_KINDS = ("none", "random", "certain")
COUPLINGS = ("orthogonal", "coupled")
NUM_SC = 6
NUM_SYM = 2
SINR_RANGE = (0.25, 100.0)
STRONG_PEAK = 0.55  # largest component of the strong streams, so that the block exponent is 0
WEAK_SPREAD_DB = 3.0  # extra noise on the weak stream's antennas
RANGE_MISS = ("the weak column's power is 2^-30 to 2^-21, below the 2^-23 step of P's 24-bit blocks beside the "
              "strong columns, so P_kk holds lambda alone and the weak stream's bias is lost or far off")
MU_MISS = ("at SINR 1/4 the weak stream's mu is about 2^-21 / lambda, a few steps of lambda [P^-1]_kk, which gives "
           "zero or wrong biases, and the Q5.19 biased estimate's step reaches several LLRs at lambda >= 2^19 sigma^2")
COUPLING_MISS = ("the weak stream's coupling terms are a few steps or less of the 10-bit format whose shift the "
                 "strong streams' pairs set, so T and the cancellation miss interference that float64 counts")
KNOWN_MISSES = {
    **{(floor, "2^-28", coupling): RANGE_MISS for floor in FLOORS for coupling in COUPLINGS},
    ("1", "2^-19", "orthogonal"): MU_MISS,
    ("4 - 2^-30", "2^-19", "orthogonal"): MU_MISS,
    **{(floor, noise, "coupled"): COUPLING_MISS
       for floor, noise in [("2^-12", "2^-19"), ("2^-6", "2^-19"), ("1/4", "2^-19"), ("1/4", "2^-14"),
                            ("1", "2^-19"), ("1", "2^-14"), ("4 - 2^-30", "2^-19"), ("4 - 2^-30", "2^-14")]},
}


def weak_bits(qam, weak):
    first = 2 * sum(int(code) for code in qam[:weak])
    return slice(first, first + 2 * int(qam[weak]))


def float_llrs(link, floor, records):
    """Float64 LLRs at the scale of the records, lambda = REG_FLOOR and each antenna's own noise."""
    lam = np.full(link.num_sc, floor / 2.0**FLOOR_FRAC)
    records = np.zeros((link.num_sym, link.num_sc, sum(2 * int(q) for q in link.qam))) if records is None \
        else records
    est, sinr = theory.mmse_with_priors(link.h_quantized(), link.y_quantized(), link.noise_quantized(),
                                        records, link.qam, LLR_SCALE, lam=lam)
    return theory.scale_llrs(theory.maxlog_record(est, sinr, link.qam), LLR_SCALE), sinr


def model_packet(link, desc, build, floor, records):
    pre, out, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build, floor=floor,
                                    priors=records)
    llrs = np.array([record.unpack_record(beats)[0] for beats in out]).reshape(link.num_sym, link.num_sc, -1)
    ill = np.array([record.unpack_tuser(beats[0].tuser)["ill"] for beats in out]).reshape(link.num_sym, -1)
    _, sinr, _ = packet.estimates(pre.words, link.y_port, build, desc, records)
    return pre, llrs, ill, sinr


# PACKET OF PORT WORDS
def words_link(build, desc_words, stream0, stream1, vectors):
    desc = Descriptor.from_words(*desc_words)
    num_rx = desc.num_rx
    chan = [sum(WORDS_NOISE << (32 * lane) for lane in range(num_rx))]
    chan += [row0 | row1 << 32 for row0, row1 in zip(stream0, stream1)]
    noise_port = np.array(unpack_noise_beat(chan[0], num_rx), dtype=np.int64)
    h_port = np.array([[unpack_iq_beat(word, 2) for word in chan[1:]]], dtype=np.int64)
    y_port = np.array([[unpack_iq_beat(sum(word << (32 * lane) for lane, word in enumerate(vector)), num_rx)]
                       for vector in vectors], dtype=np.int64)
    assert channel_beats(noise_port, h_port, num_rx) == [(word, int(i == num_rx)) for i, word in enumerate(chan)]

    # the sent bits are not needed, only the port values
    link = channels.Link(qam=np.array(desc.qam[:2]), h=(h_port[..., 0] + 1j * h_port[..., 1]) / 2.0**IQ_FRAC,
                         noise_var=noise_port / 2.0**NOISE_FRAC, x=np.zeros((2, 1, 2), dtype=complex), bits=[],
                         y=(y_port[..., 0] + 1j * y_port[..., 1]) / 2.0**IQ_FRAC, scale=1.0,
                         h_port=h_port, y_port=y_port, noise_port=noise_port)
    return link, desc


@pytest.mark.parametrize("size", list(PORT_WORDS))
def test_packet_of_port_words(size):
    build, desc_words, stream0, stream1, vectors = PORT_WORDS[size]
    link, desc = words_link(build, desc_words, stream0, stream1, vectors)
    pre, llrs, ill, _ = model_packet(link, desc, build, WORDS_FLOOR, None)
    exact, _ = float_llrs(link, WORDS_FLOOR, None)
    assert np.all(pre.ingest["e"] == 0)
    print(f"RESULT: packet of port words, {size} build: stream 1 LLRs {llrs[..., 2:].tolist()}, "
          f"float64 {np.round(exact[..., 2:], 2).tolist()}")

    # stream 0 saturates, stream 1 near +-7.95
    assert np.all(np.abs(llrs[..., :2]) == LLR_MAX)
    assert np.all(np.abs(exact[..., 2:]) > 7.9) and np.all(np.abs(exact[..., 2:]) < 8.0)
    assert np.all(np.abs(llrs[..., 2:] - exact[..., 2:]) <= LLR_TOLERANCE)
    assert not ill.any()


# SWEEP
def weak_link(name, build, streams, weak, weak_antennas, weak_qam, noise, coupled):
    """Strong streams on the first antennas and one weak stream on the last, its SINR spread over the subcarriers.

    A coupled link has one strong stream reach the weak stream's antennas at about the noise level.
    """
    rng = channels.generator(name)
    num_rx = build.num_rx
    strong = [stream for stream in range(streams) if stream != weak]
    strong_antennas = num_rx - weak_antennas
    qam = np.full(streams, STRONG_QAM)
    qam[weak] = weak_qam

    # noise
    variance = np.full(num_rx, noise / 2.0**NOISE_FRAC)
    variance[strong_antennas:] *= 10.0 ** (rng.uniform(0.0, WEAK_SPREAD_DB, weak_antennas) / 10.0)
    noise_port = np.floor(variance * 2.0**NOISE_FRAC + 0.5).astype(np.int64)
    variance = noise_port / 2.0**NOISE_FRAC

    # channel
    h = np.zeros((NUM_SC, num_rx, streams), dtype=np.complex128)
    block = channels.complex_normal(rng, (NUM_SC, strong_antennas, len(strong)))
    largest = np.maximum(np.abs(block.real), np.abs(block.imag)).max(axis=(-2, -1), keepdims=True)
    h[:, :strong_antennas, strong] = block * STRONG_PEAK / largest
    target = np.geomspace(*SINR_RANGE, NUM_SC)[rng.permutation(NUM_SC)]
    for sc in range(NUM_SC):
        direction = channels.complex_normal(rng, weak_antennas)
        direction /= np.sqrt(np.sum(np.abs(direction) ** 2 / variance[strong_antennas:]))
        h[sc, strong_antennas:, weak] = np.sqrt(target[sc]) * direction
        if coupled:
            h[sc, strong_antennas:, strong[0]] = channels.complex_normal(rng, weak_antennas,
                                                                          variance[strong_antennas:])
    h_port = channels.to_port_iq(h, 1.0)
    empty = ~np.any(h_port[:, :, weak] != 0, axis=(-2, -1))
    h_port[empty, strong_antennas, weak, 0] = 1

    # symbols
    x = np.zeros((NUM_SYM, NUM_SC, streams), dtype=np.complex128)
    bits = []
    for stream in range(streams):
        x[..., stream], stream_bits = constellation.random_symbols(rng, qam[stream], (NUM_SYM, NUM_SC))
        bits.append(stream_bits)
    h_used = (h_port[..., 0] + 1j * h_port[..., 1]) / 2.0**IQ_FRAC
    y = np.einsum("crs,ncs->ncr", h_used, x) + channels.complex_normal(rng, (NUM_SYM, NUM_SC, num_rx), variance)
    return channels.Link(qam=qam, h=h_used, noise_var=variance, x=x, bits=bits, y=y, scale=1.0,
                         h_port=h_port, y_port=channels.to_port_iq(y, 1.0), noise_port=noise_port)


def sweep_priors(name, kind, link, weak):
    if kind == "none":
        return None
    bits = priors.transmitted_bits(link)
    if kind == "random":
        return priors.random_priors(name, bits.shape)
    certain = priors.saturated_priors(name, bits.shape, bits)
    certain[..., weak_bits(link.qam, weak)] = 0
    return certain


def sweep_point(floor_name, noise_name, coupling):
    """Weak-stream LLR errors and wrongly treated vectors of every packet of one setting."""
    floor, noise = FLOORS[floor_name], NOISES[noise_name]
    results = []
    for build, streams, weak, weak_antennas in SHAPES:
        for qam_name, weak_qam in WEAK_QAM.items():
            for kind in PRIOR_KINDS:
                name = f"weak stream {build.num_rx} {streams} {qam_name} {floor_name} {noise_name} {coupling} {kind}"
                link = weak_link(name, build, streams, weak, weak_antennas, weak_qam, noise, coupling == "coupled")
                desc = Descriptor(pkt_id=len(results), num_streams=streams, num_rx=build.num_rx,
                                  qam=list(link.qam), num_sc=NUM_SC, num_sym=NUM_SYM, llr_scale=LLR_SCALE,
                                  prior=int(kind != "none"))
                records = sweep_priors(name, kind, link, weak)
                pre, llrs, ill, sinr = model_packet(link, desc, build, floor, records)
                exact, _ = float_llrs(link, floor, records)
                assert np.all(pre.ingest["e"] == 0), f"{name}: block exponent"
                assert np.all(pre.ingest["lambda"] == floor), f"{name}: REG_FLOOR does not bind"
                bits = weak_bits(link.qam, weak)
                weak_sinr = tuple(sinr[..., weak, :].reshape(-1, 2).T)
                treated = (ufloat_value(*weak_sinr) == 0) | (ufloat_value(*weak_sinr) == ufloat_value(*UFLOAT_MAX))
                error = np.abs(llrs[..., bits] - exact[..., bits])
                results.append({
                    "name": name,
                    "error": error,
                    "outside": error > LLR_TOLERANCE + LLR_RELATIVE * np.abs(exact[..., bits]),
                    "wrong": int(np.count_nonzero(treated | ill.reshape(-1).astype(bool))),
                    "exact": np.abs(exact[..., bits]),
                })
    return results


def sweep_grid():
    points = []
    for floor_name, floor in FLOORS.items():
        for noise_name, noise in NOISES.items():
            if floor / 2.0**FLOOR_FRAC < BINDING_MARGIN * noise / 2.0**NOISE_FRAC:
                continue
            for coupling in COUPLINGS:
                reason = KNOWN_MISSES.get((floor_name, noise_name, coupling))
                marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
                points.append(pytest.param(floor_name, noise_name, coupling, marks=marks,
                                           id=f"floor {floor_name}-noise {noise_name}-{coupling}"))
    return points


@pytest.mark.parametrize("floor_name, noise_name, coupling", sweep_grid())
def test_weak_stream_llrs_follow_float(floor_name, noise_name, coupling):
    results = sweep_point(floor_name, noise_name, coupling)
    checked = sum(result["error"].size for result in results)
    outside = sum(int(np.count_nonzero(result["outside"])) for result in results)
    wrong = sum(result["wrong"] for result in results)
    worst = max(results, key=lambda result: result["error"].max())
    print(f"RESULT: weak stream, REG_FLOOR {floor_name}, noise {noise_name}, {coupling}: {outside} of {checked} "
          f"LLRs outside tolerance, largest error {worst['error'].max():.2f} ({worst['name']}), "
          f"{wrong} vectors wrongly treated")
    assert wrong == 0, f"{wrong} weak-stream vectors with SINR 0 or the largest value, or flagged"
    assert outside == 0, f"{outside} of {checked} weak-stream LLRs outside the tolerance"


def test_float_weak_stream_sinr():
    # orthogonal columns at lambda far above sigma^2 keep the SINR |h|^2 / sigma^2
    h = np.zeros((1, 4, 2), dtype=np.complex128)
    h[0, :2, 0] = (0.75, 0.25j)
    h[0, 2:, 1] = (2.0**-9, -(2.0**-9))
    noise = np.full(4, 2.0**-19)
    for lam in (2.0**-19, 2.0**-12, 1.0, 4.0):
        result = theory.mmse(h, noise, np.array([lam]))
        assert result["sinr"][0, 1] == pytest.approx(4.0, rel=1e-9)
        assert result["mu"][0, 1] == pytest.approx(2.0**-17 / (2.0**-17 + lam), rel=1e-6)
    plain = theory.mmse(h, noise)
    assert np.allclose(theory.mmse(h, noise, np.array([2.0**-19]))["sinr"], plain["sinr"], rtol=1e-9)
