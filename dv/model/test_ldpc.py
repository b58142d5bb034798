import dataclasses

import numpy as np
import pytest

from gmd_model import channels, constellation, ldpc
from gmd_model.formats import LLR_MAX, MODE_DRSD


@pytest.fixture(scope="module")
def code():
    return ldpc.project_code()


def bpsk_channel(code, words, ebn0_db, seed):
    """Channel LLRs of codewords sent as BPSK (bit 0 at +1) over real AWGN at Eb/N0."""
    variance = 1.0 / (2.0 * code.rate * 10.0 ** (ebn0_db / 10.0))
    rng = channels.generator(seed)
    received = 1.0 - 2.0 * words + np.sqrt(variance) * rng.standard_normal(words.shape)
    return 2.0 * received / variance, received


def random_words(code, count, seed):
    messages = channels.generator(seed).integers(0, 2, size=(count, code.message_length))
    return messages, code.encode(messages)


# CODE
def test_code_is_regular_without_four_cycles(code):
    h = code.matrix()
    assert h.shape == (ldpc.CODE_LENGTH // 2, ldpc.CODE_LENGTH)
    assert set(h.sum(axis=0)) == {ldpc.COLUMN_WEIGHT}
    assert set(h.sum(axis=1)) == {ldpc.ROW_WEIGHT}
    overlap = h.astype(np.int64) @ h.T.astype(np.int64)
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1
    assert 0.5 <= code.rate < 0.51


def test_construction_repeats_on_its_seed(code):
    ldpc.check_rows.cache_clear()
    ldpc.project_code.cache_clear()
    assert np.array_equal(ldpc.project_code().rows, code.rows)


def test_row_reduction_of_a_small_matrix():
    h = np.array([[1, 1, 0, 1], [0, 1, 1, 1], [1, 0, 1, 0]], dtype=np.uint8)
    reduced, pivots = ldpc.gf2_row_reduce(h)
    assert pivots == [0, 1]
    assert reduced.tolist() == [[1, 0, 1, 0], [0, 1, 1, 1]]


def test_every_codeword_meets_every_check(code):
    messages, words = random_words(code, 300, "ldpc encode")
    assert not code.syndromes(words).any()
    assert np.array_equal(words[:, :code.message_length], messages)
    h = code.matrix().astype(np.int64)
    assert not ((words.astype(np.int64) @ h.T) % 2).any()

    # A single flipped bit breaks exactly its column weight of checks
    flipped = words[0].copy()
    flipped[17] ^= 1
    assert code.syndromes(flipped).sum() == ldpc.COLUMN_WEIGHT


# DECODER
def test_all_zero_word_decodes(code):
    zero = np.zeros(code.length, dtype=np.int8)
    assert not code.syndromes(zero).any()
    llrs, _ = bpsk_channel(code, zero[None].astype(np.float64), 2.5, "ldpc zero")
    result = ldpc.decode(code, llrs)
    assert result.converged.all() and not result.bits.any()


def test_clean_channel_returns_the_codeword(code):
    _, words = random_words(code, 20, "ldpc clean")
    llrs = 4.0 * (1.0 - 2.0 * words)
    result = ldpc.decode(code, llrs)
    assert np.array_equal(result.bits, words)
    assert result.converged.all() and (result.iterations == 1).all()

    # Extrinsic LLRs carry the sign of the codeword too
    assert np.all(np.sign(result.extrinsic) == 1.0 - 2.0 * words)
    assert np.allclose(result.posterior, llrs + result.extrinsic)


def test_single_check_extrinsic_equals_enumeration():
    """On one check the sum-product extrinsic LLRs are exact, so they equal a sum over the
    even-weight words."""
    single = ldpc.Code(rows=np.arange(6)[None], parity_map=np.ones((1, 5), dtype=np.uint8))
    llrs = np.array([1.5, -0.3, 2.2, 0.0, -4.0, 0.7])
    words = np.array([[(w >> b) & 1 for b in range(6)] for w in range(64)])
    words = words[words.sum(axis=1) % 2 == 0]
    weights = np.exp(-(words * llrs).sum(axis=1))
    expected = []
    for bit in range(6):
        zero = weights[words[:, bit] == 0].sum()
        one = weights[words[:, bit] == 1].sum() / np.exp(-llrs[bit])
        expected.append(np.log(zero / one))
    result = ldpc.decode(single, llrs, max_iterations=1)
    assert np.allclose(result.extrinsic, expected, atol=1e-9)


def test_a_few_errors_are_corrected(code):
    _, words = random_words(code, 10, "ldpc few")
    llrs = 3.0 * (1.0 - 2.0 * words)
    rng = channels.generator("ldpc few flips")
    for row in llrs:
        row[rng.choice(code.length, 40, replace=False)] *= -0.5
    result = ldpc.decode(code, llrs)
    assert np.array_equal(result.bits, words)


def test_ber_falls_with_eb_n0_on_bpsk(code):
    _, words = random_words(code, 40, "ldpc awgn")
    coded, uncoded = [], []
    for ebn0_db in (1.0, 1.75, 2.5):
        llrs, received = bpsk_channel(code, words.astype(np.float64), ebn0_db, f"ldpc awgn {ebn0_db}")
        result = ldpc.decode(code, llrs)
        coded.append(np.mean(result.bits != words))
        uncoded.append(np.mean((received < 0) != words))

    # Loose bounds around the waterfall of a (3,6) code of this length, near 1.1 dB
    assert coded[0] > coded[1] > coded[2]
    assert all(c < u for c, u in zip(coded, uncoded))
    assert coded[0] > 1e-3 and coded[2] < 1e-4


# IDD FRAMES
def test_frame_layout_and_priors():
    point = ldpc.IddPoint("layout", ldpc.SMALL, MODE_DRSD, 2, 2, 20.0, codewords=2, num_sc=21)
    assert point.num_sym == 24
    frame = ldpc.idd_frame(point)
    sent = np.concatenate(frame.link.bits, axis=-1)
    assert np.array_equal(ldpc.from_records(point, frame.permutation, sent), frame.codewords)
    assert sorted(frame.permutation.tolist()) == list(range(2 * ldpc.CODE_LENGTH))
    assert np.allclose(frame.link.x[..., 1], constellation.map_bits(sent[..., 4:], 2))
    assert np.allclose(frame.link.y, np.einsum("crs,ncs->ncr", frame.link.h, frame.link.x),
                       atol=6 * np.sqrt(frame.link.noise_var.max()))
    assert ldpc.quantized_priors([0.0, 1.0, -1.0, 0.25, -0.75, 500.0, -500.0], 32).tolist() == \
        [0, 2, -2, 1, -1, LLR_MAX, -LLR_MAX]
    assert np.allclose(ldpc.natural_llrs([2, -127], 32), [1.0, -63.5])


# IDD LOOP
# Points where the second pass does not lower the coded BER on the model
IDD_NO_GAIN = {}


def idd_params():
    params = []
    for point in ldpc.IDD_POINTS:
        builds = (ldpc.LARGE, ldpc.SMALL) if point.mode == MODE_DRSD else (point.build,)
        for build in builds:
            moved = dataclasses.replace(point, build=build)
            name = f"{point.name} {'large' if build == ldpc.LARGE else 'small'}".replace(" ", "-")
            marks = ()
            if moved.name in IDD_NO_GAIN:
                marks = pytest.mark.xfail(strict=True, reason=IDD_NO_GAIN[moved.name])
            params.append(pytest.param(moved, marks=marks, id=name))
    return params


@pytest.mark.parametrize("point", idd_params())
def test_idd_loop(point):
    frame = ldpc.idd_frame(point)
    first, second, priors = ldpc.run_loop(frame)
    print(f"RESULT: IDD model {point.name} {point.snr_db} dB: first pass BER {first.ber:.2e} "
          f"BLER {first.bler:.3f}, second pass BER {second.ber:.2e} BLER {second.bler:.3f}")
    low, high = ldpc.IDD_FIRST_PASS_BER
    assert low <= first.ber <= high, f"first-pass coded BER {first.ber:.2e} out of range"
    assert np.count_nonzero(priors) > priors.size // 2
    assert second.bit_errors < first.bit_errors, (
        f"second pass BER {second.ber:.2e}, first {first.ber:.2e}")


def sweep(points=ldpc.IDD_POINTS, span_db=2.0):
    """First-pass BER around each point's SNR, and the SNR the choice rule gives."""
    steps = int(round(span_db / ldpc.IDD_SNR_STEP_DB))
    for point in points:
        snrs = [point.snr_db + ldpc.IDD_SNR_STEP_DB * k for k in range(-steps, steps + 1)]
        results = ldpc.first_pass_sweep(point, snrs)
        table = ", ".join(f"{snr:g} dB {result.ber:.2e}" for snr, result in results)
        print(f"{point.name}: {table}; chosen {ldpc.chosen_snr(results)} dB", flush=True)


if __name__ == "__main__":
    sweep()
