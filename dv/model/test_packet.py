import numpy as np
import pytest

from gmd_model import channels, descriptor, record, state, theory
from gmd_model.descriptor import LARGE, PROOF, SMALL, Descriptor, descriptor_error
from gmd_model.formats import ILL_SHIFT_RESET, OUTCOME_ABORTED, OUTCOME_OK
from gmd_model.linear_det import linear_det_vector
from gmd_model.packet import estimates, preprocess, run_packet


def make(name, build, streams, rx, qam, num_sc, num_sym, snr_db=25.0, **options):
    link = channels.make_link(name, rx, streams, qam, num_sc, num_sym, snr_db, **options)
    desc = Descriptor(pkt_id=0x42, num_streams=streams, num_rx=rx, qam=list(link.qam), num_sc=num_sc,
                      num_sym=num_sym, llr_scale=24)
    return link, desc


@pytest.mark.parametrize("build, streams, rx", [(LARGE, 8, 8), (LARGE, 3, 5), (SMALL, 4, 4),
                                                (SMALL, 2, 3), (PROOF, 2, 2)])
def test_records_follow_the_vector_stream(build, streams, rx):
    link, desc = make(f"records {build} {streams} {rx}", build, streams, rx, 5, 6, 3)
    pre, records, done = run_packet(desc, link.noise_port, link.h_port, link.y_port, build)
    assert len(pre.words) == 6 and len(records) == 18
    length = desc.rec_llrs()
    assert length == 10 * streams
    for index, beats in enumerate(records):
        llrs, user = record.unpack_record(beats)
        assert len(llrs) == length and len(beats) == record.record_beats(length)
        assert (user["sym"], user["sc"]) == divmod(index, 6)
        assert user["first"] == (index == 0) and user["last"] == (index == 17)
        assert user["erasure"] == 0 and user["pkt_id"] == 0x42
        assert user["ill"] == pre.ill[user["sc"]]
    assert done == descriptor.Completion(0x42, OUTCOME_OK, 18, 0, int(pre.ill.sum()))


def test_unused_streams_are_padded():
    link, desc = make("padding", LARGE, 5, 8, [1, 2, 3, 4, 5], 8, 1, snr_db=35.0)
    pre = preprocess(desc, link.noise_port, link.h_port, LARGE)
    p = pre.gram
    assert np.all(p[:, 5:, 5:, 0] == np.eye(3, dtype=np.int64) * (1 << 30))
    assert np.all(p[:, :5, 5:] == 0) and np.all(p[:, 5:, :5] == 0)
    for words in pre.words:
        entry = state.unpack_words(words, 8, 8)
        assert all(s.g == [(0, 0)] * 8 and s.g_exp == 0 and s.bias == 0 and s.noise == 0
                   for s in entry.streams[5:])
        assert all(s.bias != 0 for s in entry.streams[:5])
        assert sorted(entry.order[:5]) == [0, 1, 2, 3, 4] and entry.order[5:] == [5, 6, 7]
    assert bits_above_fields_are_zero(pre.words, 8)


def bits_above_fields_are_zero(words, num_rx):
    word0_end = state.coupling_base(num_rx, num_rx) + 4 + 20 * len(state.pair_lists(num_rx)[0])
    return all(pair[1] >> (state.ill_bit(num_rx, num_rx) + 1) == 0 and pair[0] >> word0_end == 0
               for pair in words)


@pytest.mark.parametrize("streams", [5, 6, 7])
def test_partial_stream_counts_not_flagged(streams):
    link, desc = make(f"partial {streams}", LARGE, streams, 8, 4, 64, 1, snr_db=35.0)
    pre = preprocess(desc, link.noise_port, link.h_port, LARGE)
    assert pre.ill.sum() == 0


