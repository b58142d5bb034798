import sys

import numpy as np

from gmd_model import channels, packet
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import ILL_SHIFT_RESET, ILL_SHIFT_W, MODE_DRSD, P_FRAC

SHIFTS = range(1 << ILL_SHIFT_W)
SNRS_DB = (10, 15, 20, 25, 30, 35)
CHANNELS = {"iid": 0.0, "rho 0.7": 0.7}
GRID_SC = 250
CORNER_SC = 32
NEAR = 1e-3  # float64 verdicts this close to the threshold are not compared


# CHANNELS
def duplicated(h):
    h[:, :, 1] = h[:, :, 0]


def paired(h):
    half = h.shape[2] // 2
    h[:, :, half:] = h[:, :, :half]


def dependent(h):
    h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]


# (name, build, antennas, streams, mode, change, flagged on every subcarrier at the reset value)
# A dependency spread evenly over four streams drives 1 + SINR of each toward 4 from below, so in
# MMSE mode it sits on the threshold of ILL_SHIFT 2 and is only measured.
CORNERS = [
    ("duplicated columns", LARGE, 8, 8, 0, duplicated, True),
    ("duplicated columns", SMALL, 4, 4, 0, duplicated, True),
    ("duplicated columns", SMALL, 4, 4, MODE_DRSD, duplicated, True),
    ("pairs of equal columns", LARGE, 8, 8, 0, paired, True),
    ("h3 = h0 + h1 - h2", LARGE, 8, 4, 0, dependent, False),
    ("h3 = h0 + h1 - h2", SMALL, 4, 4, 0, dependent, False),
    ("h3 = h0 + h1 - h2", SMALL, 4, 4, MODE_DRSD, dependent, True),
]


def preprocess(name, build, num_rx, num_streams, h=None, snr_db=60.0, rho=0.0, mode=0, quiet=False,
               ill_shift=ILL_SHIFT_RESET):
    link = channels.make_link(name, num_rx, num_streams, 1, h.shape[0] if h is not None else GRID_SC, 1,
                              snr_db, rho=rho, h=h)
    desc = Descriptor(pkt_id=1, num_streams=num_streams, num_rx=num_rx, qam=[1] * num_streams,
                      num_sc=link.num_sc, num_sym=1, mode=mode, counter_hyp=int(mode == MODE_DRSD))
    noise = np.zeros_like(link.noise_port) if quiet else link.noise_port
    return packet.preprocess(desc, noise, link.h_port, build, ill_shift=ill_shift)


# FLAGS AT EVERY SHIFT
def mmse_flags(pre, num_streams):
    """Flags (shift, sc) at every ILL_SHIFT from one preprocessing run: a clamp or an enhanced stream."""
    level = pre.post["level"][:, :num_streams].max(axis=1)
    clamped = pre.inverter["clamped"].astype(bool)
    return np.array([clamped | (level >= s) for s in SHIFTS])


def float_verdicts(pre, num_streams):
    """Flags (shift, sc) from float64 P_kk [P^-1]_kk on the Gram matrix, -1 when too close."""
    p = (pre.gram[..., 0] + 1j * pre.gram[..., 1])[:, :num_streams, :num_streams] / 2.0**P_FRAC
    enhancement = np.real(np.diagonal(p, axis1=-2, axis2=-1) * np.diagonal(np.linalg.inv(p), axis1=-2, axis2=-1))
    verdicts = []
    for s in SHIFTS:
        ratio = enhancement.max(axis=1) / 2.0**s
        verdicts.append(np.where(np.abs(ratio - 1) < NEAR, -1, (ratio >= 1).astype(int)))
    return np.array(verdicts)


def grid_point(num_streams, channel, snr_db):
    build = LARGE if num_streams == 8 else SMALL
    name = f"ill grid {num_streams} {channel} {snr_db} dB"
    pre = preprocess(name, build, num_streams, num_streams, snr_db=snr_db, rho=CHANNELS[channel])
    flags = mmse_flags(pre, num_streams)
    return {"streams": num_streams, "channel": channel, "snr_db": snr_db, "counts": flags.sum(axis=1),
            "flags": flags, "float": float_verdicts(pre, num_streams), "stored": pre.ill}


def corner(index, quiet):
    name, build, num_rx, num_streams, mode, change, required = CORNERS[index]
    rng = channels.generator(f"ill corner {name}")
    h = channels.channel_matrices(rng, CORNER_SC, num_rx, num_streams)
    change(h)
    label = f"ill corner {name} {num_rx}x{num_streams} {mode} {quiet}"
    if mode == MODE_DRSD:
        runs = [preprocess(label, build, num_rx, num_streams, h=h, mode=mode, quiet=quiet, ill_shift=s)
                for s in SHIFTS]
        counts = np.array([run.ill.sum() for run in runs])
    else:
        pre = preprocess(label, build, num_rx, num_streams, h=h, quiet=quiet)
        counts = mmse_flags(pre, num_streams).sum(axis=1)
    return {"name": name, "size": f"{num_rx}x{num_streams}", "mode": "DRSD" if mode else "MMSE",
            "noise": "at the floor" if quiet else "60 dB", "counts": counts, "required": required}


def largest_flagging_shift(corners):
    """The largest ILL_SHIFT that flags every subcarrier of every required corner channel."""
    for s in reversed(SHIFTS):
        if all(result["counts"][s] == CORNER_SC for result in corners if result["required"]):
            return s
    return None


def main():
    corners = [corner(index, quiet) for index in range(len(CORNERS)) for quiet in (True, False)]
    print(f"corner channels, {CORNER_SC} subcarriers, flagged at ILL_SHIFT " + " ".join(map(str, SHIFTS)))
    for result in corners:
        print(f"  {result['name']:24} {result['size']:4} {result['mode']} noise {result['noise']:13}"
              + "".join(f"{count:4}" for count in result["counts"]) + ("" if result["required"] else "  measured only"))
    print(f"largest ILL_SHIFT that flags every subcarrier of the required corners: {largest_flagging_shift(corners)}")
    print(f"accuracy grid, {GRID_SC} subcarriers, flagged at ILL_SHIFT " + " ".join(map(str, SHIFTS)))
    for streams in (8, 4):
        for channel in CHANNELS:
            for snr in SNRS_DB:
                result = grid_point(streams, channel, snr)
                print(f"  {streams}x{streams} {channel:8} {snr:3} dB"
                      + "".join(f"{count:4}" for count in result["counts"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
