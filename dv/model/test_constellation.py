import numpy as np
import pytest

from gmd_model import constellation, record, theory
from gmd_model.channels import generator


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_unit_energy(code):
    symbols, _ = constellation.points(code)
    assert symbols.size == 4**code
    assert np.isclose(np.mean(np.abs(symbols) ** 2), 1.0)


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_gray_neighbours_differ_in_one_bit(code):
    table = constellation.level_bits(code)
    assert np.all(np.abs(np.diff(table, axis=0)).sum(axis=1) == 1)
    assert len({tuple(row) for row in table}) == 1 << code


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_msb_marks_positive_amplitudes(code):
    table = constellation.level_bits(code)
    assert np.array_equal(table[:, 0] == 1, constellation.levels(code) > 0)


def test_bit_order_examples():
    # 16-QAM, I label 10 (level 3, +3), Q label 01 (level 1, -1)
    assert np.isclose(constellation.map_bits([1, 0, 0, 1], 2), (3 - 1j) / np.sqrt(10))
    # QPSK, I bit 0 is negative, Q bit 1 is positive
    assert np.isclose(constellation.map_bits([0, 1], 1), (-1 + 1j) / np.sqrt(2))


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_map_and_slice_round_trip(code):
    symbols, bits = constellation.points(code)
    assert np.allclose(constellation.map_bits(bits, code), symbols)
    index = constellation.slice_levels(symbols.real, code)
    assert np.allclose(constellation.k_mod(code) * constellation.levels(code)[index], symbols.real)


@pytest.mark.parametrize("code", constellation.QAM_CODES)
def test_per_axis_maxlog_equals_brute_force(code):
    rng = generator(f"maxlog brute {code}")
    span = (1 << code) * constellation.k_mod(code)
    estimates = rng.uniform(-span, span, 3000) + 1j * rng.uniform(-span, span, 3000)
    sinr = rng.uniform(0.5, 3000.0, 3000)
    fast = theory.maxlog_stream(estimates, sinr, code)
    brute = theory.maxlog_brute(estimates, 1.0 / sinr, code)
    assert np.allclose(fast, brute, rtol=1e-9, atol=1e-9)


def test_llr_sign_convention():
    llrs = theory.maxlog_stream(np.array([0.9 + 0.9j]), np.array([10.0]), 1)
    # both axes positive, MSB 1 more likely, LLR negative
    assert np.all(llrs < 0)


def test_record_packing_two_beats():
    llrs = [((n * 37) % 255) - 127 for n in range(50)]
    beats = record.pack_record(llrs, pkt_id=0xA5, sym=4095, sc=1023, ill=1, first=1)
    assert len(beats) == 2
    assert beats[0].tkeep == (1 << 40) - 1 and beats[1].tkeep == (1 << 10) - 1
    assert [beat.tlast for beat in beats] == [0, 1]
    assert beats[1].tdata & 0xFF == llrs[40] & 0xFF
    assert beats[1].tdata >> 80 == 0
    assert beats[0].tuser == beats[1].tuser == 0xA5 | (4095 << 8) | (1023 << 20) | (1 << 30) | (1 << 32)
    assert record.unpack_record(beats) == (llrs, record.unpack_tuser(beats[0].tuser))
    assert record.TUSER_W == 34


def test_record_length():
    assert record.record_llr_count([5] * 8, 8) == 80
    assert record.record_llr_count([1, 5, 0, 0, 0, 0, 0, 0], 2) == 12
    assert record.record_beats(40) == 1 and record.record_beats(41) == 2