def test_rank_deficient_channel_is_flagged():
    link, desc = make("rank deficient", LARGE, 4, 8, 2, 8, 1, snr_db=60.0)
    h = link.h_port.copy()
    h[:, :, 1] = h[:, :, 0]
    pre = preprocess(desc, link.noise_port, h, LARGE)
    assert np.all(pre.ill == 1)
    assert all(state.unpack_words(words, 8, 8).ill == 1 for words in pre.words)


def test_abort_det_erases_the_remaining_vectors():
    link, desc = make("abort det", LARGE, 8, 8, [1, 5, 1, 5, 1, 5, 1, 5], 4, 3)
    _, full, _ = run_packet(desc, link.noise_port, link.h_port, link.y_port, LARGE)
    _, records, done = run_packet(desc, link.noise_port, link.h_port, link.y_port, LARGE, erase_from=5)
    assert records[:5] == full[:5]
    for beats, original in zip(records[5:], full[5:]):
        llrs, user = record.unpack_record(beats)
        assert llrs == [0] * 48 and user["erasure"] == 1 and user["ill"] == 0
        assert [b.tkeep for b in beats] == [b.tkeep for b in original]
    assert done.outcome == OUTCOME_ABORTED and done.records == 12 and done.erasures == 7
    _, drained, done = run_packet(desc, link.noise_port, link.h_port, link.y_port, LARGE, erase_from=0)
    assert done.erasures == 12 and done.ill_count is None
    assert record.unpack_tuser(drained[-1][0].tuser)["last"] == 1


def test_descriptor_rules():
    good = Descriptor(pkt_id=7, num_streams=4, num_rx=4, qam=[1, 2, 3, 4], num_sc=256, num_sym=1)
    assert not descriptor_error(good, SMALL)
    assert Descriptor.from_words(*good.words()) == good
    bad = {
        "no streams": dict(num_streams=0),
        "too many streams": dict(num_streams=5, num_rx=5),
        "fewer antennas than streams": dict(num_rx=3),
        "unknown constellation": dict(qam=[1, 2, 6, 4]),
        "no constellation": dict(qam=[1, 0, 3, 4]),
        "no subcarriers": dict(num_sc=0),
        "too many subcarriers": dict(num_sc=257),
        "no symbols": dict(num_sym=0),
        "DRSD above 64-QAM": dict(mode=1),
    }
    for reason, change in bad.items():
        fields = dict(vars(good), **change)
        assert descriptor_error(Descriptor(**fields), SMALL), reason
    assert descriptor_error(good, SMALL, outstanding_ids={7})
    assert not descriptor_error(Descriptor(**dict(vars(good), qam=[1, 2, 3, 4, 7, 7, 7, 7])), SMALL)
    drsd = Descriptor(**dict(vars(good), mode=1, counter_hyp=1, qam=[1, 2, 3, 3]))
    assert not descriptor_error(drsd, SMALL)
    assert not descriptor_error(Descriptor(**dict(vars(drsd), num_streams=1)), SMALL)
    assert descriptor_error(Descriptor(**dict(vars(drsd), num_streams=5, num_rx=5,
                                              qam=[1, 1, 1, 1, 1])), LARGE)
    assert descriptor_error(Descriptor(**dict(vars(drsd), qam=[1, 2, 3, 5])), SMALL)


def test_channel_and_vector_beats():
    link, desc = make("beats", LARGE, 3, 5, 2, 4, 2)
    beats = descriptor.channel_beats(link.noise_port, link.h_port, 5)
    assert len(beats) == 1 + 4 * 5 and [last for _, last in beats].count(1) == 1 and beats[-1][1] == 1
    assert descriptor.unpack_noise_beat(beats[0][0], 5) == link.noise_port.tolist()
    row = descriptor.unpack_iq_beat(beats[1 + 5 * 2 + 3][0], 3)
    assert row == [tuple(v) for v in link.h_port[2, 3].tolist()]
    vectors = descriptor.vector_beats(link.y_port)
    assert len(vectors) == 8 and vectors[-1][1] == 1
    assert descriptor.unpack_iq_beat(vectors[4 + 1][0], 5) == [tuple(v) for v in link.y_port[1, 1].tolist()]


