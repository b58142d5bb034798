import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top import packets
from top.env import never
from top.packets import LARGE, MODE_DRSD, MODE_MMSE, SMALL, gmd_model, make_packet
from top.test_drsd import DRSD_MAX_STREAMS, budget, column_channel
from top.test_drsd_corners import (completion_and_count_problems, flag_pairs, read_completions,
                                   seen_flags)
from top.test_top import build_of, normal_completion, run_build, start

channels = gmd_model.channels
formats = gmd_model.formats
model_packet = gmd_model.packet

# CONFIG.ILL_SHIFT as the register map gives it
ILL_SHIFT_RESET = 10
ILL_SHIFT_MAX = 15

PACKET_SC = 24
PACKET_SYM = 2
GRID_SNR_DB = 10.0

# A float64 noise enhancement this close to 2^s, relative, may fall on either side bit-true
MARGIN = 1e-3

# The sweep puts subcarriers of cond(P) up to 2^20 near the threshold, where the inverse's
# diagonal is only good to about 2^-20 cond(P), the LDL^H core's own residual bound
CORE_RESIDUAL = 2.0**-20

# Threshold sweep: column 1 approaches column 0 from 2^0 to 2^-SWEEP_OCTAVES across the packet
SWEEP_SHIFTS = (ILL_SHIFT_MAX, 9)
SWEEP_SC = 48
SWEEP_OCTAVES = 10
SWEEP_SNR_DB = 60.0

# Mode equality on the flag_equality channels, at a threshold that flags part of the grid
EQUALITY_SHIFT = 2
EQUALITY_MIN_SHARE = 0.1

MMSE_QAM = [5, 1, 3, 4, 2, 5, 3, 1]
DRSD_QAM = [2, 3, 1, 3]


# STIMULUS
def streams_of(build, mode):
    return build.num_streams if mode == MODE_MMSE else min(DRSD_MAX_STREAMS, build.num_streams)


def qam_of(build, mode):
    return (MMSE_QAM if mode == MODE_MMSE else DRSD_QAM)[:streams_of(build, mode)]


def corner_packet(name, pkt_id, build, mode):
    """Noise beat at zero, with column 1 a copy of column 0 in MMSE mode and the last column
    a combination of the first three in DRSD mode."""
    def duplicated(h):
        h[:, :, 1] = h[:, :, 0]

    def combined(h):
        h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]

    change = duplicated if mode == MODE_MMSE else combined
    h = column_channel(name, build, PACKET_SC, streams_of(build, mode), change)
    return packets.packet_from_channel(name, pkt_id, build, h, np.zeros(build.num_rx),
                                       qam_of(build, mode), PACKET_SYM, mode=mode,
                                       counter_hyp=int(mode == MODE_DRSD))


def grid_packet(name, pkt_id, build, mode):
    return make_packet(name, pkt_id, build, num_streams=streams_of(build, mode),
                       qam=qam_of(build, mode), num_sc=PACKET_SC, num_sym=PACKET_SYM,
                       snr_db=GRID_SNR_DB, mode=mode, counter_hyp=int(mode == MODE_DRSD))


def sweep_packet(name, pkt_id, build, mode, shift):
    """Column 1 is column 0 plus a random column scaled down by 2^(-octaves x sc / (SC - 1)),
    so the noise enhancement spans several octaves around 2^shift."""
    streams = streams_of(build, mode)
    h = channels.channel_matrices(channels.generator(name), SWEEP_SC, build.num_rx, streams)
    lean = 2.0 ** -np.linspace(0.0, SWEEP_OCTAVES, SWEEP_SC)
    h[:, :, 1] = h[:, :, 0] + lean[:, None] * h[:, :, 1]
    link = channels.make_link(name, build.num_rx, streams, qam_of(build, mode), SWEEP_SC,
                              PACKET_SYM, SWEEP_SNR_DB, h=h)
    return packets.run_model(packets.Packet(pkt_id, link, build, ill_shift=shift, mode=mode,
                                            counter_hyp=int(mode == MODE_DRSD)))


# FLOAT64 REFERENCE
def gram_matrices(packet):
    """The model's P of the used streams in float64, (sc, streams, streams)."""
    pre = model_packet.preprocess(packet.descriptor(), packet.link.noise_port,
                                  packet.link.h_port, packet.build, packet.reg_floor,
                                  packet.ill_shift)
    streams = packet.num_streams
    gram = np.asarray(pre.gram, dtype=np.int64)[:, :streams, :streams]
    p = gram[..., 0].astype(np.float64) + 1j * gram[..., 1].astype(np.float64)
    return p / 2.0**formats.P_FRAC


def noise_enhancement(p):
    """float64 P_kk [P^-1]_kk (sc, streams)."""
    inverse = np.linalg.inv(p)
    return (np.real(np.diagonal(p, axis1=-2, axis2=-1))
            * np.real(np.diagonal(inverse, axis1=-2, axis2=-1)))


