import os

import pytest

from gmd_model import drsd_order as order
from gmd_model import drsd_pair_study as pair_study
from gmd_model import drsd_study as study

LONG_RUN = os.environ.get("GMD_LONG", "0") not in ("", "0")
Z_LIMIT = 3.0  # paired z above which pair DRSD counts as worse

# KNOWN FAILURES
ACCURACY_FAILURES = {}
BER_FAILURES = {}

# Points where exhaustive max-log makes more errors than MMSE (z above Z_LIMIT) on the max-log
# vectors of the point's first packet, so the MMSE target does not apply there.
MAXLOG_ABOVE_MMSE = {(2, 10): "16-QAM 10 dB: max-log 4,484, MMSE 4,241 bit errors of 16,384, z +4.6"}


def marked(points, failures, name):
    params = []
    for point in points:
        marks = ()
        if point in failures:
            marks = pytest.mark.xfail(strict=True, reason=failures[point])
        params.append(pytest.param(*point, marks=marks, id=name(point)))
    return params


def accuracy_id(point):
    channel, snr_db, streams, code = point
    return f"{channel.replace(' ', '')}-{snr_db}dB-{streams}x{order.QAM_NAME[code]}"


def grid_id(point):
    return f"{order.QAM_NAME[point[0]]}-{point[1]}dB"


GRID = [(code, snr_db) for code in order.GRID_CODES for snr_db in order.GRID_SNRS_DB]


def ber(code, snr_db):
    result = pair_study.ber_point(code, snr_db)
    cap = order.MAX_PACKETS * order.PACKET_SC * order.PACKET_SYM
    assert result["errors"]["MMSE"] >= order.MIN_ERRORS or result["vectors"] == cap
    return result


# ACCURACY
@pytest.mark.parametrize("channel, snr_db, streams, code",
                         marked(pair_study.ACCURACY_POINTS, ACCURACY_FAILURES, accuracy_id))
def test_sign_agreement_with_float_pair_drsd(channel, snr_db, streams, code):
    result = pair_study.accuracy_point(channel, snr_db, streams, code)
    assert result["bits"] == 40 * 5 * streams * 2 * code
    rate = result["agree"] / result["bits"]
    assert rate >= study.AGREEMENT_TARGET, f"{result['bits'] - result['agree']} of {result['bits']} bits differ"


# BER
@pytest.mark.parametrize("code, snr_db", marked(GRID, BER_FAILURES, grid_id))
def test_pair_ber_targets(code, snr_db):
    """Pair DRSD no worse than one-stream DRSD, and no worse than MMSE unless max-log is worse than MMSE."""
    result = ber(code, snr_db)
    errors = result["errors"]
    z = pair_study.paired_z(**result["against DRSD"])
    assert z <= Z_LIMIT, f"pair {errors['pair']}, DRSD {errors['DRSD']} of {result['bits']} bits, z {z:+.1f}"
    if (code, snr_db) in MAXLOG_ABOVE_MMSE:
        return
    z = pair_study.paired_z(**result["against MMSE"])
    assert z <= Z_LIMIT, f"pair {errors['pair']}, MMSE {errors['MMSE']} of {result['bits']} bits, z {z:+.1f}"


@pytest.mark.parametrize("code, snr_db", [pytest.param(*point, id=grid_id(point)) for point in GRID])
def test_maxlog_against_mmse_is_the_listed_one(code, snr_db):
    """64-QAM takes minutes per point, so it runs only with GMD_LONG=1."""
    if code == 3 and not LONG_RUN:
        pytest.skip("exhaustive 64-QAM max-log over 4 streams runs with GMD_LONG=1")
    result = pair_study.ber_point(code, snr_db, max_packets=1, maxlog=True)["subset"]["max-log against MMSE"]
    above = pair_study.paired_z(result["worse"], result["better"]) > Z_LIMIT
    listed = MAXLOG_ABOVE_MMSE.get((code, snr_db), "not listed")
    assert above == ((code, snr_db) in MAXLOG_ABOVE_MMSE), \
        f"max-log {result['first']}, MMSE {result['second']}, {listed}"