def test_rank_deficient_with_noise_at_the_floor():
    link, desc = make("rank deficient floor", LARGE, 8, 8, 3, 8, 2)
    h = link.h_port.copy()
    h[:, :, 4:] = h[:, :, :4]
    noise = np.zeros(8, dtype=np.int64)
    pre, records, done = run_packet(desc, noise, h, link.y_port, LARGE)
    assert np.all(pre.ill == 1) and done.ill_count == 8
    assert pre.ingest["sigma_min2"] == 16
    assert np.all(pre.ingest["lambda"] >= 0x400)
    assert len(records) == 16


def test_one_antenna_far_above_the_others():
    h = channels.channel_matrices(channels.generator("one antenna"), 64, 8, 4)
    h[:, 0] *= 8.0
    h[:, 1:] /= 64.0
    link = channels.make_link("one antenna", 8, 4, 2, 64, 50, 30.0, h=h)
    desc = Descriptor(pkt_id=1, num_streams=4, num_rx=8, qam=list(link.qam), num_sc=64, num_sym=50)
    pre = preprocess(desc, link.noise_port, link.h_port, LARGE)
    est, _, _ = estimates(pre.words, link.y_port, LARGE)
    exact, _ = theory.unbiased_estimates(link.h_quantized(), link.y_quantized(), link.noise_quantized())
    fixed = (est[..., :4, 0] + 1j * est[..., :4, 1]) / 2.0**14
    loss = 10 * np.log10(theory.error_sinr(exact, link.x) / theory.error_sinr(fixed, link.x))
    assert np.all(np.abs(loss) <= 0.3)


def test_duplicated_columns_report_no_false_confidence():
    """Two 16-QAM streams with identical unit-energy columns, sigma^2 = 1e-6 and a 1e-4 floor: the
    streams interfere at equal power, so the SINR without priors must stay near 0 dB rather than 20 dB."""
    from gmd_model.formats import ufloat_unpack, ufloat_value

    amplitude = round(2 ** 15 / np.sqrt(2))  # unit column energy over two antennas
    h = np.zeros((1, 2, 2, 2), dtype=np.int64)
    h[..., 0] = amplitude
    noise = np.full(2, round(1e-6 * 2 ** 32), dtype=np.int64)
    floor = round(1e-4 * 2 ** 30)
    desc = Descriptor(pkt_id=0x13, num_streams=2, num_rx=2, qam=[2, 2], num_sc=1, num_sym=1,
                      llr_scale=16)
    pre = preprocess(desc, noise, h, PROOF, floor=floor)
    assert pre.ingest["e"][0] == 0
    assert int(pre.ingest["lambda"][0]) == floor

    _, sinr_words, _ = linear_det_vector(pre.words[0], np.zeros((PROOF.num_rx, 2), dtype=np.int64),
                                         PROOF.num_rx, PROOF.num_streams)
    for word in sinr_words[:2]:
        sinr = float(ufloat_value(*ufloat_unpack(word)))
        assert 0.5 < sinr < 2.0, f"SINR {10 * np.log10(sinr):.1f} dB for an unresolvable stream"

    # P_kk [P^-1]_kk is (1 + lambda)^2 / ((1 + lambda)^2 - 1), about 5,000 with lambda at the floor
    p = (pre.gram[0, :2, :2, 0] + 1j * pre.gram[0, :2, :2, 1]) / 2.0**30
    enhancement = np.real(np.diag(p) * np.diag(np.linalg.inv(p))).max()
    assert 2.0**12 < enhancement < 2.0**13
    assert pre.ill[0] == int(enhancement >= 2.0**ILL_SHIFT_RESET)
    assert preprocess(desc, noise, h, PROOF, floor=floor, ill_shift=12).ill[0] == 1
    assert preprocess(desc, noise, h, PROOF, floor=floor, ill_shift=13).ill[0] == 0
