import functools

import numpy as np
import pytest

import study
from gmd_model import channels, demapper, linear_det, packet, priors, record, soft_sym, theory
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import FLOOR_FRAC, NOISE_FRAC
from gmd_model.ingest import NOISE_FLOOR

SNRS_DB = [5, 12, 20, 30, 40]
FLOORS = [0x1, 0x400, 0x12345, 0x3000000]
SHAPES = [(LARGE, 8, 8, "8x8"), (SMALL, 4, 4, "4x4"), (SMALL, 2, 4, "2on4")]
CODES = [2, 3, 4, 5]  # 16-QAM to 1024-QAM
NUM_SC = 12
NUM_SYM = 2
LLR_SCALE = 16

# points below the sign target
KNOWN_MISSES = {
    ("8x8", "column", 40): "G rows of the streams with gain up to 4.9 % off float64 in direction beside a zero "
                           "column (0.09 % in the all-zero packets), so 24 of 3,859 confident signs disagree "
                           "without priors and 25 of 3,964 with them",
}


def zero_gain_link(name, streams, rx, snr_db, shift, kind):
    """A link with one zero column on every subcarrier, or an all-zero channel on every other one."""
    zero = shift % streams
    qam = [CODES[(stream - zero + shift) % len(CODES)] for stream in range(streams)]
    h = channels.channel_matrices(channels.generator(name), NUM_SC, rx, streams)
    if kind == "column":
        h[..., zero] = 0.0
    else:
        h[::2] = 0.0
    return channels.make_link(name, rx, streams, qam, NUM_SC, NUM_SYM, snr_db, h=h)


def record_llrs(records):
    return np.array([record.unpack_record(beats)[0] for beats in records]).reshape(NUM_SYM, NUM_SC, -1)


def stream_of_bits(qam):
    return np.repeat(np.arange(len(qam)), 2 * np.asarray(qam))


def old_rule_llrs(pre, link, desc, build, records):
    """LLRs with the SINR rule from before a zero G row counted, which gives V = 0 the largest SINR.

    A G row of ones stands in for every stream, so only the bias and V decide.
    """
    fields = packet.unpack_states(pre.words, build)
    est, _, _ = packet.estimates(pre.words, link.y_port, build, desc, records)
    if records is None:
        variance = np.full((NUM_SYM, NUM_SC, build.num_streams), soft_sym.VAR_ONE, dtype=np.int64)
    else:
        _, variance = packet.soft_inputs(desc, records, NUM_SYM, NUM_SC, build)
    mant, exp = linear_det.vector_sinr(np.ones_like(fields["g"]), fields["noise"][..., 0], fields["noise"][..., 1],
                                       fields["bias"][..., 0], fields["bias"][..., 1], fields["coupling"],
                                       fields["c_sh"], variance)
    return np.concatenate([demapper.demap_stream(est[..., s, :], mant[..., s], exp[..., s], code, LLR_SCALE)
                           for s, code in enumerate(link.qam)], axis=-1)


def float_llrs(pre, link, records):
    """Float64 max-log LLRs (sym, sc, bits) in natural units, at the block's lambda and exponent.

    The block's lambda enters as the whitened noise of each subcarrier, so G, mu and the coupling
    terms are those of the block. Where the floor binds, the filtered noise comes out high and the
    SINR low, which only makes the float64 LLRs smaller, and only their signs are compared.
    """
    noise = np.maximum(link.noise_port, NOISE_FLOOR) / 2.0**NOISE_FRAC
    lam = pre.ingest["lambda"] / 2.0**FLOOR_FRAC / 4.0 ** pre.ingest["e"].astype(np.float64)
    h = link.h_quantized()
    y = link.y_quantized()
    parts = []
    for sc in range(NUM_SC):
        noise_sc = noise * lam[sc] / noise.min()
        if records is None:
            est, sinr = theory.unbiased_estimates(h[sc:sc + 1], y[:, sc:sc + 1], noise_sc)
        else:
            est, sinr = theory.mmse_with_priors(h[sc:sc + 1], y[:, sc:sc + 1], noise_sc, records[:, sc:sc + 1],
                                                link.qam, LLR_SCALE)
        parts.append(theory.maxlog_record(est, sinr, link.qam))
    return np.concatenate(parts, axis=1)