def float_flags(packet, conditioned=False):
    """Rule 1 in float64 per subcarrier, and the subcarriers too close to the threshold.

    The margin is MARGIN, or with conditioned set the larger of MARGIN and the core's residual
    bound times cond(P).
    """
    p = gram_matrices(packet)
    ratio = noise_enhancement(p) / 2.0**packet.ill_shift
    margin = np.full(packet.num_sc, MARGIN)
    if conditioned:
        margin = np.maximum(margin, CORE_RESIDUAL * np.linalg.cond(p))
    near = np.any(np.abs(ratio - 1.0) < margin[:, None], axis=1)
    return np.any(ratio >= 1.0, axis=1), near, ratio


# CHECKS
def flag_problems(env, packet, label, expected_count=None, conditioned=False):
    """Record flags against the model, and the model's flags against float64 rule 1."""
    problems = []
    seen = seen_flags(env, packet)
    model = np.asarray(packet.ill, dtype=bool)
    floated, near, ratio = float_flags(packet, conditioned)
    unequal = (floated != model) & ~near
    worst = np.max(ratio, axis=1)
    octaves = np.log2(worst) + packet.ill_shift
    env.log.info(f"RESULT: ill flag, {label}, ILL_SHIFT {packet.ill_shift}: "
                 f"{np.count_nonzero(seen)} of {packet.num_sc} subcarriers flagged in the "
                 f"records, {np.count_nonzero(model)} by the model, {np.count_nonzero(floated)} "
                 f"by float64 rule 1 ({np.count_nonzero(near)} within the margin), largest "
                 f"P_kk [P^-1]_kk per subcarrier from 2^{octaves.min():.1f} to "
                 f"2^{octaves.max():.1f}")
    if not np.array_equal(seen, model):
        sc = int(np.flatnonzero(seen != model)[0])
        problems.append(f"{label}: ill bits of {np.count_nonzero(seen != model)} subcarriers "
                        f"differ from the model, first subcarrier {sc} seen {int(seen[sc])}")
    if unequal.any():
        sc = int(np.flatnonzero(unequal)[0])
        problems.append(f"{label}: the model's flag differs from float64 rule 1 on "
                        f"{np.count_nonzero(unequal)} subcarriers, first {sc} model "
                        f"{int(model[sc])} float64 ratio to 2^s {worst[sc]:.6g}")
    if expected_count is not None and packet.ill_count != expected_count:
        problems.append(f"{label}: the model flags {packet.ill_count} of {packet.num_sc} "
                        f"subcarriers, the specification {expected_count}")
    return problems


def completion_problems(entry, packet, label):
    problems = []
    got = (entry["PKT_ID"], entry["OUTCOME"], entry["RECORDS"], entry["ERASURES"],
           entry["ILL_COUNT"])
    if got != normal_completion(packet):
        problems.append(f"{label}: completion {got}, expected {normal_completion(packet)}")
    if entry["ILL_COUNT"] != packet.ill_count:
        problems.append(f"{label}: ILL_COUNT {entry['ILL_COUNT']}, {packet.ill_count} flagged "
                        "subcarriers in the model")
    return problems


async def run_packet(env, packet, label):
    """Send one packet alone and return its completion entry and any problem found."""
    await env.submit(packet)
    await env.wait_records(budget([packet]))
    entries = await read_completions(env, 1)
    if len(entries) != 1:
        return None, [f"{label}: {len(entries)} completion entries, expected 1"]
    return entries[0], completion_problems(entries[0], packet, label)


async def reset_config(env):
    config = await env.read("CONFIG")
    header = env.map.reg("CONFIG").reset
    assert config == ILL_SHIFT_RESET, f"CONFIG reads {config:#x} after reset"
    assert header == ILL_SHIFT_RESET, f"the register header's CONFIG reset is {header:#x}"


async def corner_then_grid(dut, mode, seed, first_id):
    env = await start(dut, seed, poll=False)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    await reset_config(env)
    name = "mmse" if mode == MODE_MMSE else "drsd"
    corner = corner_packet(f"ill-corner-{name}", first_id, build, mode)
    grid = grid_packet(f"ill-grid-{name}", first_id + 1, build, mode)
    assert corner.ill_shift == grid.ill_shift == ILL_SHIFT_RESET
    failures = []

    # Corner channel
    await env.clear_status()
    assert not (await env.status())["ILL"], "STATUS.ILL set after a clear"
    label = f"{name} corner"
    entry, problems = await run_packet(env, corner, label)
    failures += problems
    failures += flag_problems(env, corner, label, expected_count=corner.num_sc)
    if not (await env.status())["ILL"]:
        failures.append(f"{label}: STATUS.ILL not set")

    # Clear ILL by writing one, then the grid packet
    await env.clear_status("ILL")
    if (await env.status())["ILL"]:
        failures.append("STATUS.ILL still set after writing one to it")
    label = f"{name} {GRID_SNR_DB:g} dB i.i.d."
    entry, problems = await run_packet(env, grid, label)
    failures += problems
    failures += flag_problems(env, grid, label, expected_count=0)
    if (await env.status())["ILL"]:
        failures.append(f"{label}: STATUS.ILL set")
    env.finish(*failures)


