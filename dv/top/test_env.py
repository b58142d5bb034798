import importlib

import numpy as np
import pytest
from cocotbext.axi import AxiStreamFrame

from top import regs
from top.packets import gmd_model
from top.scoreboard import LANES, Record, Scoreboard, beats_of, decode_frame

# REGISTER HEADER

SAMPLE = """
/* ADDRESSES */
#define GMD_CTRL                    0x000u
#define GMD_STATUS                  0x004u
#define GMD_IRQ_ENABLE              0x008u
#define GMD_LANES                   0x00Cu

/* RESET VALUES */
#define GMD_CTRL_RESET              0x00000102u

/* CTRL */
#define GMD_CTRL_MODE_SHIFT         8u
#define GMD_CTRL_MODE_MASK          0x00000300u
#define GMD_CTRL_GO_SHIFT           1u
#define GMD_CTRL_GO_MASK            0x00000002u

/* STATUS and IRQ_ENABLE */
#define GMD_STATUS_DONE             0x00000001u
#define GMD_STATUS_FAULT            (1u << 5)

/* LANES, lane s in bits 4s + 3 : 4s */
#define GMD_LANES_CODE_SHIFT(s)     (4u * (s))
#define GMD_LANES_CODE_MASK(s)      (0xFu << (4u * (s)))

#define GMD_DEPTH                   8u
"""


def test_sample_header():
    regmap = regs.RegisterMap(SAMPLE)
    assert set(regmap.registers) == {"CTRL", "STATUS", "IRQ_ENABLE", "LANES"}
    assert regmap.reg("ctrl").address == 0 and regmap.reg("LANES").address == 0xC
    assert regmap.reg("CTRL").reset == 0x102
    assert regmap.field("CTRL", "MODE").shift == 8 and regmap.field("CTRL", "MODE").width == 2
    assert regmap.field("STATUS", "FAULT").shift == 5
    assert regmap.field("IRQ_ENABLE", "DONE").shift == 0
    assert regmap.field("LANES", "CODE3").shift == 12
    assert regmap.field("LANES", "CODE7").width == 4
    assert regmap.const("DEPTH") == 8
    assert regmap.pack("CTRL", MODE=3, GO=1) == 0x302
    assert regmap.unpack("CTRL", 0x202) == {"MODE": 2, "GO": 1}
    with pytest.raises(ValueError):
        regmap.pack("CTRL", MODE=4)
    with pytest.raises(KeyError):
        regmap.field("CTRL", "STOP")


def test_inconsistent_header_is_refused():
    with pytest.raises(ValueError):
        regs.RegisterMap(SAMPLE.replace("GMD_CTRL_MODE_SHIFT         8u",
                                        "GMD_CTRL_MODE_SHIFT         9u"))
    with pytest.raises(ValueError):
        regs.RegisterMap("#define GMD_DEPTH 8u\n")