@functools.lru_cache(maxsize=None)
def zero_gain_packets(build, streams, rx, kind, with_priors, snr_db):
    """Bit-true, old-rule and float64 LLRs and the bits without gain, one packet per floor."""
    results = []
    for position, floor in enumerate(FLOORS):
        index = SNRS_DB.index(snr_db) * len(FLOORS) + position
        name = f"zero gain {kind} {build.num_rx} {streams} {rx} {snr_db} {floor} {with_priors}"
        link = zero_gain_link(name, streams, rx, snr_db, index, kind)
        desc = Descriptor(pkt_id=index, num_streams=streams, num_rx=rx, qam=list(link.qam), num_sc=NUM_SC,
                          num_sym=NUM_SYM, llr_scale=LLR_SCALE, prior=int(with_priors))
        records = priors.random_priors(name, (NUM_SYM, NUM_SC, desc.rec_llrs())) if with_priors else None
        pre, out, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build, floor=floor,
                                        priors=records)
        gain = np.any(link.h_port != 0, axis=(-3, -1))
        rows = packet.unpack_states(pre.words, build)["g"][:, :streams]
        llrs = record_llrs(out)
        results.append({
            "name": name,
            "llrs": llrs,
            "old": old_rule_llrs(pre, link, desc, build, records),
            "exact": float_llrs(pre, link, records),
            "zero_bits": np.broadcast_to(~gain[:, stream_of_bits(link.qam)], llrs.shape),
            "rows_agree": np.array_equal(np.any(rows != 0, axis=(-2, -1)), gain),
        })
    return results


def grid(known=None):
    points = []
    for build, streams, rx, shape in SHAPES:
        for kind in ("column", "matrix"):
            for with_priors in (False, True):
                for snr_db in SNRS_DB:
                    reason = (known or {}).get((shape, kind, snr_db))
                    marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
                    label = f"{shape}-{kind}-{'priors' if with_priors else 'plain'}-{snr_db}db"
                    points.append(pytest.param(build, streams, rx, kind, with_priors, snr_db, marks=marks,
                                               id=label))
    return points


@pytest.mark.parametrize("build, streams, rx, kind, with_priors, snr_db", grid())
def test_streams_without_gain_give_zero_llrs(build, streams, rx, kind, with_priors, snr_db):
    old_wrong = 0
    for result in zero_gain_packets(build, streams, rx, kind, with_priors, snr_db):
        name, llrs, zero_bits = result["name"], result["llrs"], result["zero_bits"]
        assert result["rows_agree"], f"{name}: the state's zero G rows are not the zero columns"
        assert zero_bits.any()

        # both models
        assert np.all(np.isfinite(result["exact"]))
        assert not np.any(result["exact"][zero_bits])
        assert not np.any(llrs[zero_bits]), f"{name}: nonzero LLR on a stream without gain"

        # streams with gain keep the LLRs of the old rule
        assert np.array_equal(llrs[~zero_bits], result["old"][~zero_bits]), name
        old_wrong += int(np.count_nonzero(result["old"][zero_bits]))

    # the old rule must go wrong somewhere on these packets, or they prove nothing
    assert old_wrong > 0


@pytest.mark.parametrize("build, streams, rx, kind, with_priors, snr_db", grid(KNOWN_MISSES))
def test_streams_with_gain_keep_float_signs(build, streams, rx, kind, with_priors, snr_db):
    confident = wrong = 0
    for result in zero_gain_packets(build, streams, rx, kind, with_priors, snr_db):
        exact = result["exact"]
        checked = ~result["zero_bits"] & (np.abs(exact) > study.LLR_THRESHOLD)
        confident += int(np.count_nonzero(checked))
        wrong += int(np.count_nonzero(np.sign(result["llrs"][checked]) != np.sign(exact[checked])))
    assert confident > 0
    assert 1 - wrong / confident >= study.AGREEMENT_TARGET, f"{wrong} of {confident} confident bits disagree"


def test_float_mmse_of_a_zero_column():
    h = channels.channel_matrices(channels.generator("float zero column"), 4, 4, 3)
    h[:, :, 1] = 0.0
    h[3] = 0.0
    noise = np.array([0.01, 0.02, 0.01, 0.04])
    result = theory.mmse(h, noise)
    assert np.array_equal(result["gain"], np.array([[True, False, True]] * 3 + [[False] * 3]))
    assert not result["mu"][~result["gain"]].any() and not result["sinr"][~result["gain"]].any()
    assert np.all(result["mu"][result["gain"]] > 0) and np.all(result["sinr"][result["gain"]] > 0)

    y = channels.complex_normal(channels.generator("float zero column y"), (2, 4, 4))
    with np.errstate(all="raise"):
        est, sinr = theory.unbiased_estimates(h, y, noise)
        prior_est, prior_sinr = theory.mmse_with_priors(h, y, noise, np.full((2, 4, 12), 90), [2, 2, 2], 16)
    for values in (est, prior_est, prior_sinr):
        assert not values[..., ~result["gain"]].any()
    assert np.all(prior_sinr[..., result["gain"]] > 0)
