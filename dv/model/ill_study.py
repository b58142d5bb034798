import sys

import numpy as np

from gmd_model import channels, packet
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import ILL_SHIFT_RESET, ILL_SHIFT_W, MODE_DRSD, MODE_MMSE, P_FRAC

SHIFTS = np.arange(1 << ILL_SHIFT_W)
SNRS_DB = (10, 15, 20, 25, 30, 35)
CHANNELS = {"iid": 0.0, "rho 0.7": 0.7}
SHAPES = ((8, 8), (4, 4), (8, 4))  # antennas, streams
GRID_SC = 300
CORNER_SC = 32
NEAR = 2.0**-6  # float64 noise enhancements this close to 2^s, relative, are not compared
IID_LIMIT = 0.01  # largest share flagged on the i.i.d. grid at 35 dB


# CHANNELS
def duplicated(h, rng):
    h[:, :, 1] = h[:, :, 0]


def half_duplicated(h, rng):
    half = h.shape[2] // 2
    h[:, :, half:] = h[:, :, :half]


def dependent(h, rng):
    h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]


def rank_half(h, rng):
    """H = A B of rank S / 2 with unit-power entries."""
    count, num_rx, num_streams = h.shape
    rank = num_streams // 2
    left = channels.complex_normal(rng, (count, num_rx, rank))
    right = channels.complex_normal(rng, (count, rank, num_streams))
    h[:] = left @ right / np.sqrt(rank)


# (name, antennas, streams, change)
CORNERS = [
    ("h1 = h0", 8, 8, duplicated),
    ("h1 = h0", 4, 4, duplicated),
    ("h4 to h7 = h0 to h3", 8, 8, half_duplicated),
    ("h3 = h0 + h1 - h2", 4, 4, dependent),
    ("h3 = h0 + h1 - h2", 8, 4, dependent),
    ("rank S / 2", 8, 8, rank_half),
    ("rank S / 2", 4, 4, rank_half),
    ("rank S / 2", 8, 4, rank_half),
]


def build_of(num_rx, num_streams):
    return LARGE if max(num_rx, num_streams) > 4 else SMALL


def modes_of(num_streams):
    return (MODE_MMSE, MODE_DRSD) if num_streams <= 4 else (MODE_MMSE,)


def preprocess(name, num_rx, num_streams, num_sc, snr_db, rho=0.0, h=None, mode=MODE_MMSE, quiet=False):
    link = channels.make_link(name, num_rx, num_streams, 1, num_sc, 1, snr_db, rho=rho, h=h)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=num_rx, qam=[1] * num_streams,
                      num_sc=num_sc, num_sym=1, mode=mode, counter_hyp=int(mode == MODE_DRSD))
    noise = np.zeros_like(link.noise_port) if quiet else link.noise_port
    return packet.preprocess(desc, noise, link.h_port, build_of(num_rx, num_streams))


# FLAGS AT EVERY SHIFT
def flags(pre, num_streams, mode):
    """Bit-true flags (shift, sc) at every ILL_SHIFT from one preprocessing run, and rule 1 alone."""
    level = pre.post["level"][:, :num_streams].max(axis=1)
    rule1 = level[None, :] >= SHIFTS[:, None]
    other = np.broadcast_to(pre.inverter["clamped"].astype(bool), rule1.shape)
    if mode == MODE_DRSD:
        lam = pre.ingest["lambda"].astype(object)
        lambda_d = np.array([chol["lambda_d"] for chol in pre.chol], dtype=object)
        clamped = np.array([chol["clamped"] for chol in pre.chol], dtype=bool)
        floor = np.array([[int(d) > int(value) << int(s) for d, value in zip(lambda_d, lam)] for s in SHIFTS])
        other = other | clamped[None, :] | floor
    return rule1 | other, rule1


def enhancements(pre, num_streams):
    """Float64 P_kk [P^-1]_kk on the model's Gram matrix and the bit-true Q_k m_k 2^(x_k - 52), (sc, S)."""
    p = (pre.gram[..., 0] + 1j * pre.gram[..., 1])[:, :num_streams, :num_streams] / 2.0**P_FRAC
    exact = np.real(np.diagonal(p, axis1=-2, axis2=-1) * np.diagonal(np.linalg.inv(p), axis1=-2, axis2=-1))
    q = np.diagonal(pre.gram[..., 0], axis1=-2, axis2=-1)[:, :num_streams].astype(np.float64)
    mant = pre.inverter["diag_mant"][:, :num_streams].astype(np.float64)
    exp = pre.inverter["diag_exp"][:, :num_streams].astype(np.float64)
    return exact, q * mant * 2.0 ** (exp - 52)


def float_verdicts(exact):
    """Rule 1 in float64 (shift, sc): 1 flagged, 0 not, -1 when no stream is clearly above 2^s and one is within NEAR."""
    ratio = exact[None, :, :] / 2.0 ** SHIFTS[:, None, None]
    above = np.any(ratio >= 1 + NEAR, axis=-1)
    near = np.any(np.abs(ratio - 1) < NEAR, axis=-1)
    return np.where(above, 1, np.where(near, -1, 0))