def test_project_header():
    regmap = regs.load()
    expected = {"ID": 0x000, "CHAINS": 0x00C, "DESC0": 0x010, "PUSH": 0x01C, "STATUS": 0x020,
                "ABORT": 0x038, "RELEASE": 0x03C, "CMPL0": 0x040, "CMPL_POP": 0x04C}
    for name, address in expected.items():
        assert regmap.reg(name).address == address
    assert regmap.reg("ID").reset == 0x474D0102
    assert regmap.field("DESC0", "PAIR").shift == 13
    assert regmap.field("DESC1", "QAM7").shift == 21
    assert regmap.field("CMPL0", "VALID").shift == 31
    assert regmap.field("STATUS", "CMPL_AVAIL").shift == 7
    assert regmap.field("IRQ_ENABLE", "ILL").shift == 6
    assert regmap.const("STAGE_DET") == 1

    # Chains, releases and the prior stream
    shifts = {("DESC0", "KEEP"): 10, ("DESC0", "PRIOR"): 11, ("DESC0", "REPASS"): 12,
              ("DESC1", "SOURCE_ID"): 24, ("LEVELS", "RETAINED"): 24, ("FRAME_ID", "PRIOR_ID"): 16,
              ("CMPL0", "RETAINED"): 10, ("CMPL0", "REPASS"): 11, ("CMPL0", "PRIOR_FRAME"): 12,
              ("RELEASE", "CHAIN_ID"): 0, ("STATUS", "PRIOR_FRAME"): 8, ("STATUS", "CHAIN_ERR"): 9,
              ("STATUS", "RELEASED"): 10, ("STATUS", "RELEASE_MISS"): 11,
              ("IRQ_ENABLE", "CHAIN_CLOSED"): 12}
    for (register, name), shift in shifts.items():
        assert regmap.field(register, name).shift == shift, f"{register}.{name}"
    assert regmap.field("DESC1", "SOURCE_ID").width == 8
    assert regmap.const("OUTCOME_DRAINED") == 2 and regmap.const("CHAIN_SLOTS") == 2
    chains = regmap.reg("CHAINS").fields
    assert sorted(chains) == sorted(f"{name}{slot}" for slot in (0, 1) for name in
                                    ("NAME", "OPEN", "RELEASED", "END", "BANK", "STARTED"))
    assert chains["NAME1"].shift == 16 and chains["STARTED1"].shift == 28
    for register in regmap.registers.values():
        taken = 0
        for item in register.fields.values():
            assert not item.mask & taken, f"{register.name}.{item.name} overlaps"
            taken |= item.mask


def test_model_ill_shift_reset_matches_the_register_map():
    regmap = regs.load()
    reset = regmap.field("CONFIG", "ILL_SHIFT").get(regmap.reg("CONFIG").reset)
    assert gmd_model.formats.ILL_SHIFT_RESET == reset


# SCOREBOARD

def frame_of(record, corrupt=None):
    """Uncompacted sink frame of a record's port beats, built with the model's packer."""
    beats = gmd_model.record.pack_record(record.llrs, record.pkt_id, record.sym, record.sc,
                                     ill=record.ill, erasure=record.erasure,
                                     first=record.first, last=record.last)
    data, keep, user = b"", [], []
    for beat in beats:
        data += beat.tdata.to_bytes(LANES, "little")
        keep += [(beat.tkeep >> lane) & 1 for lane in range(LANES)]
        user += [beat.tuser] * LANES
    frame = AxiStreamFrame(bytearray(data), tkeep=keep, tuser=user)
    if corrupt:
        corrupt(frame)
    return frame


def sample_records():
    return [
        Record(3, 0, 0, tuple(range(-40, 40)), first=True),
        Record(3, 0, 1, tuple([127, -127] * 20), ill=True),
        Record(3, 1, 0, (5, -5, 0, 1), last=True),
    ]


def test_port_beats_match_model_packer():
    for record in sample_records():
        ours = beats_of(record)
        model = gmd_model.record.pack_record(record.llrs, record.pkt_id, record.sym, record.sc,
                                         ill=record.ill, first=record.first, last=record.last)
        assert [(b.tdata, b.tkeep, bool(b.tlast)) for b in model] == ours
        assert all(b.tuser == record.user() for b in model)


def test_decode_round_trip():
    for record in sample_records():
        decoded, errors = decode_frame(frame_of(record))
        assert not errors
        assert decoded == record


def test_scoreboard_accepts_exact_records():
    board = Scoreboard()
    board.expect(sample_records())
    for record in sample_records():
        board.check_frame(frame_of(record))
    board.assert_clean()
    assert board.tally[3].records == 3