# RESET VALUE, CORNER AND GRID
@cocotb.test()
async def ill_flag_mmse(dut):
    await corner_then_grid(dut, MODE_MMSE, 61, 10)


@cocotb.test()
async def ill_flag_drsd(dut):
    await corner_then_grid(dut, MODE_DRSD, 62, 20)


# THRESHOLD SWEEP
@cocotb.test()
async def ill_threshold_sweep(dut):
    env = await start(dut, 63, poll=False)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    failures = []
    pkt_id = 30
    for mode in (MODE_MMSE, MODE_DRSD):
        name = "mmse" if mode == MODE_MMSE else "drsd"
        counts = []
        for shift in SWEEP_SHIFTS:
            packet = sweep_packet(f"ill-sweep-{name}", pkt_id, build, mode, shift)
            assert 0 < packet.ill_count < packet.num_sc, (
                f"{name} sweep at ILL_SHIFT {shift}: the model flags {packet.ill_count} of "
                f"{packet.num_sc}, so the packet does not split at the threshold")
            counts.append(packet.ill_count)
            await env.write("CONFIG", ILL_SHIFT=shift)
            label = f"{name} sweep"
            _, problems = await run_packet(env, packet, label)
            failures += problems
            failures += flag_problems(env, packet, label, conditioned=True)
            pkt_id += 1
        assert len(set(counts)) == len(counts), f"{name} sweep: equal counts {counts}"
    env.finish(*failures)


# MODE EQUALITY
def equal_flag_region(packet):
    """Subcarriers of a DRSD packet where lambda_D = lambda and no Cholesky pivot was clamped."""
    pre = model_packet.preprocess(packet.descriptor(), packet.link.noise_port,
                                  packet.link.h_port, packet.build, packet.reg_floor,
                                  packet.ill_shift)
    return np.array([int(chol["lambda_d"]) == int(lam) and not chol["clamped"]
                     for chol, lam in zip(pre.chol, pre.ingest["lambda"])], dtype=bool)


@cocotb.test()
async def ill_flag_equality_low_shift(dut):
    env = await start(dut, 65)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    pairs = flag_pairs(build)
    for _, linear, dimension in pairs:
        for packet in (linear, dimension):
            packet.ill_shift = EQUALITY_SHIFT
            packets.run_model(packet)

    # ILL_SHIFT is taken when a packet starts, so it is written before any push
    await env.write("CONFIG", ILL_SHIFT=EQUALITY_SHIFT)
    packet_list = [packet for _, linear, dimension in pairs for packet in (linear, dimension)]
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    compared = flagged = 0
    failures = []
    for label, linear, dimension in pairs:
        region = equal_flag_region(dimension)
        mmse_flags = seen_flags(env, linear)
        drsd_flags = seen_flags(env, dimension)
        unequal = region & (mmse_flags != drsd_flags)
        compared += int(np.count_nonzero(region))
        flagged += int(np.count_nonzero(region & mmse_flags))
        if unequal.any():
            sc = int(np.flatnonzero(unequal)[0])
            failures.append(f"{label}: {np.count_nonzero(unequal)} subcarriers with unequal "
                            f"flags, first {sc} MMSE {int(mmse_flags[sc])} DRSD "
                            f"{int(drsd_flags[sc])}")
    env.log.info(f"RESULT: flag equality at ILL_SHIFT {EQUALITY_SHIFT}: {compared} subcarriers "
                 f"compared, {flagged} of them flagged, {len(failures)} points with unequal "
                 "flags")
    if not EQUALITY_MIN_SHARE * compared <= flagged <= (1 - EQUALITY_MIN_SHARE) * compared:
        failures.append(f"{flagged} of {compared} compared subcarriers flagged, so equality "
                        "says little")
    failures += await completion_and_count_problems(env, packet_list)
    env.finish(*failures)


# REGISTER FIELD
@cocotb.test()
async def ill_shift_register(dut):
    env = await start(dut, 64, poll=False)
    await reset_config(env)
    field = env.map.field("CONFIG", "ILL_SHIFT")
    assert (field.shift, field.width) == (0, 4), f"CONFIG.ILL_SHIFT in the header: {field}"
    failures = []
    for written, expected in ((ILL_SHIFT_MAX, ILL_SHIFT_MAX), (0, 0), (0xFFFFFFFF, 0xF),
                              (0xFFFFFFF0, 0), (0x10 | 9, 9), (8, 8)):
        await env.write("CONFIG", written)
        value = await env.read("CONFIG")
        if value != expected:
            failures.append(f"CONFIG written {written:#x} reads {value:#x}, expected "
                            f"{expected:#x}")
    env.finish(*failures)


# RUNNERS
@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_ill_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_ill")


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_ill_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_ill")
