import numpy as np
import pytest

from gmd_model import channels, inverter, linear_det, packet, priors, soft_sym, theory
from gmd_model.descriptor import LARGE, PROOF, SMALL, Descriptor, descriptor_error
from gmd_model.formats import ufloat_unpack, ufloat_value

NOISE_BOUND = (2.0**-14, 2.0**-16)  # relative error of N_k, constant and per unit of cond(P)
BUILDS = [(LARGE, 8, 8), (LARGE, 5, 8), (SMALL, 4, 4), (SMALL, 3, 4), (PROOF, 2, 2)]


def make(name, build, streams, rx, qam, num_sc, num_sym, snr_db=25.0, llr_scale=16, **options):
    qam = np.resize(np.asarray(qam, dtype=np.int64), streams)
    link = channels.make_link(name, rx, streams, qam, num_sc, num_sym, snr_db, **options)
    desc = Descriptor(pkt_id=0x21, num_streams=streams, num_rx=rx, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, llr_scale=llr_scale, prior=1)
    return link, desc


def channel_state(build, streams, rho, snr_db, spread_db=0.0, num_sc=60):
    link, desc = make(f"mmse prior state {build.num_rx} {streams} {rho} {snr_db}", build, streams,
                      build.num_rx, 3, num_sc, 1, snr_db, rho=rho, spread_db=spread_db)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    return link, desc, pre, theory.mmse(link.h_quantized(), link.noise_quantized())


# PASSES WITH AND WITHOUT PRIORS
def test_mmse_pass_with_priors_is_legal():
    desc = Descriptor(pkt_id=5, num_streams=8, num_rx=8, qam=[5] * 8, num_sc=64, num_sym=2, llr_scale=16,
                      prior=1)
    assert not descriptor_error(desc, LARGE)
    desc.llr_scale = 0
    assert descriptor_error(desc, LARGE)


@pytest.mark.parametrize("build, streams, rx", BUILDS)
@pytest.mark.parametrize("llr_scale", [16, 37])
def test_zero_priors_equal_a_pass_without_priors(build, streams, rx, llr_scale):
    link, desc = make(f"mmse zero priors {build.num_rx} {streams} {rx}", build, streams, rx, [1, 2, 3, 4, 5],
                      12, 3, llr_scale=llr_scale)
    zero = np.zeros((3, 12, desc.rec_llrs()), dtype=np.int64)
    _, plain, plain_done = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build)
    _, with_zero, zero_done = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build,
                                                priors=zero)
    assert with_zero == plain and zero_done == plain_done


@pytest.mark.parametrize("build, streams, rx", BUILDS)
def test_priors_change_the_records(build, streams, rx):
    link, desc = make(f"mmse priors change {build.num_rx} {streams} {rx}", build, streams, rx, 3, 12, 3)
    records = priors.random_priors("mmse priors change", (3, 12, desc.rec_llrs()))
    _, plain, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build)
    _, changed, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, build, priors=records)
    assert changed != plain


def test_early_prior_tlast_gives_zero_priors():
    link, desc = make("mmse early tlast", LARGE, 6, 8, 4, 10, 2)
    records = priors.random_priors("mmse early tlast", (2, 10, desc.rec_llrs()))
    cut = records.copy().reshape(20, -1)
    cut[13:] = 0
    _, early, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, LARGE, priors=records,
                                    priors_taken=13)
    _, explicit, _ = packet.run_packet(desc, link.noise_port, link.h_port, link.y_port, LARGE,
                                       priors=cut.reshape(records.shape))
    assert early == explicit


@pytest.mark.parametrize("build, streams, rx", BUILDS)
def test_vector_form_matches_the_packet(build, streams, rx):
    link, desc = make(f"mmse vector form {build.num_rx} {streams} {rx}", build, streams, rx, [5, 1, 4, 2, 3],
                      6, 4, llr_scale=29)
    records = priors.random_priors("mmse vector form", (4, 6, desc.rec_llrs()))
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    est, sinr, ill = packet.estimates(pre.words, link.y_port, build, desc, records)
    slots = soft_sym.record_slots(records, desc.qam, streams, build.num_streams)
    y = np.zeros((build.num_rx, 2), dtype=np.int64)
    for sym in range(4):
        for sc in range(6):
            y[:rx] = link.y_port[sym, sc]
            one, words, flag = linear_det.linear_det_vector(pre.words[sc], y, build.num_rx, build.num_streams,
                                                            slots[sym, sc], desc.qam, streams, desc.llr_scale)
            assert np.array_equal(one, est[sym, sc]) and flag == ill[sc]
            assert [ufloat_unpack(word) for word in words] == [tuple(v) for v in sinr[sym, sc]]


