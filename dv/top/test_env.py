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
    expected = {"ID": 0x000, "DESC0": 0x010, "PUSH": 0x01C, "STATUS": 0x020, "ABORT": 0x038,
                "CMPL0": 0x040, "CMPL_POP": 0x04C}
    for name, address in expected.items():
        assert regmap.reg(name).address == address
    assert regmap.reg("ID").reset == 0x474D0100
    assert regmap.field("DESC1", "QAM7").shift == 21
    assert regmap.field("CMPL0", "VALID").shift == 31
    assert regmap.field("STATUS", "CMPL_AVAIL").shift == 7
    assert regmap.field("IRQ_ENABLE", "ILL").shift == 6
    assert regmap.const("STAGE_DET") == 1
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


# PYTEST ITEMS
@pytest.mark.parametrize("module_name", ["test_top", "test_drsd", "test_cover", "test_ill"])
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
