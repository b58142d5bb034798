import numpy as np
import pytest

from gmd_model import drsd, packet
from gmd_model import drsd_study as study
from gmd_model.descriptor import SMALL
from gmd_model.formats import ILL_SHIFT_RESET

FULL_SET_POINTS = [(channel, snr_db, streams, code) for channel in study.CHANNELS for snr_db in study.SNRS_DB
                   for streams in study.STREAMS for code in (1, 2)]


@pytest.mark.parametrize("channel, snr_db, streams, code", FULL_SET_POINTS)
def test_sign_agreement_with_full_candidate_sets(channel, snr_db, streams, code):
    result = study.run_point(channel, snr_db, streams, code, num_sc=40, num_sym=5, exhaustive_sc=0)
    assert result["bits"] == 40 * 5 * streams * 2 * code
    rate = result["agree"] / result["bits"]
    assert rate >= study.AGREEMENT_TARGET, f"{result['bits'] - result['agree']} of {result['bits']} bits differ"


@pytest.mark.parametrize("channel, snr_db", [("rho 0.7", 20), ("iid", 35)])
def test_cut_set_agreement(channel, snr_db):
    """64-QAM has no target. The bit-true model must still follow float64 DRSD on its own cut set."""
    result = study.run_point(channel, snr_db, 3, 3, num_sc=16, num_sym=4, exhaustive_sc=4)
    assert result["agree"] / result["bits"] >= study.AGREEMENT_TARGET
    assert result["exh_bits"] > 0


@pytest.mark.parametrize("channel, snr_db, streams, code", [("rho 0.7", 35, 4, 2), ("iid", 10, 3, 3),
                                                            ("rho 0.7", 25, 2, 3), ("iid", 20, 4, 1)])
def test_invariant_on_study_channels(channel, snr_db, streams, code):
    link, desc = study.make_packet(f"drsd invariant study {channel} {snr_db}", streams, code, 6, 2, snr_db,
                                   study.CHANNELS[channel])
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    checked = 0
    for sc in range(6):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        llrs, info = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam),
                                       exhaustive=True, details=True)
        if info["clamped"]:
            continue
        exact = drsd.maxlog_exhaustive(h_n, y_n, lam_d, desc.qam)
        scale = (np.sum(np.abs(y_n) ** 2, axis=1) + 2.0 * np.sum(np.abs(h_n) ** 2)) / lam_d
        assert np.all(np.abs(llrs - exact) <= 1e-10 * scale[:, None])
        checked += 1
    assert checked >= 4


def test_emulated_datapath_is_the_bit_true_model():
    result = study.format_point("rho 0.7", 30, 4, 3, num_sc=6, num_sym=3)
    assert result["identical"] == result["total"]
    assert result["agree"]["spec"] == result["agree"]["shipped"]
    assert min(result["agree"].values()) / result["total"] >= study.AGREEMENT_TARGET


def test_floor_shift_on_the_dr16_channel():
    """DR-16 has no confident wrong sign with or without the floor, and its noise enhancement flags it."""
    lam = packet.REG_FLOOR_RESET / 2.0**30
    h0 = np.array([1.0, 1.0]) / np.sqrt(2.0)
    h = np.stack([h0, h0 + np.sqrt(5.0 * lam) * np.array([1.0, -1.0])], axis=1)
    p = h.T @ h + lam * np.eye(2)
    enhanced = np.max(np.diag(p) * np.diag(np.linalg.inv(p))) >= 2.0**ILL_SHIFT_RESET
    for shift in (20, 16):
        cases = [study.dr16_case(q_level, shift) for q_level in (-3, -1, 1, 3)]
        wrong = sum(study.confident_wrong(fixed, exact) for _, fixed, exact in cases)
        assert wrong == 0, f"shift {shift}: {wrong} confident wrong signs"
        assert sum(ill for ill, _, _ in cases) == 4 * int(enhanced)


def test_floor_shift_raises_lambda_less_often_when_larger():
    counts = [study.floor_sweep("rho 0.7", 35, 4, 2, shift, num_sc=12, num_sym=2)["raised"] for shift in (12, 16, 20)]
    assert counts[0] >= counts[1] >= counts[2] and counts[0] > 0


@pytest.mark.parametrize("corner", [
    study.CORNERS[0], study.CORNERS[1], study.CORNERS[2], study.CORNERS[3], study.CORNERS[4]])
def test_corner_has_no_confident_wrong_sign_unflagged(corner):
    result = study.corner_point(corner)
    assert result["wrong"] == 0, f"{result['wrong']} of {result['confident']} confident bits"


def test_stored_factor_resolves_the_one_antenna_corner():
    """With the 1/16 antenna at 35 dB every format as specified gives float64 DRSD's signs, and the
    substitution's finer grid is what the stored factor needs."""
    result = study.format_corner(study.CORNERS[2])
    agree = result["agree"]
    assert agree["shipped"] == agree["spec"] == result["total"]
    coarse = study.format_corner(study.CORNERS[2], dict(study.SPEC_FORMATS, sub=study.SPEC_FORMATS["bz"],
                                                        sub_r=study.SPEC_FORMATS["coef"]))
    assert coarse["agree"]["spec"] < result["total"]


# ONE-ANTENNA GRID
ORDER_REASON = ("agreement 99.28 %, with the confident wrong signs on flagged subcarriers, most of them on one whose "
                "fixed-point V-BLAST order differs from float64's")
FLAGGED_REASON = "agreement below 99.5 % on ill-conditioned subcarriers, whose weak streams have an SINR near 0 dB"

AGREEMENT_FAILURES = {(16.0, 30, 4, 2): ORDER_REASON, (64.0, 30, 3, 2): FLAGGED_REASON, (64.0, 30, 4, 1): FLAGGED_REASON,
                      (64.0, 30, 4, 2): FLAGGED_REASON, (64.0, 35, 3, 2): FLAGGED_REASON,
                      (64.0, 35, 4, 1): FLAGGED_REASON, (64.0, 35, 4, 2): FLAGGED_REASON}


def grid_params(failures):
    return [pytest.param(*point, marks=pytest.mark.xfail(strict=True, reason=failures[point]))
            if point in failures else point for point in study.ONE_ANTENNA_GRID]


@pytest.mark.parametrize("weak, snr_db, streams, code", study.ONE_ANTENNA_GRID)
def test_one_antenna_grid_has_no_confident_wrong_sign_unflagged(weak, snr_db, streams, code):
    result = study.one_antenna_point(weak, snr_db, streams, code)
    assert result["wrong"] == 0, f"{result['wrong']} of {result['confident']} confident bits"


@pytest.mark.parametrize("weak, snr_db, streams, code", grid_params(AGREEMENT_FAILURES))
def test_one_antenna_grid_agreement(weak, snr_db, streams, code):
    result = study.one_antenna_point(weak, snr_db, streams, code)
    assert result["agree"] / result["bits"] >= study.AGREEMENT_TARGET
