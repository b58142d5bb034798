import numpy as np
import pytest

import study

# The 4x4 i.i.d. subcarrier at 35 dB where N_k is 2 % of mu (1 - mu), subcarrier 190 and stream 2
WEAK_NOISE_POINT = ("4x4", "iid", 35)
WEAK_NOISE_VECTOR = (190, 2)
WEAK_NOISE_SHARE = 0.03

KNOWN_MISSES = {
    ("8x8", "rho 0.7", 30): "at cond(P) 13,202 the inverter's row 6 of G on subcarrier 175 is 4.3 % long before "
                            "its rounding, so N_k is 8.8 % high and the SINR 0.45 dB low",
}

SPREAD_DB = 10.0
SPREAD_FAILURE = ("N_k is lambda ||g_k||^2 of the folded rows, which weights antenna r by w_r^2, so a noise "
                  "spread lowers it below the filtered noise and raises the SINR")


def grid_points():
    points = []
    for size in study.SIZES:
        for channel in study.CHANNELS:
            for snr_db in study.SNRS_DB:
                reason = KNOWN_MISSES.get((size, channel, snr_db))
                marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
                points.append(pytest.param(size, channel, snr_db, marks=marks))
    return points


def label(size, channel, snr_db, kind):
    return f"{size} {study.CHANNEL_NAMES[channel]} {snr_db} dB {kind} priors"


@pytest.mark.parametrize("size, channel, snr_db", grid_points())
def test_vector_sinr_tracks_float(size, channel, snr_db):
    """Per-vector SINR of the linear detector against float64 MMSE with the same priors, every vector."""
    misses = []
    worst = 0.0
    for kind in study.VECTOR_PRIOR_KINDS:
        error, share = study.vector_sinr_point(channel, snr_db, size, kind)
        largest = np.abs(error).max()
        print(f"RESULT: vector SINR {label(size, channel, snr_db, kind)}: largest error {largest:.3f} dB "
              f"over {error.size:,} values")
        if (size, channel, snr_db) == WEAK_NOISE_POINT:
            sc, stream = WEAK_NOISE_VECTOR
            assert share[sc, stream] < WEAK_NOISE_SHARE
            print(f"RESULT:   subcarrier {sc} stream {stream}, N_k {100 * share[sc, stream]:.1f} % of mu (1 - mu): "
                  f"largest error {np.abs(error[:, sc, stream]).max():.3f} dB")
        worst = max(worst, largest)
        if largest > study.SINR_TOLERANCE_DB:
            misses.append(f"{kind} {largest:.3f} dB")
    print(f"RESULT: vector SINR {size} {study.CHANNEL_NAMES[channel]} {snr_db} dB: worst {worst:.3f} dB")
    assert not misses, "per-vector SINR off float64 by more than 0.3 dB: " + ", ".join(misses)


@pytest.mark.xfail(strict=True, reason=SPREAD_FAILURE)
@pytest.mark.parametrize("size", list(study.SIZES))
@pytest.mark.parametrize("channel", list(study.CHANNELS))
@pytest.mark.parametrize("kind", ["zero", "saturated"])
def test_vector_sinr_with_noise_spread(size, channel, kind):
    error, _ = study.vector_sinr_point(channel, 35, size, kind, spread_db=SPREAD_DB)
    largest = np.abs(error).max()
    print(f"RESULT: vector SINR {label(size, channel, 35, kind)}, noise spread {SPREAD_DB:g} dB: "
          f"largest error {largest:.3f} dB")
    assert largest <= study.SINR_TOLERANCE_DB