def test_scoreboard_catches_every_fault():
    def flip_lane(frame):
        frame.tdata[41] ^= 0x01

    def dirty_unused_lane(frame):
        frame.tdata[39] = 0x55

    def gap_in_keep(frame):
        frame.tkeep[1] = 0

    faults = [
        (1, lambda r: Record(r.pkt_id, r.sym, r.sc, r.llrs[:-1] + (r.llrs[-1] + 1,),
                             ill=r.ill, first=r.first, last=r.last), None),
        (0, lambda r: Record(r.pkt_id, r.sym, r.sc + 1, r.llrs, first=r.first), None),
        (1, lambda r: Record(r.pkt_id, r.sym, r.sc, r.llrs, ill=False), None),
        (2, lambda r: Record(r.pkt_id, r.sym, r.sc, r.llrs, first=True, last=True), None),
        (2, lambda r: Record(r.pkt_id, r.sym, r.sc, r.llrs[:3], last=True), None),
        (0, lambda r: r, flip_lane),
        (2, lambda r: r, dirty_unused_lane),
        (2, lambda r: r, gap_in_keep),
    ]
    for index, change, corrupt in faults:
        board = Scoreboard()
        board.expect(sample_records())
        for position, record in enumerate(sample_records()):
            sent = change(record) if position == index else record
            board.check_frame(frame_of(sent, corrupt if position == index else None))
        assert board.errors, f"fault on record {index} not caught"
        with pytest.raises(AssertionError):
            board.assert_clean()


def test_scoreboard_counts_missing_and_extra_records():
    board = Scoreboard()
    board.expect(sample_records())
    board.check_frame(frame_of(sample_records()[0]))
    with pytest.raises(AssertionError):
        board.assert_clean()
    board = Scoreboard()
    board.expect(sample_records()[:1])
    board.check_frame(frame_of(sample_records()[0]))
    board.check_frame(frame_of(sample_records()[1]))
    assert board.errors


def test_scoreboard_abortable_tail():
    records = [Record(7, 0, sc, (1, 2, 3, 4), first=sc == 0, last=sc == 3, erasable=True)
               for sc in range(4)]
    board = Scoreboard()
    board.expect(records)
    for record in records[:2] + [r.erased() for r in records[2:]]:
        board.check_frame(frame_of(record))
    board.assert_clean()
    assert board.tally[7].erasures == 2

    # Once a packet turns to erasures it must not turn back
    board = Scoreboard()
    board.expect(records)
    for record in [records[0], records[1].erased(), records[2], records[3].erased()]:
        board.check_frame(frame_of(record))
    assert board.errors

    # A record that is not erasable must arrive as detected
    board = Scoreboard()
    board.expect([Record(8, 0, 0, (1, 2), first=True, last=True)])
    board.check_frame(frame_of(Record(8, 0, 0, (0, 0), erasure=True, first=True, last=True)))
    assert board.errors


def test_header_packs_descriptors_like_the_model():
    regmap = regs.load()
    desc = gmd_model.descriptor.Descriptor(pkt_id=0xA5, num_streams=7, num_rx=8,
                                           qam=[1, 2, 3, 4, 5, 1, 2], num_sc=1024, num_sym=4095,
                                           llr_scale=0x9C, mode=1, counter_hyp=1)
    words = regs.descriptor_words(regmap, desc)
    assert words == desc.words()

    # Pass flags and the chain name
    desc.keep, desc.prior, desc.repass, desc.source_id = 1, 0, 1, 0x3C
    flagged = regs.descriptor_words(regmap, desc)
    assert flagged[0] == words[0] | 1 << 10 | 1 << 12
    assert flagged[1] == words[1] | 0x3C << 24 and flagged[2] == words[2]
    assert flagged == desc.words()

    # PAIR in bit 13
    desc.pair = 1
    paired = regs.descriptor_words(regmap, desc)
    assert paired[0] == flagged[0] | 1 << 13 and paired[1:] == flagged[1:]
    assert paired == desc.words()


# PACKET BUILDER

