from functools import lru_cache

import numpy as np
import pytest

import ill_study
from gmd_model.formats import ILL_SHIFT_RESET, MODE_DRSD, MODE_MMSE

SHAPES = [(num_rx, num_streams) for num_rx, num_streams in ill_study.SHAPES]
GRID = [(num_rx, num_streams, channel, snr) for num_rx, num_streams in SHAPES for channel in ill_study.CHANNELS
        for snr in ill_study.SNRS_DB]
SHOWN = range(8, 14)  # the ILL_SHIFT values of the numerics study's grid table

# Flagged subcarriers of 300 on the rho 0.7 grid at ILL_SHIFT 8 to 13, as stated in the numerics study
RHO_FLAGGED = {
    ("8x8", 10): (0, 0, 0, 0, 0, 0),
    ("8x8", 15): (0, 0, 0, 0, 0, 0),
    ("8x8", 20): (0, 0, 0, 0, 0, 0),
    ("8x8", 25): (2, 0, 0, 0, 0, 0),
    ("8x8", 30): (46, 3, 0, 0, 0, 0),
    ("8x8", 35): (114, 40, 9, 1, 0, 0),
    ("4x4", 10): (0, 0, 0, 0, 0, 0),
    ("4x4", 15): (0, 0, 0, 0, 0, 0),
    ("4x4", 20): (0, 0, 0, 0, 0, 0),
    ("4x4", 25): (4, 0, 0, 0, 0, 0),
    ("4x4", 30): (19, 2, 0, 0, 0, 0),
    ("4x4", 35): (37, 16, 3, 0, 0, 0),
    ("8x4", 10): (0, 0, 0, 0, 0, 0),
    ("8x4", 15): (0, 0, 0, 0, 0, 0),
    ("8x4", 20): (0, 0, 0, 0, 0, 0),
    ("8x4", 25): (0, 0, 0, 0, 0, 0),
    ("8x4", 30): (0, 0, 0, 0, 0, 0),
    ("8x4", 35): (0, 0, 0, 0, 0, 0),
}


@lru_cache(maxsize=None)
def corners():
    return tuple(ill_study.all_corners())


@lru_cache(maxsize=None)
def grid_point(num_rx, num_streams, channel, snr_db, mode=MODE_MMSE):
    return ill_study.grid_point(num_rx, num_streams, channel, snr_db, mode)


def check_against_float(result):
    """Stored flag, monotonicity and bit-true rule 1 against float64 P_kk [P^-1]_kk."""
    flags = result["flags"]
    assert np.array_equal(flags[ILL_SHIFT_RESET], result["stored"]), "stored flags differ from the rules"
    assert np.all(flags[1:] <= flags[:-1]), "a larger ILL_SHIFT set a flag"
    assert np.all(result["disagree"] == 0), \
        f"bit-true rule 1 disagrees with float64 on {list(result['disagree'])} subcarriers at ILL_SHIFT 0 to 15"


def test_corners_are_flagged_at_the_reset_value():
    results = corners()
    assert len(results) == 26
    for result in results:
        print(f"RESULT: {result['name']} {result['size']} {result['mode']} noise {result['noise']}: "
              f"{result['counts'][ILL_SHIFT_RESET]} of {result['subcarriers']} flagged at the reset value, "
              f"{list(result['counts'])} at ILL_SHIFT 0 to 15, {result['near'].sum()} float64 verdicts near 2^s")
        check_against_float(result)
    missed = [f"{r['name']} {r['size']} {r['mode']} {r['noise']}" for r in results
              if r["counts"][ILL_SHIFT_RESET] != r["subcarriers"]]
    assert not missed, f"corner subcarriers left unflagged: {missed}"


@pytest.mark.parametrize("num_rx, num_streams, channel, snr_db", GRID)
def test_accuracy_grid_flags(num_rx, num_streams, channel, snr_db):
    result = grid_point(num_rx, num_streams, channel, snr_db)
    count = int(result["counts"][ILL_SHIFT_RESET])
    print(f"RESULT: {result['size']} {channel} {snr_db} dB: {count} of {result['subcarriers']} "
          f"({count / result['subcarriers']:.1%}) flagged at the reset value, {list(result['counts'])} "
          f"at ILL_SHIFT 0 to 15, {result['near'].sum()} float64 verdicts near 2^s")
    check_against_float(result)
    if channel == "iid" and snr_db == 10:
        assert count == 0, "the i.i.d. grid at 10 dB is flagged"
    if channel == "iid" and snr_db == 35:
        assert count <= ill_study.IID_LIMIT * result["subcarriers"], "more than 1 % flagged on the i.i.d. grid at 35 dB"
    if channel == "rho 0.7":
        measured = tuple(int(result["counts"][s]) for s in SHOWN)
        assert measured == RHO_FLAGGED[(result["size"], snr_db)], "the rho 0.7 counts differ from the numerics study"


def test_reset_value_is_in_the_chosen_range():
    grid = [grid_point(num_rx, num_streams, channel, snr) for num_rx, num_streams, channel, snr in GRID
            if channel == "iid" and snr in (10, 35)]
    shifts = ill_study.flagging_range(corners(), grid)
    chosen = ill_study.within_limit(grid, shifts)
    print(f"RESULT: flagging every corner and none of the i.i.d. grid at 10 dB: ILL_SHIFT {shifts}, "
          f"of those at most 1 % of the i.i.d. grid at 35 dB: {chosen}, reset value {ILL_SHIFT_RESET}")
    assert ILL_SHIFT_RESET in chosen


@pytest.mark.parametrize("num_rx, num_streams", [(4, 4), (8, 4)])
def test_mmse_and_drsd_flag_alike(num_rx, num_streams):
    """The grid's channels as MMSE and DRSD packets, flags compared where lambda_D = lambda and no Cholesky pivot is clamped."""
    compared = flagged = 0
    for channel in ill_study.CHANNELS:
        for snr in ill_study.SNRS_DB:
            mmse = grid_point(num_rx, num_streams, channel, snr)
            drsd = grid_point(num_rx, num_streams, channel, snr, MODE_DRSD)
            free = drsd["floor_free"]
            assert np.array_equal(mmse["flags"][:, free], drsd["flags"][:, free]), f"{channel} {snr} dB"
            check_against_float(drsd)
            compared += int(free.sum())
            flagged += int(mmse["flags"][:, free].sum())
    print(f"RESULT: {num_rx}x{num_streams}: {compared} subcarriers compared at each ILL_SHIFT from 0 to 15, "
          f"{flagged} flags set over all values")
    assert compared >= 3000


def test_corners_flag_alike_in_both_modes():
    results = corners()
    pairs = 0
    for drsd in (r for r in results if r["mode"] == "DRSD"):
        mmse = next(r for r in results if r["mode"] == "MMSE" and
                    (r["name"], r["size"], r["noise"]) == (drsd["name"], drsd["size"], drsd["noise"]))
        free = drsd["floor_free"]
        assert np.array_equal(mmse["flags"][:, free], drsd["flags"][:, free]), f"{drsd['name']} {drsd['size']}"
        assert np.all(drsd["flags"][:, ~free]), "a corner subcarrier with the DRSD floor binding is not flagged"
        pairs += 1
    assert pairs == 10