def summary(pre, num_streams, mode, **labels):
    flagged, rule1 = flags(pre, num_streams, mode)
    exact, fixed = enhancements(pre, num_streams)
    verdicts = float_verdicts(exact)
    decided = verdicts >= 0
    used = fixed > 0
    error = np.abs(fixed[used] / exact[used] - 1)
    return dict(labels, mode="DRSD" if mode == MODE_DRSD else "MMSE", subcarriers=flagged.shape[1],
                counts=flagged.sum(axis=1), rule1=rule1.sum(axis=1), float_counts=(verdicts == 1).sum(axis=1),
                near=(~decided).sum(axis=1), disagree=(decided & (rule1 != (verdicts == 1))).sum(axis=1),
                flags=flagged, stored=pre.ill.astype(bool), worst_error=float(error.max()) if error.size else 0.0,
                smallest=float(np.log2(exact.max(axis=1).min())), largest=float(np.log2(exact.max())),
                floor_free=np.array([chol["lambda_d"] == lam and not chol["clamped"]
                                     for chol, lam in zip(pre.chol, pre.ingest["lambda"])])
                if mode == MODE_DRSD else None)


# STUDY POINTS
def corner(index, quiet, mode):
    name, num_rx, num_streams, change = CORNERS[index]
    rng = channels.generator(f"ill corner {name} {num_rx}x{num_streams}")
    h = channels.channel_matrices(rng, CORNER_SC, num_rx, num_streams)
    change(h, rng)
    pre = preprocess(f"ill corner {name} {num_rx}x{num_streams} {quiet}", num_rx, num_streams, CORNER_SC,
                     60.0, h=h, mode=mode, quiet=quiet)
    return summary(pre, num_streams, mode, name=name, size=f"{num_rx}x{num_streams}",
                   noise="at the floor" if quiet else "60 dB")


def all_corners():
    return [corner(index, quiet, mode) for index, (_, _, streams, _) in enumerate(CORNERS)
            for mode in modes_of(streams) for quiet in (True, False)]


def grid_point(num_rx, num_streams, channel, snr_db, mode=MODE_MMSE):
    name = f"ill grid {num_rx}x{num_streams} {channel} {snr_db} dB"
    pre = preprocess(name, num_rx, num_streams, GRID_SC, snr_db, rho=CHANNELS[channel], mode=mode)
    return summary(pre, num_streams, mode, size=f"{num_rx}x{num_streams}", channel=channel, snr_db=snr_db)


def full_grid():
    return [grid_point(num_rx, num_streams, channel, snr) for num_rx, num_streams in SHAPES
            for channel in CHANNELS for snr in SNRS_DB]


# CHOICE OF THE RESET VALUE
def flagging_range(corners, grid):
    """ILL_SHIFT values that flag every corner subcarrier and no subcarrier of the i.i.d. grid at 10 dB."""
    quiet_grid = [point for point in grid if point["channel"] == "iid" and point["snr_db"] == 10]
    return [int(s) for s in SHIFTS if all(result["counts"][s] == result["subcarriers"] for result in corners)
            and all(point["counts"][s] == 0 for point in quiet_grid)]


def within_limit(grid, shifts):
    """Values of shifts that flag at most IID_LIMIT of the i.i.d. grid at 35 dB in every shape."""
    busy = [point for point in grid if point["channel"] == "iid" and point["snr_db"] == 35]
    return [s for s in shifts if all(point["counts"][s] <= IID_LIMIT * point["subcarriers"] for point in busy)]


# REPORT
def row(counts):
    return "".join(f"{int(count):5}" for count in counts)


def main():
    header = " " * 44 + row(SHIFTS)
    corners = all_corners()
    print(f"corner channels, {CORNER_SC} subcarriers, flagged at ILL_SHIFT 0 to {SHIFTS[-1]}, "
          "log2 of the smallest float64 noise enhancement of a subcarrier")
    print(header)
    for result in corners:
        print(f"  {result['name']:20} {result['size']:4} {result['mode']} {result['noise']:13}" + row(result["counts"])
              + f"  {result['smallest']:5.1f}")
    grid = full_grid()
    print(f"accuracy grid, MMSE, {GRID_SC} subcarriers, flagged at ILL_SHIFT 0 to {SHIFTS[-1]}, "
          "log2 of the largest float64 noise enhancement")
    print(header)
    for point in grid:
        print(f"  {point['size']:4} {point['channel']:8} {point['snr_db']:3} dB" + " " * 22 + row(point["counts"])
              + f"  {point['largest']:5.1f}")

    results = corners + grid
    compared = sum(int(result["subcarriers"] * len(SHIFTS) - result["near"].sum()) for result in results)
    print(f"float64 rule 1 against bit-true rule 1: {compared} verdicts compared, "
          f"{sum(int(result['disagree'].sum()) for result in results)} disagree, "
          f"{sum(int(result['near'].sum()) for result in results)} within {NEAR:.2g} of 2^s, "
          f"largest relative error of the bit-true enhancement {max(r['worst_error'] for r in grid):.2g} on the grid "
          f"and {max(r['worst_error'] for r in corners):.2g} on the corners")
    print("  within the margin at ILL_SHIFT 0 to 15:" + row(sum(result["near"] for result in results)))
    shifts = flagging_range(corners, grid)
    print(f"ILL_SHIFT flagging every corner subcarrier and none of the i.i.d. grid at 10 dB: {shifts}")
    print(f"of those, flagging at most {IID_LIMIT:.0%} of the i.i.d. grid at 35 dB: {within_limit(grid, shifts)}")
    print(f"reset value {ILL_SHIFT_RESET}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