def test_packet_beats_follow_the_stream_formats():
    from top import packets

    packet = packets.make_packet("builder", 9, packets.SMALL, num_rx=3, num_streams=2, qam=[1, 5],
                                 num_sc=3, num_sym=2, model=False)
    chan = packet.chan_beats()
    assert len(chan) == 1 + 3 * 3
    fmt = gmd_model.formats
    for antenna in range(3):
        assert (chan[0] >> (32 * antenna)) & 0xFFFFFFFF == packet.link.noise_port[antenna]
    assert chan[0] >> 96 == 0
    row = chan[1 + 2 * 3 + 1]  # subcarrier 2, antenna 1
    for stream in range(2):
        lane = (row >> (32 * stream)) & 0xFFFFFFFF
        assert fmt.unpack_complex(lane, 16) == tuple(packet.link.h_port[2, 1, stream])
    vec = packet.vec_beats()
    assert len(vec) == 6
    lane = (vec[4] >> 64) & 0xFFFFFFFF  # symbol 1, subcarrier 1, antenna 2
    assert fmt.unpack_complex(lane, 16) == tuple(packet.link.y_port[1, 1, 2])

    # Ignored lanes carry noise only when asked to
    packet.junk_seed = 5
    assert [b & ((1 << 96) - 1) for b in packet.chan_beats()[:1]] == chan[:1]
    assert packet.chan_beats()[0] >> 96 != 0
    assert all(b & ((1 << 64) - 1) == c for b, c in zip(packet.chan_beats()[1:], chan[1:]))
    assert all(b & ((1 << 96) - 1) == c for b, c in zip(packet.vec_beats(), vec))


def test_framing_faults():
    from top.packets import Packet

    beats = list(range(5))
    assert Packet.framed(beats, None)[1] == [False] * 4 + [True]
    assert Packet.framed(beats, "missing")[1] == [False] * 5
    assert Packet.framed(beats, "early")[1] == [False] * 3 + [True, False]
    assert Packet.framed(beats, "first")[1] == [True] + [False] * 3 + [True]


def test_model_records_and_erasures():
    from top import packets

    packet = packets.make_packet("records", 4, packets.SMALL, qam=[5, 1, 3, 2], num_sc=5,
                                 num_sym=2)
    assert len(packet.records) == 10
    assert [r.key() for r in packet.records[:6]] == [(4, 0, sc) for sc in range(5)] + [(4, 1, 0)]
    assert packet.records[0].first and packet.records[-1].last
    assert all(len(r.llrs) == 2 * (5 + 1 + 3 + 2) for r in packet.records)
    assert all(bool(r.ill) == bool(packet.ill[r.sc]) for r in packet.records)
    erased = packets.erasure_records(packet)
    assert [r.key() for r in erased] == [r.key() for r in packet.records]
    assert all(r.erasure and set(r.llrs) == {0} and len(r.llrs) == 22 for r in erased)
    assert packet.completion.records == 10


# DRSD REFERENCES

def test_sign_agreement_counts_zero_as_its_own_sign():
    from top import packets

    rtl = [1, 0, -1, 0, 127, -3]
    reference = [0.6, 0.4, -0.5, -0.51, 300.0, -2.0]
    assert packets.quantized_llrs(reference, 16).tolist() == [1, 0, 0, -1, 127, -2]
    assert packets.sign_agreement(rtl, reference, 16) == (4, 6)
    assert packets.quantized_llrs([0.3], 32).tolist() == [1]


def test_twin_shares_the_link_and_counts_bit_errors():
    from top import packets

    drsd = packets.make_packet("twin", 5, packets.SMALL, num_streams=2, qam=[2, 1], num_sc=6,
                               num_sym=2, snr_db=40.0, mode=packets.MODE_DRSD, counter_hyp=1)
    linear = packets.twin(drsd, 6, packets.MODE_MMSE)
    assert linear.link is drsd.link and linear.descriptor().mode == packets.MODE_MMSE
    assert drsd.descriptor().mode == packets.MODE_DRSD and drsd.descriptor().counter_hyp == 1
    assert all(len(r.llrs) == 6 for r in drsd.records + linear.records)
    llrs = np.array([r.llrs for r in drsd.records]).reshape(2, 6, 6)
    errors, bits = packets.bit_errors(drsd, llrs)
    assert bits == 2 * 6 * 6 and errors == 0
    llrs[1, 3, 5] = -llrs[1, 3, 5] if llrs[1, 3, 5] else -1
    assert packets.bit_errors(drsd, llrs)[0] == 1


