import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from top import packets
from top.env import never
from top.packets import (LARGE, MODE_DRSD, MODE_MMSE, SMALL, gmd_model, make_packet,
                         packet_from_channel)
from top.test_drsd import DRSD_MAX_STREAMS, arrival, budget, column_channel, dr16_bits
from top.test_top import build_of, normal_completion, run_build, start

channels = gmd_model.channels
formats = gmd_model.formats
model_packet = gmd_model.packet

CONFIDENT = 2.0  # natural-log LLR magnitude of the sign checks

# Flag equality, MMSE and DRSD packets on the same channels
FLAG_STREAMS = (2, 3, 4)
FLAG_RHO = (0.0, 0.7)
FLAG_SNR_DB = (10, 20, 30)
FLAG_SC = 64
FLAG_MIN_COMPARED = 1000

# DR-16 family, REG_FLOOR (U2.30) against ||delta||^2 / lambda
DR16_FLOORS = (0x1200, 0x1800, 0x2400, 0x3000, 0x3C00)
DR16_RATIOS = (4, 10, 20, 40, 100, 400)
DR16_SC = 16
DR16_SYM = 8
DR16_MIN_CHECKED = 5000

# One dominant antenna, raised 8 times with the others lowered by the strength
ONE_ANTENNA_STRENGTHS = (8.0, 16.0)
ONE_ANTENNA_SNR_DB = (30.0, 35.0)
ONE_ANTENNA_SC = 32
ONE_ANTENNA_SYM = 8
ONE_ANTENNA_MIN_CHECKED = 10000

ZERO_EVERY = 3  # every third subcarrier has an all-zero channel


class RuleNotMet(Exception):
    """A rule of the specification that today's RTL is known to break.

    Bit-exactness against the model and the completions still fail with AssertionError,
    so a marked test passes only when this rule alone fails.
    """


# HELPERS
def model_lambdas(packet):
    """lambda and the DRSD floor lambda_D of every subcarrier, in the P format."""
    pre = model_packet.preprocess(packet.descriptor(), packet.link.noise_port, packet.link.h_port,
                                  packet.build, packet.reg_floor, packet.ill_shift)
    lam = np.array([int(value) for value in pre.ingest["lambda"]], dtype=object)
    if packet.mode != MODE_DRSD:
        return lam, lam.copy()
    return lam, np.array([int(chol["lambda_d"]) for chol in pre.chol], dtype=object)


def floor_free(packet):
    lam, lam_d = model_lambdas(packet)
    return np.array([a == b for a, b in zip(lam, lam_d)], dtype=bool)


def floor_active(packet):
    lam, lam_d = model_lambdas(packet)
    return np.array([b > a for a, b in zip(lam, lam_d)], dtype=bool)


def seen_flags(env, packet):
    """ill bit per subcarrier from the packet's kept records, which must agree across symbols."""
    flags = np.zeros(packet.num_sc, dtype=np.int64)
    seen = np.zeros(packet.num_sc, dtype=np.int64)
    for record in env.scoreboard.kept.get(packet.pkt_id, []):
        flags[record.sc] += record.ill
        seen[record.sc] += 1
    assert np.all(seen == packet.num_sym), f"packet {packet.pkt_id}: records per subcarrier {seen}"
    assert np.all((flags == 0) | (flags == seen)), f"packet {packet.pkt_id}: ill differs by symbol"
    return flags > 0


async def read_completions(env, count):
    """Completion entries as read by the poller, once count of them are in."""
    for _ in range(200):
        await env.completions()
        if len(env.completed) >= count:
            break
        await ClockCycles(env.dut.clk, 50)
    entries = list(env.completed)
    env.completed.clear()
    return entries


async def completion_and_count_problems(env, packet_list):
    """Completions against the model, and ILL_COUNT against the flags seen in the records."""
    entries = await read_completions(env, len(packet_list))
    got = [(e["PKT_ID"], e["OUTCOME"], e["RECORDS"], e["ERASURES"], e["ILL_COUNT"])
           for e in entries]
    expected = [normal_completion(p) for p in packet_list]
    problems = [] if got == expected else [f"completions {got}, expected {expected}"]
    for packet, entry in zip(packet_list, entries):
        counted = int(np.count_nonzero(seen_flags(env, packet)))
        if entry["ILL_COUNT"] != counted:
            problems.append(f"packet {packet.pkt_id}: ILL_COUNT {entry['ILL_COUNT']}, "
                            f"{counted} flagged subcarriers in its records")
    return problems


def wrong_signs(rtl, reference, llr_scale, checked):
    """Confident bits among checked, and those whose RTL LLR has the opposite sign."""
    confident = checked & (np.abs(reference * llr_scale / 2.0**formats.LLR_SCALE_FRAC)
                           > CONFIDENT)
    wrong = confident & (np.sign(rtl) == -np.sign(reference))
    return confident, wrong


