import numpy as np
import pytest

from gmd_model import channels, drsd, packet
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import ILL_SHIFT_RESET, MODE_DRSD, MODE_MMSE, P_FRAC

GRID = 8  # levels per axis at 64-QAM
NEAREST = drsd.CUT_SET
MAX_CANDS = 18


# RANK STAIRCASES
def staircases(total=NEAREST, width=GRID, rows=GRID):
    """Row lengths, longest first, of every down-closed set of total cells in the rank grid."""
    def parts(left, largest, count):
        if left == 0:
            yield ()
            return
        if count == 0:
            return
        for size in range(min(left, largest), 0, -1):
            for rest in parts(left - size, size, count - 1):
                yield (size,) + rest
    return list(parts(total, width, rows))


def gray_labels():
    return [index ^ (index >> 1) for index in range(GRID)]


def shared_bits(levels):
    """Label bits (of 3) shared by every level index in levels."""
    labels = [gray_labels()[index] for index in levels]
    return [bit for bit in range(3) if len({(label >> bit) & 1 for label in labels}) == 1]


def test_staircases_are_the_partitions_of_sixteen():
    shapes = staircases()
    assert len(shapes) == len(set(shapes))
    assert all(sum(shape) == NEAREST and len(shape) <= GRID and shape[0] <= GRID
               for shape in shapes)
    assert (8, 8) in shapes and (4, 4, 4, 4) in shapes and (2,) * 8 in shapes


def test_every_staircase_leaves_at_most_two_counter_hypotheses():
    # The member levels of an axis are the nearest ones, a window of consecutive levels as long
    # as the staircase's rows (I) or its longest row (Q), anywhere on the axis.
    worst = 0
    cases = 0
    for shape in staircases():
        rows, columns = len(shape), shape[0]
        for start_i in range(GRID - rows + 1):
            for start_q in range(GRID - columns + 1):
                fixed = (len(shared_bits(range(start_i, start_i + rows)))
                         + len(shared_bits(range(start_q, start_q + columns))))
                worst = max(worst, fixed)
                cases += 1
                assert NEAREST + fixed <= MAX_CANDS, (shape, start_i, start_q)
    assert cases > 100
    assert worst == 2, "the bound is never reached, so the sweep misses the edge cells"


def axis_ranks(z, g):
    """Distance rank of each level index on one axis, ties to the lower level."""
    levels = drsd.axis_levels(3)
    order = sorted(range(GRID), key=lambda index: (abs(z - g * levels[index]), index))
    ranks = [0] * GRID
    for rank, index in enumerate(order):
        ranks[index] = rank
    return ranks


def grid_positions(step=1, reach=80):
    """z_3 on a grid of g_3 = 8 per level step of 2, with every tie line of the key on it."""
    values = range(-reach, reach + 1, step)
    return [(z_re, z_im) for z_re in values for z_im in values]


def test_model_candidates_on_every_reached_staircase():
    g3 = 8
    levels = drsd.axis_levels(3)
    reached = set()
    largest = 0
    for z3 in grid_positions():
        cands = drsd.candidates(z3, g3, 3, 1)
        largest = max(largest, len(cands))
        assert len(cands) <= MAX_CANDS, (z3, len(cands))
        assert len(set(cands)) == len(cands), f"{z3}: a point is listed twice"

        # The 16 nearest form a staircase in the rank grid
        rank_i, rank_q = axis_ranks(z3[0], g3), axis_ranks(z3[1], g3)
        cells = {(rank_i[levels.index(a_i)], rank_q[levels.index(a_q)])
                 for a_i, a_q in cands[:NEAREST]}
        for p, q in cells:
            assert all((p2, q2) in cells for p2 in range(p + 1) for q2 in range(q + 1)), z3
        shape = tuple(sorted((sum(1 for p, _ in cells if p == row)
                              for row in range(GRID)), reverse=True))
        reached.add(tuple(size for size in shape if size))

        # Counter-hypotheses oppose the bits shared by the 16
        table = np.array([drsd.point_bits(point, 3) for point in cands])
        fixed = np.all(table[:NEAREST] == table[0], axis=0)
        extra = table[NEAREST:]
        assert len(extra) <= np.count_nonzero(fixed), z3
        assert all(np.any((row != table[0]) & fixed) for row in extra), z3
        for bit in np.flatnonzero(fixed):
            assert np.any(extra[:, bit] != table[0][bit]), f"{z3}: bit {bit} has no counter-hypothesis"
    assert reached <= set(staircases())
    assert largest == MAX_CANDS
    assert len(reached) >= 25, f"only {len(reached)} staircases reached"