def test_float_drsd_reference_tracks_the_bit_true_model():
    from top import packets

    packet = packets.make_packet("float-reference", 7, packets.LARGE, num_streams=3,
                                 qam=[2, 1, 2], num_sc=20, num_sym=4, snr_db=22.0, rho=0.7,
                                 mode=packets.MODE_DRSD, counter_hyp=1)
    llrs = np.array([r.llrs for r in packet.records])
    agree, total = packets.sign_agreement(llrs, packets.drsd_float_llrs(packet),
                                          packet.llr_scale)
    assert total == 4 * 20 * 10 and agree >= 0.995 * total


def test_noise_free_link():
    from top import packets

    h = np.zeros((3, 2, 2), dtype=np.complex128)
    h[:, 0, 0] = 0.25
    h[:, 1, 1] = -0.125j
    bits = [np.zeros((2, 3, 4), dtype=np.int8), np.ones((2, 3, 4), dtype=np.int8)]
    link = packets.link_from_symbols(h, bits, [2, 2])
    assert np.all(link.noise_port == 0) and link.y_port.shape == (2, 3, 2, 2)
    expected = h[None, :, 0, 0] * link.x[..., 0]
    assert np.allclose(link.y_quantized()[..., 0], expected, atol=2.0**-15)
    assert np.allclose(link.y, np.einsum("crs,ncs->ncr", h, link.x))


# PRIOR STREAM
def test_prior_records_follow_the_llr_layout():
    from top import packets

    drsd = packets.make_packet("prior-layout", 10, packets.SMALL, num_streams=3, qam=[3, 1, 2],
                               num_sc=4, num_sym=2, mode=packets.MODE_DRSD, model=False)
    priors = np.arange(2 * 4 * 12).reshape(2, 4, 12) % 255 - 127
    priors[1, 3, 0] = -128
    packets.with_priors(drsd, priors, model=False)
    beats, tlasts = drsd.prior_stream()
    assert len(beats) == 8 and tlasts == [False] * 7 + [True]
    for index, beat in enumerate(beats):
        sym, sc = divmod(index, 4)
        lanes = gmd_model.formats.unpack_lanes(beat, 8, 12)
        assert lanes == [int(v) for v in priors[sym, sc]]
        assert beat >> 96 == 0
    drsd.junk_seed = 3
    assert all(b & ((1 << 96) - 1) == c for b, c in zip(drsd.prior_beats(), beats))
    assert any(b >> 96 for b in drsd.prior_beats())

    # -128 is read as -127
    assert drsd.effective_priors()[1, 3, 0] == -127

    # The model's own packer agrees beat for beat
    model_beats = gmd_model.priors.prior_stream(priors.reshape(8, 12))
    assert [beat for beat, _, _ in model_beats] == beats
    assert [bool(last) for _, _, last in model_beats] == tlasts


def test_prior_faults_and_realignment():
    from top import packets

    packet = packets.make_packet("prior-faults", 11, packets.SMALL, num_streams=2, qam=[1, 1],
                                 num_sc=3, num_sym=2, mode=packets.MODE_DRSD, model=False)
    priors = np.arange(1, 25).reshape(2, 3, 4)
    packets.with_priors(packet, priors, prior_fault="drop", model=False)
    beats, tlasts = packet.prior_stream()
    assert len(beats) == 5 and tlasts[-1] and not any(tlasts[:-1])
    seen = packet.effective_priors().reshape(6, 4)
    flat = priors.reshape(6, 4)
    assert (seen[:3] == flat[:3]).all() and (seen[3:5] == flat[4:]).all() and not seen[5].any()
    assert packet.prior_framing_error

    packet.prior_fault = "add"
    beats, tlasts = packet.prior_stream()
    assert len(beats) == 7 and tlasts == [False] * 6 + [True]
    assert (packet.effective_priors() == priors).all()

    packet.prior_fault = None
    assert not packet.prior_framing_error
    assert packet.prior_stream()[1] == [False] * 5 + [True]