# SINR WITHOUT PRIORS
@pytest.mark.parametrize("build, streams, spread_db", [(build, streams, spread) for spread in (0.0, 8.0)
                                                       for build, streams in [(LARGE, 8), (LARGE, 5), (SMALL, 4),
                                                                              (SMALL, 3)]])
def test_sinr_without_priors_follows_the_diagonal(build, streams, spread_db):
    link, desc, pre, exact = channel_state(build, streams, 0.0, 30.0, spread_db=spread_db, num_sc=40)
    _, sinr, _ = packet.estimates(pre.words, np.zeros((1, 40, build.num_rx, 2), dtype=np.int64), build)
    value = ufloat_value(sinr[0, :, :streams, 0], sinr[0, :, :streams, 1])

    # N_k no longer cancels against the coupling terms, so only float64 is a fair reference
    assert np.allclose(value, exact["sinr"], rtol=2.0**-8)
    assert np.all(sinr[0, :, streams:] == 0)


# COUPLING TERMS AND FILTERED NOISE
@pytest.mark.parametrize("build, streams, rho, snr_db, spread_db", [
    (LARGE, 8, 0.0, 10, 0.0), (LARGE, 8, 0.7, 35, 0.0), (LARGE, 6, 0.0, 20, 0.0), (SMALL, 4, 0.7, 30, 0.0),
    (SMALL, 3, 0.0, 25, 0.0), (LARGE, 8, 0.0, 30, 8.0), (SMALL, 4, 0.0, 30, 8.0)])
def test_coupling_terms_and_noise_track_float(build, streams, rho, snr_db, spread_db):
    link, desc, pre, exact = channel_state(build, streams, rho, snr_db, spread_db)
    fields = packet.unpack_states(pre.words, build)
    size = build.num_streams
    step = np.exp2(-10.0 - fields["c_sh"])[:, None, None]
    stored = fields["coupling"][..., 0] + 1j * fields["coupling"][..., 1]
    coupling = stored[:, :streams, :streams] * step
    exact_coupling = exact["sigma2"] * exact["p_inv"] * (1.0 - np.eye(streams))

    # the rounding of the stored format and the inverse error bound of the inverter
    p = (pre.gram[..., 0] + 1j * pre.gram[..., 1])[:, :streams, :streams] / 2.0**30
    bound = 0.5 * np.sqrt(2.0) * step + 2.0**-16 * np.linalg.cond(p)[:, None, None]
    assert np.all(np.abs(coupling - exact_coupling) <= bound)
    unused = np.arange(size) >= streams
    assert np.all(stored[:, unused, :] == 0) and np.all(stored[:, :, unused] == 0)

    # the largest component keeps at least half of the mantissa range
    largest = np.maximum(np.abs(stored.real), np.abs(stored.imag)).max(axis=(-2, -1))
    inside = (fields["c_sh"] > 0) & (fields["c_sh"] < 15)
    assert np.all((largest[inside] >= 255) & (largest[inside] <= 511))
    assert np.all(largest[fields["c_sh"] == 0] >= 255)

    # N_k follows the inverse error of the rows it is taken from
    noise = inverter.noise_value(fields["noise"], fields["bias"])[:, :streams]
    exact_noise = (np.abs(exact["g"]) ** 2 * link.noise_quantized()).sum(axis=-1)
    bound = NOISE_BOUND[0] + NOISE_BOUND[1] * np.linalg.cond(p)[:, None]
    assert np.all(np.abs(noise / exact_noise - 1) <= bound)
    assert np.all(fields["noise"][:, streams:] == 0)


def test_noise_field_rounding():
    from gmd_model.inverter import noise_float

    assert noise_float(0, -80) == (0, 0)
    assert noise_float(1 << 78, -80) == (1 << 15, -2)
    assert noise_float((1 << 80) - 1, -80) == (1 << 15, -0)
    assert noise_float(3 << 60, -80) == (3 << 14, -19)
    assert noise_float(1 << 48, -80) == (1 << 15, -32)
    assert noise_float((1 << 48) - 1, -80) == (1 << 15, -32)  # rounds up
    assert noise_float((1 << 60) - 1, -80) == (1 << 15, -20)  # the mantissa rounds up to 2^16
    assert noise_float(5, -2) == (5 << 13, 0)

    # no clamp before the bias scale
    assert noise_float(1 << 47, -80) == (1 << 15, -33)
    assert noise_float(5, 30) == (5 << 13, 32)
    assert noise_float(1, -2048) == (1 << 15, -2048)
    assert noise_float(1, 2047) == (1 << 15, 2047)
    with pytest.raises(ValueError):
        noise_float(1, 2048)