def first_case(label, packet, rtl, reference, wrong):
    sym, sc, bit = np.argwhere(wrong)[0]
    return (f"{label}: packet {packet.pkt_id} symbol {sym} subcarrier {sc} bit {bit}: RTL "
            f"{rtl[sym, sc, bit]}, float {reference[sym, sc, bit]:.2f}")


# FLAG EQUALITY
def flag_pairs(build):
    """(label, MMSE packet, DRSD twin) on the same channels and vectors."""
    pairs = []
    pkt_id = 0
    for streams in FLAG_STREAMS:
        for rho in FLAG_RHO:
            for snr in FLAG_SNR_DB:
                label = f"{streams} streams rho {rho} {snr} dB"
                linear = make_packet(f"flag-{streams}-{rho}-{snr}", pkt_id, build,
                                     num_streams=streams, qam=[1, 2, 3, 2][:streams],
                                     num_sc=FLAG_SC, num_sym=1, snr_db=float(snr), rho=rho)
                pairs.append((label, linear,
                              packets.twin(linear, pkt_id + 1, MODE_DRSD, counter_hyp=1)))
                pkt_id += 2

    def dependent(h):
        h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]

    def duplicated(h):
        h[:, :, 1] = h[:, :, 0]

    def one_antenna(h):
        h[:, 1:, :] *= 1e-3

    # Noise at 40 dB, where the floor rarely binds
    noise = np.full(build.num_rx, 1e-4)
    for label, change, peak in (("rank 3 of 4", dependent, 0.9),
                                ("duplicated columns", duplicated, 0.9),
                                ("one antenna", one_antenna, 1.0)):
        h = column_channel(f"flag-{label}", build, 32, DRSD_MAX_STREAMS, change)
        linear = packet_from_channel(f"flag-{label}", pkt_id, build, h, noise, [2, 1, 3, 2], 1,
                                     peak=peak)
        pairs.append((label, linear, packets.twin(linear, pkt_id + 1, MODE_DRSD, counter_hyp=1)))
        pkt_id += 2
    return pairs


@cocotb.test()
async def flag_equality(dut):
    """MMSE and DRSD packets of the same channels flag the same subcarriers where the floor does not bind."""
    env = await start(dut, 51)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    pairs = flag_pairs(build)
    packet_list = [packet for _, linear, dimension in pairs for packet in (linear, dimension)]
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    compared = 0
    differ = []
    for label, linear, dimension in pairs:
        free = floor_free(dimension)
        mmse_flags = seen_flags(env, linear)
        drsd_flags = seen_flags(env, dimension)
        unequal = free & (mmse_flags != drsd_flags)
        compared += int(np.count_nonzero(free))
        dut._log.info(f"RESULT: flags {label}: MMSE {np.count_nonzero(mmse_flags)}, DRSD "
                      f"{np.count_nonzero(drsd_flags)} of {linear.num_sc}, "
                      f"{np.count_nonzero(free)} without the floor, {np.count_nonzero(unequal)} "
                      "of them unequal")
        if unequal.any():
            sc = int(np.flatnonzero(unequal)[0])
            differ.append(f"{label}: {np.count_nonzero(unequal)} subcarriers, first {sc} MMSE "
                          f"{int(mmse_flags[sc])} DRSD {int(drsd_flags[sc])}")
    dut._log.info(f"RESULT: flag equality: {compared} subcarriers compared, "
                  f"{len(differ)} points with unequal flags")

    failures = []
    if compared < FLAG_MIN_COMPARED:
        failures.append(f"{compared} subcarriers compared, at least {FLAG_MIN_COMPARED} wanted")
    failures += await completion_and_count_problems(env, packet_list)
    env.finish(*failures)
    if differ:
        raise RuleNotMet("MMSE and DRSD flags differ without the floor: " + " | ".join(differ))


# DR-16 FAMILY
def dr16_family(name, num_sc, ratio, lam):
    """Two columns h1 = h0 + delta, delta orthogonal to h0, ||delta||^2 = ratio x lambda.

    As on the DR-16 channel, ||h0||^2 = 1 in the scaled system and the ports carry half of it,
    so the block exponent is 1.
    """
    rng = channels.generator(name)
    h = np.zeros((num_sc, 2, 2), dtype=np.complex128)
    for sc in range(num_sc):
        theta = rng.uniform(0.3, np.pi / 4)
        phase, turn = rng.uniform(0.0, 2 * np.pi, 2)
        h0 = np.array([np.cos(theta), np.sin(theta) * np.exp(1j * phase)])
        delta = np.array([-np.sin(theta), np.cos(theta) * np.exp(1j * phase)]) * np.exp(1j * turn)
        h[sc, :, 0] = h0
        h[sc, :, 1] = h0 + np.sqrt(ratio * lam) * delta
    return h / 2.0