def test_repass_runs_on_the_first_pass_channel():
    from top import packets

    first = packets.make_packet("repass-model", 12, packets.SMALL, qam=[2, 3, 1, 4], num_sc=5,
                                num_sym=3, keep=True)
    again = packets.make_repass(first, 13)
    assert again.repass and again.source_id == 12 and again.descriptor().repass == 1
    assert [r.llrs for r in again.records] == [r.llrs for r in first.records]
    assert [r.ill for r in again.records] == [r.ill for r in first.records]
    assert all(r.pkt_id == 13 for r in again.records) and again.completion.ill_count == 0
    shorter = packets.make_repass(first, 14, num_sym=1, vector_seed=4, keep=True)
    assert len(shorter.records) == 5 and shorter.source_id == 12
    assert [r.llrs for r in shorter.records] != [r.llrs for r in first.records[:5]]

    # A repass stages junk in the shape fields when asked, which the block must ignore
    shorter.staged_shape = {"num_streams": 0, "num_sc": 0}
    assert shorter.staged().num_streams == 0 and shorter.descriptor().num_streams == 4

    # Zero priors predict exactly the records without them
    drsd = packets.make_packet("repass-drsd", 20, packets.SMALL, num_streams=3, qam=[3, 2, 1],
                               num_sc=4, num_sym=2, mode=packets.MODE_DRSD, keep=True)
    zero = packets.make_repass(drsd, 21, prior=True)
    assert [r.llrs for r in zero.records] == [r.llrs for r in drsd.records]

    # Priors that agree with the sent bits move the LLRs their way
    bits = gmd_model.priors.transmitted_bits(drsd.link)
    agree = packets.make_repass(drsd, 22, prior=True,
                                priors=gmd_model.priors.agreeing_priors(bits, 5))
    assert [r.llrs for r in agree.records] != [r.llrs for r in drsd.records]
    dropped = packets.make_repass(drsd, 23, prior=True, prior_fault="drop",
                                  priors=gmd_model.priors.agreeing_priors(bits, 5))
    assert [r.llrs for r in dropped.records[:4]] == [r.llrs for r in agree.records[:4]]
    assert [r.llrs for r in dropped.records[-1:]] == [r.llrs for r in zero.records[-1:]]


# CHAIN MODEL
def chain_model():
    from top.packets import SMALL
    from top.scoreboard import ChainModel

    return ChainModel(SMALL)


def desc(pkt_id, keep=0, prior=0, repass=0, source_id=0, num_sc=4, num_sym=1, mode=0, qam=2,
         num_streams=2, llr_scale=16):
    made = gmd_model.descriptor.Descriptor(pkt_id=pkt_id, num_streams=num_streams, num_rx=4,
                                           qam=[qam] * num_streams, num_sc=num_sc,
                                           num_sym=num_sym, llr_scale=llr_scale, mode=mode)
    made.keep, made.prior, made.repass, made.source_id = keep, prior, repass, source_id
    return made


def records_of(model, pkt_id, vectors):
    for index in range(vectors):
        model.record(Record(pkt_id, 0, index, (), first=index == 0, last=index == vectors - 1))


def outcomes(model):
    return [(e["PKT_ID"], e["OUTCOME"], e["RETAINED"], e["REPASS"], e["ERASURES"])
            for e in model.completions]


