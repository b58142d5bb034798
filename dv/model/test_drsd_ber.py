import pytest

from gmd_model import drsd_order as order

# KNOWN FAILURES
MAX_LOG = "exhaustive max-log also makes more errors than MMSE on the point's first vectors"
SIC = "exhaustive max-log makes fewer errors than MMSE on the point's first vectors, so the SIC costs the difference"
BIT_TRUE_FAILURES = {
    (2, 10): f"16-QAM 10 dB: DRSD 4,646 bit errors, MMSE 4,241 of 16,384 bits, {MAX_LOG}",
    (3, 10): f"64-QAM 10 dB: DRSD 8,572 bit errors, MMSE 8,281 of 24,576 bits, {MAX_LOG}",
    (3, 15): f"64-QAM 15 dB: DRSD 7,142 bit errors, MMSE 7,033 of 24,576 bits, {MAX_LOG}",
    (3, 20): f"64-QAM 20 dB: DRSD 5,540 bit errors, MMSE 5,460 of 24,576 bits, {SIC}",
}
FLOAT_FAILURES = {
    (2, 10): f"16-QAM 10 dB: float64 DRSD 4,636 bit errors, MMSE 4,241 of 16,384 bits, {MAX_LOG}",
    (3, 10): f"64-QAM 10 dB: float64 DRSD 8,486 bit errors, MMSE 8,281 of 24,576 bits, {MAX_LOG}",
    (3, 15): f"64-QAM 15 dB: float64 DRSD 7,104 bit errors, MMSE 7,033 of 24,576 bits, {MAX_LOG}",
    (3, 20): f"64-QAM 20 dB: float64 DRSD 5,546 bit errors, MMSE 5,460 of 24,576 bits, {SIC}",
}


def grid(failures):
    points = []
    for code in order.GRID_CODES:
        for snr_db in order.GRID_SNRS_DB:
            marks = ()
            if (code, snr_db) in failures:
                marks = pytest.mark.xfail(strict=True, reason=failures[(code, snr_db)])
            points.append(pytest.param(code, snr_db, marks=marks, id=f"{order.QAM_NAME[code]}-{snr_db}dB"))
    return points


def point(code, snr_db, float_rules=(), bit_true_rules=()):
    """Error counts of one grid point, only for the DRSD detectors a test compares.

    MMSE alone decides how many packets a point takes, so both tests of a point see the same vectors.
    """
    result = order.grid_point(code, snr_db, float_rules=float_rules, bit_true_rules=bit_true_rules)
    cap = order.MAX_PACKETS * order.PACKET_SC * order.PACKET_SYM
    assert result["MMSE bit-true"] >= order.MIN_ERRORS or result["vectors"] == cap
    return result


@pytest.mark.parametrize("code, snr_db", grid(BIT_TRUE_FAILURES))
def test_bit_true_drsd_ber_not_worse_than_mmse(code, snr_db):
    result = point(code, snr_db, bit_true_rules=("full",))
    drsd, mmse = result["DRSD bit-true, full"], result["MMSE bit-true"]
    assert drsd <= mmse, f"DRSD {drsd} bit errors, MMSE {mmse} of {result['bits']} bits"


@pytest.mark.parametrize("code, snr_db", grid(FLOAT_FAILURES))
def test_float_drsd_ber_not_worse_than_mmse(code, snr_db):
    result = point(code, snr_db, float_rules=("full",))
    drsd, mmse = result["DRSD float64, full"], result["MMSE bit-true"]
    assert drsd <= mmse, f"float64 DRSD {drsd} bit errors, MMSE {mmse} of {result['bits']} bits"
