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

# Misses at a 20 dB noise spread
SPREAD_MISSES = {
    (20.0, "8x8", "rho 0.7", 35, "zero"): "subcarrier 7, stream 4, at cond(P) 3,673: N_k 3.4 % high and the bias "
                                          "0.9 % off, so the SINR is 0.310 dB low",
    (20.0, "8x8", "rho 0.7", 30, "saturated"): "subcarrier 61, stream 4, at cond(P) 2,862: N_k 3.8 % high and the "
                                               "bias 1.7 % off, so the SINR is 0.306 dB low",
}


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


def spread_points():
    points = []
    for spread_db in (10.0, 20.0):
        for size in study.SIZES:
            for channel in study.CHANNELS:
                for snr_db in (30, 35):
                    for kind in ("zero", "saturated"):
                        reason = SPREAD_MISSES.get((spread_db, size, channel, snr_db, kind))
                        marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
                        points.append(pytest.param(spread_db, size, channel, snr_db, kind, marks=marks))
    return points


@pytest.mark.parametrize("spread_db, size, channel, snr_db, kind", spread_points())
def test_vector_sinr_with_noise_spread(spread_db, size, channel, snr_db, kind):
    error, _ = study.vector_sinr_point(channel, snr_db, size, kind, spread_db=spread_db)
    largest = np.abs(error).max()
    print(f"RESULT: vector SINR {label(size, channel, snr_db, kind)}, noise spread {spread_db:g} dB: "
          f"largest error {largest:.3f} dB")
    assert largest <= study.SINR_TOLERANCE_DB