def test_chain_model_release_with_a_repass_queued():
    model = chain_model()
    assert model.push(desc(1, keep=1)) == []
    model.channel_taken(1 + 4 * 4)
    records_of(model, 1, 4)
    assert model.levels()["RETAINED"] == 1 and model.levels()["BANK0"] == 2
    assert model.push(desc(2, repass=1, source_id=1)) == []
    assert model.push(desc(3, keep=1)) == []
    assert model.push(desc(4, num_sc=2)) == []  # bank 1 is taken by 3, so 4 waits
    assert model.chains_word()["END0"] == 1 and model.chains_word()["BANK1"] == 1
    assert model.release(1) == "RELEASED"
    assert "CHAIN_CLOSED" in model.status and model.chains_word()["OPEN0"] == 0
    assert model.chains_word()["NAME0"] == 1 and model.chains_word()["END0"] == 0
    assert model.levels()["BANK0"] == 1  # freed by the release and taken by 4
    records_of(model, 2, 4)
    assert outcomes(model)[-1] == (2, 2, 0, 1, 4)
    assert model.release(1) == "RELEASE_MISS"


def test_chain_model_abort_pre_of_the_first_pass():
    model = chain_model()
    model.push(desc(1, keep=1, num_sc=8))
    model.push(desc(2, repass=1, source_id=1))
    assert model.abort(1, "PRE", chan_taken=5, vectors_taken=0) == "ABORTED"
    assert model.chains_word()["OPEN0"] == 0 and "CHAIN_CLOSED" in model.status
    assert model.levels()["SQUASH"] == 1 and model.levels()["BANK0"] == 1
    model.channel_taken(1 + 8 * 4)
    assert model.levels()["BANK0"] == 0 and model.levels()["SQUASH"] == 0
    records_of(model, 1, 8)
    records_of(model, 2, 8)
    assert outcomes(model) == [(1, 1, 0, 0, 8), (2, 2, 0, 1, 8)]


def test_chain_model_abort_det_of_a_queued_repass():
    model = chain_model()
    model.push(desc(1, keep=1))
    model.channel_taken(17)
    records_of(model, 1, 4)
    model.push(desc(2, repass=1, source_id=1, keep=1))
    model.push(desc(3, repass=1, source_id=1, keep=1))
    assert model.abort(2, "DET", chan_taken=17, vectors_taken=4) == "ABORTED"
    records_of(model, 2, 4)
    records_of(model, 3, 4)
    assert outcomes(model)[1:] == [(2, 1, 0, 1, 4), (3, 0, 1, 1, 0)]
    assert model.chains_word()["OPEN0"] == 1 and model.levels()["RETAINED"] == 1

    # A drained end releases the chain when the sequencer takes it
    model.push(desc(4, repass=1, source_id=1))
    assert model.abort(4, "DET", chan_taken=17, vectors_taken=12) == "ABORTED"
    records_of(model, 4, 4)
    assert model.chains_word()["OPEN0"] == 0 and model.levels()["BANK0"] == 0


def test_chain_model_release_while_a_pass_reads():
    model = chain_model()
    model.push(desc(1, keep=1))
    model.channel_taken(17)
    records_of(model, 1, 4)
    model.push(desc(2, repass=1, source_id=1, keep=1, num_sym=2))
    model.record(Record(2, 0, 0, (), first=True))
    assert model.release(1) == "RELEASED"
    assert model.chains_word() == {"OPEN0": 1, "NAME0": 1, "RELEASED0": 1, "END0": 0,
                                   "STARTED0": 1, "BANK0": 0, "OPEN1": 0, "NAME1": 0,
                                   "RELEASED1": 0, "END1": 0, "STARTED1": 0, "BANK1": 0}
    assert model.abort(2, "DET", chan_taken=17, vectors_taken=6) == "ABORTED"
    records_of(model, 2, 8)
    assert model.levels()["BANK0"] == 0 and model.chains_word()["OPEN0"] == 0
    assert outcomes(model)[-1] == (2, 1, 0, 1, None)
    assert model.push(desc(5)) == [] and model.levels()["BANK0"] == 1


