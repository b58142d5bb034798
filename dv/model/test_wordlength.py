import numpy as np
import pytest

import study

POINTS = [(channel, snr) for channel in study.CHANNELS for snr in study.SNRS_DB]


def check_targets(result):
    label = f"{result['size']} {result['kind']} priors {result['channel']} {result['snr_db']} dB"
    worst = np.max(np.abs(result["delta_db"]))
    assert worst <= study.SINR_TOLERANCE_DB, f"{label}: bit-true SINR off float64 MMSE by {worst:.3f} dB"
    assert result["confident_bits"] > 0
    assert result["agreement"] >= study.AGREEMENT_TARGET, (
        f"{label}: {result['disagreements']} of {result['confident_bits']} confident bits disagree")


@pytest.mark.parametrize("size", list(study.SIZES))
@pytest.mark.parametrize("channel, snr_db", POINTS)
def test_sinr_and_llr_targets(channel, snr_db, size):
    check_targets(study.run_point(channel, snr_db, size=size))


@pytest.mark.parametrize("size, kind, llr_scale, channel, snr_db", study.prior_points())
def test_targets_with_priors(size, kind, llr_scale, channel, snr_db):
    check_targets(study.run_point(channel, snr_db, size=size, kind=kind, llr_scale=llr_scale))


@pytest.mark.parametrize("case", study.STRESS)
def test_stress_points(case):
    result = study.run_point(*case[:2], **case[2])
    assert np.max(np.abs(result["delta_db"])) <= study.SINR_TOLERANCE_DB
    assert result["agreement"] >= study.AGREEMENT_TARGET


@pytest.mark.parametrize("channel, snr_db", POINTS)
def test_inverse_residual(channel, snr_db):
    result = study.inverse_residuals(channel, snr_db)
    assert result["core"] < 1e-3
    assert result["core_over_cond"] < 2.0**-16

    # The same form for the whole 8x8 inverse, which has no bound of its own.
    assert result["full_over_cond"] < 2.0**-16