@cocotb.test()
async def dr16_family_sweep(dut):
    """No confident wrong sign on an unflagged subcarrier across the DR-16 family, floor active."""
    env = await start(dut, 52)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True

    # REG_FLOOR is taken when a packet starts, so every floor runs alone
    groups = []
    pkt_id = 0
    for floor in DR16_FLOORS:
        lam = floor / 2.0**formats.FLOOR_FRAC
        group = []
        for ratio in DR16_RATIOS:
            channel = dr16_family(f"dr16-{floor}-{ratio}", DR16_SC, ratio, lam)
            link = packets.link_from_symbols(channel, dr16_bits(DR16_SC, DR16_SYM), [2, 2])
            packet = packets.run_model(packets.Packet(pkt_id, link, build, mode=MODE_DRSD,
                                                      counter_hyp=1, reg_floor=floor))
            assert np.all(packet.exponents == 1), f"block exponents {packet.exponents}"
            group.append((floor, ratio, packet))
            pkt_id += 1
        groups.append(group)

    failures = []
    for group in groups:
        await env.write("REG_FLOOR", group[0][0])
        packet_list = [packet for _, _, packet in group]
        for packet in packet_list:
            await env.submit(packet)
        await env.wait_records(budget(packet_list))
        failures += await completion_and_count_problems(env, packet_list)

    checked = {"float64 DRSD": 0, "float64 max-log": 0}
    broken = []
    for group in groups:
        for floor, ratio, packet in group:
            rtl = arrival(env, packet)
            quiet = floor_active(packet) & ~seen_flags(env, packet)
            region = np.broadcast_to(quiet[None, :, None], rtl.shape)
            line = (f"RESULT: DR-16 family REG_FLOOR {floor:#x} ||delta||^2 = {ratio} lambda: "
                    f"{np.count_nonzero(quiet)} of {packet.num_sc} subcarriers with the floor "
                    "active and no flag")
            for label, reference in (("float64 DRSD", packets.drsd_float_llrs(packet)),
                                     ("float64 max-log", packets.maxlog_float_llrs(packet))):
                confident, wrong = wrong_signs(rtl, reference, packet.llr_scale, region)
                checked[label] += int(np.count_nonzero(confident))
                line += (f", {label} {np.count_nonzero(confident)} bits checked "
                         f"{np.count_nonzero(wrong)} wrong")
                if wrong.any():
                    broken.append(first_case(label, packet, rtl, reference, wrong)
                                  + f" ({np.count_nonzero(wrong)} bits, REG_FLOOR {floor:#x}, "
                                  f"ratio {ratio})")
            dut._log.info(line)
    dut._log.info("RESULT: DR-16 family bits checked: "
                  + ", ".join(f"{label} {count}" for label, count in checked.items()))
    for label, count in checked.items():
        if count < DR16_MIN_CHECKED:
            failures.append(f"{label}: {count} bits checked, at least {DR16_MIN_CHECKED} wanted")
    env.finish(*failures)
    if broken:
        raise RuleNotMet("wrong signs with the floor active and no flag: " + " | ".join(broken))


# ONE DOMINANT ANTENNA
def one_antenna_packets(build):
    """(label, packet) of the one-antenna corners, QPSK and 16-QAM, 2 to 4 streams."""
    found = []
    pkt_id = 0
    for strength in ONE_ANTENNA_STRENGTHS:
        for snr in ONE_ANTENNA_SNR_DB:
            for streams in range(2, DRSD_MAX_STREAMS + 1):
                for code in (1, 2):
                    name = f"one-antenna-{strength}-{snr}-{streams}-{code}"
                    h = channels.channel_matrices(channels.generator(name), ONE_ANTENNA_SC,
                                                  build.num_rx, streams)
                    h[:, 0] *= 8.0
                    h[:, 1:] /= strength
                    link = channels.make_link(name, build.num_rx, streams, code, ONE_ANTENNA_SC,
                                              ONE_ANTENNA_SYM, snr, h=h)
                    packet = packets.run_model(packets.Packet(pkt_id, link, build,
                                                              mode=MODE_DRSD, counter_hyp=1))
                    found.append((f"others 1/{strength:g} {snr:g} dB {streams} streams "
                                  f"code {code}", packet))
                    pkt_id += 1

    # Full scale against near zero
    for streams in range(2, DRSD_MAX_STREAMS + 1):
        for code in (1, 2):
            name = f"one-antenna-full-{streams}-{code}"
            h = channels.channel_matrices(channels.generator(name), ONE_ANTENNA_SC, build.num_rx,
                                          streams)
            h[:, 1:] *= 1e-3
            packet = packet_from_channel(name, pkt_id, build, h, np.full(build.num_rx, 1e-6),
                                         code, ONE_ANTENNA_SYM, peak=1.0, mode=MODE_DRSD,
                                         counter_hyp=1)
            found.append((f"full scale against 1e-3, {streams} streams code {code}", packet))
            pkt_id += 1
    return found