def test_chain_model_refusals():
    model = chain_model()
    model.push(desc(1, keep=1))
    model.channel_taken(17)
    records_of(model, 1, 4)
    assert model.push(desc(1)) == ["DESC_ERR", "CHAIN_ERR"]  # name of an open chain
    assert model.push(desc(9, repass=1, source_id=7)) == ["DESC_ERR", "CHAIN_ERR"]
    assert model.push(desc(9, repass=1, source_id=1, prior=1, llr_scale=0)) == ["DESC_ERR"]
    assert model.push(desc(9, prior=1, mode=1, llr_scale=0)) == ["DESC_ERR"]
    assert model.push(desc(10, repass=1, source_id=1, prior=1, keep=1)) == []  # MMSE chain
    assert model.push(desc(2, repass=1, source_id=1)) == []
    assert model.push(desc(3, repass=1, source_id=1)) == ["DESC_ERR", "CHAIN_ERR"]  # end queued
    records_of(model, 10, 4)
    records_of(model, 2, 4)
    assert model.push(desc(3, repass=1, source_id=1)) == ["DESC_ERR", "CHAIN_ERR"]  # closed

    # Two chains open: KEEP refused, and a first pass refused until one ends or is released
    model.push(desc(4, keep=1))
    model.push(desc(5, keep=1))
    assert model.push(desc(6, keep=1)) == ["DESC_ERR", "CHAIN_ERR"]
    assert model.push(desc(6)) == ["DESC_ERR", "CHAIN_ERR"]
    assert model.push(desc(6, repass=1, source_id=4)) == []
    assert model.push(desc(7)) == []  # chain 4 has its end queued

    # A release of a chain that no pass reads closes it at once
    assert model.release(5) == "RELEASED" and model.chains_word()["OPEN1"] == 0
    assert model.push(desc(8, keep=1)) == []
    assert model.push(desc(9, keep=1)) == ["DESC_ERR", "CHAIN_ERR"]


def test_chain_model_pair_refusals():
    model = chain_model()

    # PAIR needs DRSD and at least two streams
    for mode, streams in ((0, 2), (0, 4), (1, 1)):
        made = desc(20, mode=mode, num_streams=streams, qam=1)
        made.pair = 1
        assert model.push(made) == ["DESC_ERR"], (mode, streams)
    for streams in (2, 3, 4):
        made = desc(20 + streams, mode=1, num_streams=streams, qam=3)
        made.pair = 1
        assert model.push(made) == [], streams

    # A repass keeps its chain's shape, so its own PAIR bit is not judged
    model = chain_model()
    first = desc(1, keep=1, mode=0, num_streams=1)
    model.push(first)
    staged = desc(2, repass=1, source_id=1, keep=1, mode=0, num_streams=1)
    staged.pair = 1
    assert model.push(staged) == []
    assert model.slot_named(1).shape.pair == 0


# PYTEST ITEMS
@pytest.mark.parametrize("module_name", ["test_top", "test_drsd", "test_cover", "test_ill",
                                         "test_chain", "test_prior", "test_idd",
                                         "test_prior_frame", "test_ill_count", "test_pair"])
def test_every_cocotb_test_is_a_pytest_item(module_name):
    module = importlib.import_module(f"top.{module_name}")
    made = sorted(value.name for value in vars(module).values() if hasattr(value, "generate_tests"))
    runners = [value for name, value in vars(module).items()
               if name.startswith("test_") and hasattr(value, "pytestmark")]
    assert made and runners
    for runner in runners:
        listed = [mark.args[1] for mark in runner.pytestmark if mark.name == "parametrize"]
        assert listed, f"{runner.__name__} is not parametrized"
        missing = sorted(set(made) - set(listed[0]))
        extra = sorted(set(listed[0]) - set(made))
        assert not missing and not extra, f"{runner.__name__}: missing {missing}, unknown {extra}"