# ILL-CONDITIONING FLAG
FLAG_POINTS = [(streams, rho, snr) for streams in (2, 3, 4) for rho in (0.0, 0.7)
               for snr in (10.0, 20.0, 30.0)]
FLAG_MARGIN = 0.1  # subcarriers this close to a threshold are left out


def flag_packets(build, streams, rho, snr, ill_shift=ILL_SHIFT_RESET):
    link = channels.make_link(f"flag rule {streams} {rho} {snr}", build.num_rx, streams,
                              [1, 2, 3, 2][:streams], 64, 1, snr, rho=rho)
    found = {}
    for mode in (MODE_MMSE, MODE_DRSD):
        desc = Descriptor(pkt_id=mode, num_streams=streams, num_rx=build.num_rx,
                          qam=list(link.qam), num_sc=64, num_sym=1, llr_scale=16, mode=mode,
                          counter_hyp=1)
        found[mode] = packet.preprocess(desc, link.noise_port, link.h_port, build, ill_shift=ill_shift)
    return found


def float_flag_margin(p, lam, lam_d, streams, ill_shift):
    """Distance of the flag rule from its thresholds, negative when flagged.

    The noise enhancement P_kk [P^-1]_kk against 2^ILL_SHIFT, and in DRSD mode lambda_D
    against lambda x 2^ILL_SHIFT, each as a ratio, in float64 from the model's P.
    """
    matrix = (p[:streams, :streams, 0] + 1j * p[:streams, :streams, 1]) / 2.0**P_FRAC
    lam = lam / 2.0**P_FRAC
    enhancement = np.real(np.diag(matrix) * np.diag(np.linalg.inv(matrix)))
    margins = [2.0**ill_shift / np.max(enhancement) - 1.0]
    if lam_d is not None:
        margins.append(lam * 2.0**ill_shift / (lam_d / 2.0**P_FRAC) - 1.0)
    return min(margins)


@pytest.mark.parametrize("build", [SMALL, LARGE], ids=["small", "large"])
def test_mmse_and_drsd_flags_agree_without_the_floor(build):
    compared = 0
    differ = []
    for streams, rho, snr in FLAG_POINTS:
        pre = flag_packets(build, streams, rho, snr)
        lam = pre[MODE_DRSD].ingest["lambda"]
        free = np.array([int(chol["lambda_d"]) == int(value)
                         for chol, value in zip(pre[MODE_DRSD].chol, lam)])
        compared += int(np.count_nonzero(free))
        unequal = free & (pre[MODE_MMSE].ill.astype(bool) != pre[MODE_DRSD].ill.astype(bool))
        if unequal.any():
            differ.append(f"{streams} streams rho {rho} {snr} dB: {np.count_nonzero(unequal)}")
    assert compared >= 1000, f"{compared} subcarriers compared"
    assert not differ, "; ".join(differ)


@pytest.mark.parametrize("ill_shift", [ILL_SHIFT_RESET, 4], ids=["reset", "shift4"])
@pytest.mark.parametrize("mode", [
    MODE_MMSE, MODE_DRSD],
    ids=["mmse", "drsd"])
def test_flag_follows_the_enhancement_rule(mode, ill_shift):
    compared = 0
    flagged = 0
    wrong = []
    for streams, rho, snr in FLAG_POINTS:
        pre = flag_packets(SMALL, streams, rho, snr, ill_shift)[mode]
        lam = pre.ingest["lambda"]
        for sc in range(len(pre.ill)):
            lam_d = int(pre.chol[sc]["lambda_d"]) if mode == MODE_DRSD else None
            margin = float_flag_margin(pre.gram[sc], int(lam[sc]), lam_d, streams, ill_shift)
            if abs(margin) < FLAG_MARGIN:
                continue
            compared += 1
            flagged += int(margin < 0)
            if bool(pre.ill[sc]) != (margin < 0):
                wrong.append((streams, rho, snr, sc, int(pre.ill[sc]), round(margin, 3)))
    print(f"RESULT: ILL_SHIFT {ill_shift}: {compared} subcarriers compared, {flagged} of them flagged by float64")
    assert compared >= 1000, f"{compared} subcarriers compared"
    assert not wrong, f"{len(wrong)} of {compared} flags off the rule, first {wrong[:3]}"
