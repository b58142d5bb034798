import random
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top import packets
from top.env import random_gaps
from top.packets import LARGE, MODE_DRSD, SMALL, gmd_model, make_repass, with_priors
from top.test_drsd import arrival
from top.test_drsd_corners import model_lambdas, wrong_signs
from top.test_pair import budget
from top.test_prior import chain_problems, start_chains, wait_for_slot
from top.test_top import build_of, run_build

channels = gmd_model.channels
drsd = gmd_model.drsd
drsd_pair = gmd_model.drsd_pair
formats = gmd_model.formats
priors = gmd_model.priors

QPSK = 1
NUM_SC = 8
NUM_SYM = 2
FLOORS = (0x1, 0x400, 0x12345, 0x3000000)  # REG_FLOOR, U2.30
SNR_DB = (5.0, 10.0, 20.0, 30.0, 40.0)
BINDING_SNR_DB = 60.0  # noise low enough for the DRSD floor to bind
LLR_SCALES = (16, 40, 255)
STRONG_GAIN = 6.0  # puts a column first in the V-BLAST order, also at 4 streams on 4 antennas
TOLERANCE = 1  # LLR units around the zero of a zero-gain stream
MAXLOG_HYPOTHESES = 4096  # exhaustive float64 max-log up to this many vectors per subcarrier

# Zero column at every position of 2 to 4 streams
POSITIONS = [(streams, zero) for streams in (2, 3, 4) for zero in range(streams)]

EMPTY_PARTITION_REASON = (
    "With COUNTER_HYP clear the candidates of a zero-gain stream are the points nearest the "
    "origin, which share some bits, and the DRSD section gives those bits the full-scale LLR "
    "of a missing partition (one-stream 64-QAM, pair 16-QAM and 64-QAM)")
CUT_SET_REASON = (
    "A zero-gain stream in a cut candidate set (64-QAM, or a pair that is not two QPSK "
    "streams) keeps prior-free candidates, so with priors, or with the other soft stream's "
    "counter-hypotheses, its partition minima differ and the extrinsic LLR is not zero")


class ZeroGainNotZero(Exception):
    """LLRs of a zero-gain stream away from zero, on bits where a rule of the specification
    puts them."""


@dataclass
class Case:
    form: str
    qam: list
    zero: tuple  # zero columns
    counter_hyp: int
    strong: int = None  # column raised to lead the V-BLAST order
    snr_db: float = None
    reg_floor: int = None
    llr_scale: int = None

    @property
    def pair(self):
        return self.form == "pair"

    @property
    def streams(self):
        return len(self.qam)


# CASES
def spread(cases, snrs=SNR_DB):
    """Floors, SNRs and LLR scales taken in turn over the cases, unless a case sets them."""
    for index, case in enumerate(cases):
        case.reg_floor = case.reg_floor or FLOORS[index % len(FLOORS)]
        case.snr_db = case.snr_db or snrs[index % len(snrs)]
        case.llr_scale = LLR_SCALES[index % len(LLR_SCALES)]
    return cases


def random_codes(rng, streams):
    return [rng.randint(1, drsd.MAX_CODE) for _ in range(streams)]