def test_stored_noise_scale_and_clamps():
    from gmd_model.inverter import UFLOAT_MAX, stored_noise

    assert stored_noise(40000, -20, 3) == (40000, -12)
    assert stored_noise(40000, -20, -1) == (40000, -20)
    assert stored_noise(1 << 15, -40, 3) == (1 << 15, -32)
    assert stored_noise(1 << 15, -40, 2) == (0, 0)
    assert stored_noise(65535, 1, 15) == (65535, 31)
    assert stored_noise(1 << 15, 2, 15) == UFLOAT_MAX
    assert stored_noise(1 << 15, 200, -31) == UFLOAT_MAX
    assert stored_noise(1 << 15, -200, 31) == (0, 0)

    # zero stays zero whatever the bias
    assert stored_noise(0, 0, 31) == (0, 0)
    assert stored_noise(0, 0, -32) == (0, 0)


def test_row_norm_rounding():
    from gmd_model.inverter import noise_float, row_norm

    def row(*values):
        out = np.zeros((8, 2), dtype=np.int64)
        out.reshape(-1)[:len(values)] = values
        return out

    # p = 21: q = m' / 2^5 rounded half up, each antenna at its own variance
    variance = [7, 1000, 0, 0, 0, 0, 0, 0]
    assert row_norm(row(1 << 20, 48, -48, -49), 3, 21, 2, variance) == (7 * ((1 << 30) + 4) + 1000 * (1 + 4),
                                                                          6 + 42 + 4 - 108)
    # p = 10: exact left shift by 6
    largest = [(1 << 32) - 1] * 8
    assert row_norm(row(-513, 300), -2, 10, 0, largest) == (((513 << 6) ** 2 + (300 << 6) ** 2) * ((1 << 32) - 1),
                                                           -4 + 20 - 108)
    # m' = -1 alone gives p = 0 and q = -2^16
    assert row_norm(row(-1), 0, 0, 15, [16] * 8) == (1 << 36, 30 - 108)
    assert row_norm(row(), 5, 0, 3, largest) == (0, 0)

    # an antenna without variance adds nothing, and a row of such antennas gives zero
    assert row_norm(row(0, 0, 1 << 10, 5), 0, 11, 0, [16, 0, 9, 9, 9, 9, 9, 9]) == (0, 22 - 108)
    assert noise_float(0, 22 - 108) == (0, 0)

    # every component at -2^16 and every variance at its largest stays below 2^68
    n, weight = row_norm(np.full((8, 2), -1), 0, 0, 0, largest)
    assert n == 8 * (1 << 33) * ((1 << 32) - 1) and n.bit_length() == 68 and weight == -108


def test_float_with_zero_priors_is_plain_mmse():
    link = channels.make_link("float zero priors", 8, 8, [1, 2, 3, 4, 5, 1, 3, 5], 20, 5, 20.0, rho=0.7)
    plain, plain_sinr = theory.unbiased_estimates(link.h, link.y, link.noise_var)
    bits = priors.transmitted_bits(link)
    est, sinr = theory.mmse_with_priors(link.h, link.y, link.noise_var, np.zeros_like(bits), link.qam, 16)
    assert np.allclose(est, plain, rtol=1e-10, atol=1e-12)
    assert np.allclose(sinr, plain_sinr[None], rtol=1e-10)


def test_float_with_certain_priors_removes_the_interference():
    link = channels.make_link("float certain priors", 8, 8, 4, 20, 5, 20.0)
    bits = priors.transmitted_bits(link)
    certain = np.where(bits == 0, 127, -127)
    est, sinr = theory.mmse_with_priors(link.h, link.y, link.noise_var, certain, link.qam, 1)
    exact = theory.mmse(link.h, link.noise_var)
    noise_only = np.einsum("csr,ncr->ncs", exact["g"], link.y - np.einsum("crs,ncs->ncr", link.h, link.x))
    assert np.allclose(est, link.x + noise_only / exact["mu"], atol=1e-9)
    noise = (np.abs(exact["g"]) ** 2 * link.noise_var).sum(axis=-1)
    assert np.allclose(sinr, (exact["mu"] ** 2 / noise)[None], rtol=1e-9)