@cocotb.test()
async def one_antenna_corner(dut):
    env = await start(dut, 53)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    labelled = one_antenna_packets(build)
    packet_list = [packet for _, packet in labelled]
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    checked = 0
    broken = []
    for label, packet in labelled:
        rtl = arrival(env, packet)
        flags = seen_flags(env, packet)
        region = np.broadcast_to(~flags[None, :, None], rtl.shape)
        reference = packets.drsd_float_llrs(packet)
        confident, wrong = wrong_signs(rtl, reference, packet.llr_scale, region)
        checked += int(np.count_nonzero(confident))
        dut._log.info(f"RESULT: one antenna, {label}: {np.count_nonzero(flags)} of "
                      f"{packet.num_sc} flagged, {np.count_nonzero(confident)} confident bits "
                      f"unflagged, {np.count_nonzero(wrong)} wrong against float64 DRSD")
        if wrong.any():
            broken.append(first_case(label, packet, rtl, reference, wrong)
                          + f" ({np.count_nonzero(wrong)} bits)")
    dut._log.info(f"RESULT: one antenna: {checked} confident unflagged bits checked, "
                  f"{len(broken)} points with wrong signs")

    failures = []
    if checked < ONE_ANTENNA_MIN_CHECKED:
        failures.append(f"{checked} bits checked, at least {ONE_ANTENNA_MIN_CHECKED} wanted")
    failures += await completion_and_count_problems(env, packet_list)
    env.finish(*failures)
    if broken:
        raise RuleNotMet("wrong signs on unflagged subcarriers: " + " | ".join(broken))


# ZERO SUBCARRIERS
def zero_packet(name, pkt_id, build, streams, qam, mode):
    """Every third subcarrier with an all-zero channel, the noise beat at zero."""
    h = channels.channel_matrices(channels.generator(name), 24, build.num_rx, streams)
    h[::ZERO_EVERY] = 0.0
    link = packets.link_from_channel(name, h, np.zeros(build.num_rx), qam, 2)
    link.noise_port = np.zeros(build.num_rx, dtype=np.int64)
    return packets.run_model(packets.Packet(pkt_id, link, build, mode=mode, counter_hyp=1,
                                            reg_floor=0))


@cocotb.test()
async def zero_subcarriers(dut):
    env = await start(dut, 54)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    every_qam = [5, 1, 3, 4, 2, 5, 3, 1][:build.num_streams]
    packet_list = [
        zero_packet("zero-mmse", 1, build, build.num_streams, every_qam, MODE_MMSE),
        zero_packet("zero-drsd-4", 2, build, 4, [2, 3, 1, 3], MODE_DRSD),
        zero_packet("zero-drsd-2", 3, build, 2, [3, 2], MODE_DRSD),
        zero_packet("zero-mmse-2", 4, build, 2, [2, 1], MODE_MMSE),
    ]
    await env.write("REG_FLOOR", 0)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    for packet in packet_list:
        zero = np.arange(packet.num_sc) % ZERO_EVERY == 0
        flags = seen_flags(env, packet)
        rtl = arrival(env, packet)
        dut._log.info(f"RESULT: zero subcarriers, packet {packet.pkt_id} mode {packet.mode}: "
                      f"{np.count_nonzero(flags[zero])} of {np.count_nonzero(zero)} zero "
                      f"subcarriers flagged, {np.count_nonzero(flags[~zero])} of the others, "
                      f"{np.count_nonzero(rtl[:, zero])} nonzero LLRs on zero subcarriers")

        # P = lambda I gives a noise enhancement of 1, pivots at lambda and lambda_D = lambda,
        # so no rule of the flag holds, while every stream's SINR is 0 and every D is equal
        if flags[zero].any():
            failures.append(f"packet {packet.pkt_id}: a zero subcarrier is flagged")
        if np.any(rtl[:, zero]):
            failures.append(f"packet {packet.pkt_id}: nonzero LLR on a zero subcarrier")
    failures += await completion_and_count_problems(env, packet_list)
    env.finish(*failures)


# RUNNERS
def test_drsd_corners_large():
    run_build(LARGE, "large", module="top.test_drsd_corners")


def test_drsd_corners_small():
    run_build(SMALL, "small", module="top.test_drsd_corners")