def full_set_cases(rng, with_64qam):
    """Zero column at every position, with a full candidate set for the zero-gain stream.

    One-stream DRSD lists every point up to 16-QAM, and with COUNTER_HYP set every 64-QAM
    candidate of a zero-gain stream has the same metric. In pair mode the zero-gain stream,
    always last in the order, is paired with the strongest, so that column is raised and both
    are QPSK.
    """
    cases = []
    codes = (QPSK, 2, 3) if with_64qam else (QPSK, 2)
    for index, (streams, zero) in enumerate(POSITIONS):
        qam = random_codes(rng, streams)
        qam[zero] = codes[index % len(codes)]
        counter_hyp = 1 if qam[zero] == 3 else (index // len(codes)) % 2
        cases.append(Case("one-stream", qam, (zero,), counter_hyp))
    for index, (streams, zero) in enumerate(POSITIONS):
        strong = (zero + 1) % streams
        qam = random_codes(rng, streams)
        qam[zero] = qam[strong] = QPSK
        cases.append(Case("pair", qam, (zero,), index % 2, strong=strong))
    return cases


def all_zero_cases(with_64qam):
    if with_64qam:
        single = ([3], [2, 1], [1, 3, 2], [2, 2, 3, 1])
        paired = ([3, 2], [2, 1, 3], [1, 3, 2, 2])
    else:
        single = ([2, 1], [1, 2, 2])
        paired = ([1, 1], [1, 1, 1, 1])
    cases = [Case("one-stream", qam, tuple(range(len(qam))), 1) for qam in single]
    cases += [Case("pair", qam, tuple(range(len(qam))), 1) for qam in paired]
    return cases


def binding_cases():
    """Noise far below the floors, so the DRSD floor sets lambda_D. REG_FLOOR 0x1 leaves
    lambda to the noise, which keeps it off the powers of two."""
    return [Case("one-stream", [2, 1, 2], (1,), 1, snr_db=BINDING_SNR_DB, reg_floor=0x1),
            Case("pair", [1, 3, 1, 2], (2,), 0, strong=0, snr_db=BINDING_SNR_DB, reg_floor=0x1)]


def empty_partition_cases():
    plain = [Case("one-stream", [3, 2], (0,), 0), Case("one-stream", [1, 3, 3], (2,), 0),
             Case("one-stream", [2, 3, 1, 2], (1,), 0), Case("one-stream", [3, 3], (0, 1), 0),
             Case("pair", [1, 2, 2], (1,), 0), Case("pair", [1, 3], (1,), 0),
             Case("pair", [3, 2, 1, 2], (3,), 0)]
    chained = [Case("one-stream", [1, 2, 3, 1], (2,), 0), Case("pair", [2, 1, 2, 2], (0,), 0)]
    return spread(plain), spread(chained, SNR_DB[::-1])


def cut_set_cases():
    # The two 10 dB passes have a zero-gain 64-QAM stream whose counter-hypotheses meet b's
    # first point only, which sets their partitions apart without priors
    plain = [Case("pair", [1, 2, 2], (1,), 1), Case("pair", [3, 2, 3, 3], (0,), 1),
             Case("pair", [1, 3, 2], (1,), 1, snr_db=10.0),
             Case("pair", [2, 3, 2, 2], (1,), 1, snr_db=10.0),
             Case("pair", [3, 1], (1,), 1), Case("pair", [1, 2, 3], (0,), 1, strong=2)]
    chained = [Case("one-stream", [3, 1], (0,), 1), Case("one-stream", [2, 3, 1], (1,), 1),
               Case("one-stream", [3, 3, 2, 1], (3,), 1),
               Case("pair", [1, 1, 3], (0,), 1, strong=2), Case("pair", [2, 2, 1, 3], (2,), 1),
               Case("pair", [3, 2], (1,), 1)]
    return spread(plain), spread(chained, SNR_DB[::-1])


# PACKETS
def zero_gain_packet(case, name, pkt_id, build, keep=False):
    """A DRSD packet on random channels with the case's columns at zero, without its model run."""
    rng = channels.generator(name)
    h = channels.channel_matrices(rng, NUM_SC, build.num_rx, case.streams)
    if case.strong is not None:
        h[:, :, case.strong] *= STRONG_GAIN
    h[:, :, list(case.zero)] = 0.0
    link = channels.make_link(name, build.num_rx, case.streams, case.qam, NUM_SC, NUM_SYM,
                              case.snr_db, h=h)
    return packets.Packet(pkt_id, link, build, llr_scale=case.llr_scale, reg_floor=case.reg_floor,
                          mode=MODE_DRSD, counter_hyp=case.counter_hyp, pair=case.pair, keep=keep)


def plain_passes(cases, build, first_id, label):
    groups = []
    for index, case in enumerate(cases):
        packet = packets.run_model(zero_gain_packet(case, f"{label}-{index}", first_id + index,
                                                    build))
        groups.append((case, [packet]))
    return groups


def prior_chains(cases, build, first_id, label):
    """Per case a first pass with random priors that keeps its bank, then a repass with PRIOR
    on new noise and other random priors."""
    groups = []
    for index, case in enumerate(cases):
        name = f"{label}-{index}"
        first = zero_gain_packet(case, name, first_id + 2 * index, build, keep=True)
        shape = (NUM_SYM, NUM_SC, first.llr_count)
        with_priors(first, priors.random_priors(f"{name}-first", shape))
        repass = make_repass(first, first_id + 2 * index + 1, prior=True,
                             priors=priors.random_priors(f"{name}-repass", shape),
                             vector_seed=first_id + index)
        groups.append((case, [first, repass]))
    return groups


# STATE
def rotations_of(packet, sc):
    made = drsd_pair.pair_rotations(packet.num_streams) if packet.pair else packet.num_streams
    state = drsd.unpack_state(*packet.words[sc], packet.build.num_rx)
    return [rot["perm"] for rot in state["rots"][:made]]


def llr_rotation(packet, perms, stream):
    """Layer order of the rotation that gives a stream its LLRs."""
    if not packet.pair:
        return perms[stream]
    return next(perm for perm in perms if stream in perm[2:])


def stream_slices(packet):
    edges = np.cumsum([0] + [2 * packet.qam[s] for s in range(packet.num_streams)])
    return [slice(int(edges[s]), int(edges[s + 1])) for s in range(packet.num_streams)]


def full_set_bits(packet):
    """(sc, bits): the bit's stream takes its LLRs from a full candidate set.

    One-stream DRSD lists every point up to 16-QAM, and pair mode only for two QPSK streams.
    """
    mask = np.zeros((packet.num_sc, packet.llr_count), dtype=bool)
    for sc in range(packet.num_sc):
        perms = rotations_of(packet, sc)
        for stream, bits in enumerate(stream_slices(packet)):
            if packet.pair:
                soft = llr_rotation(packet, perms, stream)[2:]
                mask[sc, bits] = all(packet.qam[k] == QPSK for k in soft)
            else:
                mask[sc, bits] = packet.qam[stream] < drsd.MAX_CODE
    return mask


def zero_layers(packet, zero):
    """Roles the zero-gain streams take over the subcarriers' rotations."""
    roles = set()
    for sc in range(packet.num_sc):
        for perm in rotations_of(packet, sc):
            for stream in zero:
                layer = perm.index(stream)
                roles.add("layer 3" if layer == 3 else
                          "layer 2" if layer == 2 and packet.pair else "hard layer")
    return roles


def pair_leads(packet, case):
    """The raised column pairs with the zero-gain stream on every subcarrier."""
    return all(llr_rotation(packet, rotations_of(packet, sc), case.zero[0])[3] == case.strong
               for sc in range(packet.num_sc))


def empty_partitions(packet):
    """{(sym, sc, bit): full-scale LLR} of the bits whose candidates all share a value."""
    found = {}
    build = packet.build
    slices = stream_slices(packet)
    for sc in range(packet.num_sc):
        state = drsd.unpack_state(*packet.words[sc], build.num_rx)
        for sym in range(packet.num_sym):
            y = np.zeros((build.num_rx, 2), dtype=np.int64)
            y[:packet.num_rx] = packet.link.y_port[sym, sc]
            listed = {}
            if packet.pair:
                for coef in drsd_pair.front_pair(state, y, packet.qam, packet.num_streams):
                    perm, codes = coef["perm"], coef["layer_qam"]
                    pairs, _ = drsd_pair.candidate_pairs(coef, codes[3], codes[2],
                                                         packet.counter_hyp)
                    for layer, position in ((3, 0), (2, 1)):
                        listed.setdefault(perm[layer], [pair[position] for pair in pairs])
            else:
                for stream, coef in enumerate(drsd.front(state, y, packet.qam, packet.num_streams)):
                    listed[stream] = drsd.candidates(coef["z"][3], coef["g"][3],
                                                     packet.qam[stream], packet.counter_hyp)
            for stream, points in listed.items():
                table = np.array([drsd.point_bits(point, packet.qam[stream]) for point in points])
                for bit in np.flatnonzero(np.all(table == table[:1], axis=0)):
                    value = formats.LLR_MAX if table[0, bit] == 0 else -formats.LLR_MAX
                    found[(sym, sc, slices[stream].start + int(bit))] = value
    return found


# FLOAT64 REFERENCES
def natural_priors(packet):
    return priors.natural(packet.effective_priors(), packet.llr_scale) if packet.prior else None


def float_drsd(packet):
    """Float64 DRSD LLRs (sym, sc, bits) of the packet's form, extrinsic with priors."""
    natural = natural_priors(packet)
    detect = drsd_pair.float_detect_pair if packet.pair else drsd.float_detect
    llrs = []
    for sc in range(packet.num_sc):
        h_n, y_n, lam, lam_d = packets.float_system(packet, sc)
        extra = {} if natural is None else {"priors": natural[:, sc]}
        llrs.append(detect(h_n, y_n, lam_d, packet.qam, packet.counter_hyp,
                           drsd.float_order(h_n, lam), **extra))
    return np.stack(llrs, axis=1)


def float_maxlog(packet):
    """Exhaustive float64 max-log LLRs (sym, sc, bits), or None above MAXLOG_HYPOTHESES."""
    if np.prod([4 ** packet.qam[s] for s in range(packet.num_streams)]) > MAXLOG_HYPOTHESES:
        return None
    natural = natural_priors(packet)
    llrs = []
    for sc in range(packet.num_sc):
        h_n, y_n, lam, _ = packets.float_system(packet, sc)
        llrs.append(drsd.maxlog_exhaustive(h_n, y_n, lam, packet.qam,
                                           None if natural is None else natural[:, sc]))
    return np.stack(llrs, axis=1)


# GRADING
@dataclass
class Grade:
    zero_bits: int = 0
    outside: list = None  # (sym, sc, bit, RTL LLR) of zero-gain bits beyond TOLERANCE
    worst: int = 0
    maxlog_bits: int = 0  # zero-gain bits with an exhaustive float64 max-log answer
    maxlog_worst: float = 0.0
    confident: int = 0
    wrong: list = None
    flagged: int = 0


def grade(env, case, packet):
    rtl = arrival(env, packet)
    slices = stream_slices(packet)
    zero_mask = np.zeros(packet.llr_count, dtype=bool)
    for stream in case.zero:
        zero_mask[slices[stream]] = True
    result = Grade(outside=[], wrong=[])

    # Zero-gain streams, against the float64 answer of zero
    zero_llrs = rtl[..., zero_mask]
    result.zero_bits = zero_llrs.size
    result.worst = int(np.abs(zero_llrs).max())
    positions = np.argwhere(np.abs(rtl) > TOLERANCE)
    result.outside = [(int(sym), int(sc), int(bit), int(rtl[sym, sc, bit]))
                      for sym, sc, bit in positions if zero_mask[bit]]
    maxlog = float_maxlog(packet)
    if maxlog is not None:
        answer = maxlog[..., zero_mask]
        result.maxlog_bits = answer.size
        result.maxlog_worst = float(np.abs(answer).max())

    # Other streams, signs against float64 DRSD where the candidate set is full
    reference = float_drsd(packet)
    checked = np.broadcast_to((full_set_bits(packet) & ~zero_mask)[None], rtl.shape)
    confident, wrong = wrong_signs(rtl, reference, packet.llr_scale, checked)
    result.confident = int(np.count_nonzero(confident))
    result.wrong = [(int(sym), int(sc), int(bit), int(rtl[sym, sc, bit]),
                     float(reference[sym, sc, bit])) for sym, sc, bit in np.argwhere(wrong)]
    result.flagged = int(np.count_nonzero(packet.ill))
    return result, reference


def setup_problems(groups):
    """Shape checks of the stimulus: lambda never a power of two, the raised column leading."""
    problems = []
    for case, chain in groups:
        first = chain[0]
        lam, _ = model_lambdas(first)
        powers = [int(value) for value in lam if int(value) & (int(value) - 1) == 0]
        if powers:
            problems.append(f"packet {first.pkt_id}: lambda {powers[0]:#x} is a power of two")
        if case.strong is not None and not pair_leads(first, case):
            problems.append(f"packet {first.pkt_id}: stream {case.strong} is not paired with "
                            "the zero-gain stream on every subcarrier")
    return problems


def describe(case, packet):
    kind = "repass" if packet.repass else "first pass" if packet.keep else "pass"
    prior = " with PRIOR" if packet.prior else ""
    return (f"packet {packet.pkt_id} ({kind}{prior}, {case.form}, qam {case.qam}, zero "
            f"{list(case.zero)}, COUNTER_HYP {case.counter_hyp}, {case.snr_db:g} dB, REG_FLOOR "
            f"{case.reg_floor:#x}, scale {case.llr_scale})")


# RUNNING
async def send_by_floor(env, groups):
    """Send the chains one floor at a time, since REG_FLOOR is taken when a packet starts."""
    problems = []
    for floor in FLOORS:
        chains = [chain for case, chain in groups if case.reg_floor == floor]
        if not chains:
            continue
        await env.write("REG_FLOOR", floor)
        sent = []
        for chain in chains:
            if chain[0].keep:
                await wait_for_slot(env)
            for packet in chain:
                await env.submit(packet)
            sent += chain
        await env.wait_records(budget(sent, slowdown=2))
        problems += await chain_problems(env)
    return problems


async def start_zero_gain(dut, seed):
    env = await start_chains(dut, seed)
    env.set_output_pause(random_gaps(random.Random(100 + seed), 0.25))
    env.set_input_gaps(prior=random_gaps(random.Random(200 + seed), 0.1))
    return env


def sign_problems(case, packet, result):
    if not result.wrong:
        return []
    sym, sc, bit, seen, reference = result.wrong[0]
    return [f"{describe(case, packet)}: {len(result.wrong)} confident wrong signs on other "
            f"streams, first symbol {sym} subcarrier {sc} bit {bit}: RTL {seen}, float64 DRSD "
            f"{reference:.2f}"]


def log_grade(dut, case, packet, result):
    maxlog = (f"exhaustive float64 max-log {result.maxlog_worst:.1e} at most on "
              f"{result.maxlog_bits} bits" if result.maxlog_bits else "no exhaustive max-log")
    dut._log.info(f"RESULT: {describe(case, packet)}: zero-gain LLRs {len(result.outside)} of "
                  f"{result.zero_bits} beyond +-{TOLERANCE}, largest |L| {result.worst}, "
                  f"{maxlog}; other streams {result.confident} confident full-set bits, "
                  f"{len(result.wrong)} wrong signs; {result.flagged} of {packet.num_sc} "
                  "subcarriers flagged")


async def run_full_sets(dut, seed, make_groups):
    """Send the groups and hold every zero-gain LLR within TOLERANCE of zero."""
    env = await start_zero_gain(dut, seed)
    groups = make_groups(build_of(env))
    problems = setup_problems(groups)
    problems += await send_by_floor(env, groups)

    roles = {"one-stream": set(), "pair": set()}
    records = confident = 0
    for case, chain in groups:
        first = chain[0]
        roles[case.form] |= zero_layers(first, case.zero)
        for packet in chain:
            result, _ = grade(env, case, packet)
            log_grade(dut, case, packet, result)
            records += packet.vectors
            confident += result.confident
            problems += sign_problems(case, packet, result)
            if result.outside:
                sym, sc, bit, seen = result.outside[0]
                problems.append(f"{describe(case, packet)}: {len(result.outside)} zero-gain "
                                f"LLRs beyond +-{TOLERANCE}, first symbol {sym} subcarrier {sc} "
                                f"bit {bit} at {seen}")
            if result.maxlog_worst > 1e-6:
                problems.append(f"{describe(case, packet)}: float64 max-log of the zero-gain "
                                f"stream reaches {result.maxlog_worst}")

    binding = sum(int(np.count_nonzero(np.array(lam_d) > np.array(lam)))
                  for lam, lam_d in (model_lambdas(chain[0]) for _, chain in groups))
    dut._log.info(f"RESULT: zero-gain streams: {len(groups)} cases, {records} records bit-exact "
                  f"with the model ({env.scoreboard.summary()}), {confident} confident full-set "
                  f"bits of other streams checked, {binding} subcarriers with the DRSD floor "
                  f"above lambda, zero-gain roles {sorted(roles['one-stream'])} in one-stream "
                  f"DRSD and {sorted(roles['pair'])} in pair mode")
    wanted = {"one-stream": {"layer 3", "hard layer"}, "pair": {"layer 3", "layer 2", "hard layer"}}
    for form, needed in wanted.items():
        missing = sorted(needed - roles[form])
        if roles[form] and missing:
            problems.append(f"{form}: the zero-gain stream never took {missing}")
    if not confident:
        problems.append("no confident full-set bit of another stream was checked")
    env.finish(*problems)
    return binding


async def run_rule_cases(dut, seed, make_groups, explained, rule):
    """Send the groups and hold the zero-gain LLRs beyond TOLERANCE to the rule that explains
    them. An unexplained one fails the test, and explained ones raise ZeroGainNotZero after
    every other check."""
    env = await start_zero_gain(dut, seed)
    groups = make_groups(build_of(env))
    problems = setup_problems(groups)
    problems += await send_by_floor(env, groups)

    records = beyond = 0
    largest = 0
    for case, chain in groups:
        for packet in chain:
            result, reference = grade(env, case, packet)
            log_grade(dut, case, packet, result)
            records += packet.vectors
            problems += sign_problems(case, packet, result)
            odd = explained(packet, result, reference)
            if odd:
                problems.append(f"{describe(case, packet)}: {len(odd)} zero-gain LLRs that "
                                f"{rule} does not explain, first {odd[0]}")
            beyond += len(result.outside)
            largest = max(largest, result.worst)
    dut._log.info(f"RESULT: {rule}: {len(groups)} cases, {records} records bit-exact with the "
                  f"model ({env.scoreboard.summary()}), {beyond} zero-gain LLRs beyond "
                  f"+-{TOLERANCE}, largest |L| {largest}")
    env.finish(*problems)
    if beyond:
        raise ZeroGainNotZero(f"{beyond} zero-gain LLRs beyond +-{TOLERANCE}, up to {largest}, "
                              f"all from {rule}")


# TESTS
@cocotb.test()
async def zero_column(dut):
    """Zero columns and all-zero matrices without priors, full candidate sets."""
    cases = spread(full_set_cases(random.Random(61), True) + all_zero_cases(True))
    cases += spread(binding_cases())
    binding = await run_full_sets(
        dut, 61, lambda build: plain_passes(cases, build, 1, "zero-column"))
    assert binding, "the DRSD floor bound on no subcarrier"


@cocotb.test()
async def zero_column_prior(dut):
    """Retained chains with random priors on zero columns, full candidate sets."""
    cases = spread(full_set_cases(random.Random(62), False) + all_zero_cases(False),
                   SNR_DB[::-1])
    await run_full_sets(dut, 62, lambda build: prior_chains(cases, build, 1, "zero-column-prior"))


@cocotb.xfail(raises=ZeroGainNotZero, reason=EMPTY_PARTITION_REASON)
@cocotb.test()
async def zero_column_empty_partition(dut):
    """COUNTER_HYP clear: a zero-gain stream's bits with a missing partition at full scale."""
    plain, chained = empty_partition_cases()

    def make_groups(build):
        return (plain_passes(plain, build, 1, "zero-empty")
                + prior_chains(chained, build, 50, "zero-empty-prior"))

    def explained(packet, result, reference):
        empty = empty_partitions(packet)
        return [entry for entry in result.outside if empty.get(entry[:3]) != entry[3]]

    await run_rule_cases(dut, 63, make_groups, explained,
                         "the full-scale LLR of a missing partition")


@cocotb.xfail(raises=ZeroGainNotZero, reason=CUT_SET_REASON)
@cocotb.test()
async def zero_column_cut_set(dut):
    """COUNTER_HYP set, cut candidate sets with and without priors."""
    plain, chained = cut_set_cases()

    def make_groups(build):
        return (plain_passes(plain, build, 1, "zero-cut")
                + prior_chains(chained, build, 50, "zero-cut-prior"))

    def explained(packet, result, reference):
        # The float64 model with the same candidate rule gives the same value, so it comes
        # from the rule and not from the word lengths
        expected = packets.quantized_llrs(reference, packet.llr_scale)
        return [entry for entry in result.outside
                if abs(entry[3] - expected[entry[:3]]) > TOLERANCE]

    await run_rule_cases(dut, 64, make_groups, explained, "a cut candidate set")


# RUNNERS
ZERO_GAIN_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", ZERO_GAIN_TESTS)
def test_zero_gain_drsd_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_zero_gain_drsd")


@pytest.mark.parametrize("testcase", ZERO_GAIN_TESTS)
def test_zero_gain_drsd_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_zero_gain_drsd")
