import numpy as np
import pytest

import ill_study
from gmd_model.formats import ILL_SHIFT_RESET

GRID = [(streams, channel, snr) for streams in (8, 4) for channel in ill_study.CHANNELS
        for snr in ill_study.SNRS_DB]


def test_reset_value_flags_the_corners():
    corners = [ill_study.corner(index, quiet) for index in range(len(ill_study.CORNERS))
               for quiet in (True, False)]
    for result in corners:
        print(f"RESULT: {result['name']} {result['size']} {result['mode']} noise {result['noise']}: "
              f"{result['counts'][ILL_SHIFT_RESET]} of {ill_study.CORNER_SC} flagged at the reset value, "
              f"{list(result['counts'])} at ILL_SHIFT 0 to 15")
        assert np.all(np.diff(result["counts"]) <= 0), "a larger ILL_SHIFT flagged more subcarriers"
    assert ill_study.largest_flagging_shift(corners) >= ILL_SHIFT_RESET


@pytest.mark.parametrize("streams, channel, snr_db", GRID)
def test_accuracy_grid_flags(streams, channel, snr_db):
    result = ill_study.grid_point(streams, channel, snr_db)
    flags = result["flags"]
    print(f"RESULT: {streams}x{streams} {channel} {snr_db} dB: {result['counts'][ILL_SHIFT_RESET]} of "
          f"{ill_study.GRID_SC} flagged at the reset value, {list(result['counts'])} at ILL_SHIFT 0 to 15")
    assert np.array_equal(flags[ILL_SHIFT_RESET], result["stored"].astype(bool))
    assert np.all(flags[1:] <= flags[:-1]), "a larger ILL_SHIFT set a flag"
    decided = result["float"] >= 0
    assert np.array_equal(flags[decided], result["float"][decided].astype(bool)), \
        "the bit-true flag disagrees with float64 P_kk [P^-1]_kk"


@pytest.mark.parametrize("channel, snr_db", [(channel, snr) for channel in ill_study.CHANNELS
                                             for snr in ill_study.SNRS_DB])
def test_mmse_and_drsd_flag_alike(channel, snr_db):
    """The same 4x4 channels as an MMSE and a DRSD packet, flags compared where the DRSD floor does not bind."""
    name = f"ill grid 4 {channel} {snr_db} dB"
    runs = [ill_study.preprocess(name, ill_study.SMALL, 4, 4, snr_db=snr_db, rho=ill_study.CHANNELS[channel],
                                 mode=mode) for mode in (0, ill_study.MODE_DRSD)]
    free = np.array([chol["lambda_d"] for chol in runs[1].chol]) == runs[1].ingest["lambda"]
    print(f"RESULT: 4x4 {channel} {snr_db} dB: {runs[0].ill.sum()} MMSE and {runs[1].ill.sum()} DRSD "
          f"subcarriers flagged, DRSD floor binding on {(~free).sum()}")
    assert free.any()
    assert np.array_equal(runs[0].ill[free], runs[1].ill[free])
