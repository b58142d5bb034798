"""Job control against stand-ins for ingest, state memory, sequencer and assembler."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import run
from gmd_model.descriptor import Build, Descriptor, descriptor_error
from unit.job_ctrl.jc_env import (BANK_DRAINING, BANK_FILLING, BANK_FREE, BANK_READY, REGS, Env, Packet,
                                  first_pass, repass_of)
from unit.job_ctrl.jc_model import MODEL_STATUS, unpack_staging

OK, ABORTED = REGS["OUTCOME_OK"], REGS["OUTCOME_ABORTED"]
ST_DESC_ERR = REGS["STATUS_DESC_ERR"]
ST_OVERFLOW = REGS["STATUS_OVERFLOW"]
ST_ABORT_MISS = REGS["STATUS_ABORT_MISS"]
ST_ABORTED = REGS["STATUS_ABORTED"]
ST_CHAN_FRAME = REGS["STATUS_CHAN_FRAME"]
ST_VEC_FRAME = REGS["STATUS_VEC_FRAME"]
ST_ILL = REGS["STATUS_ILL"]
ST_CMPL_AVAIL = REGS["STATUS_CMPL_AVAIL"]
PRE, DET = False, True


def build():
    args = cocotb.plusargs
    return int(args["NUM_RX"]), int(args["NUM_STREAMS"]), int(args["MAX_SUBCARRIERS"])


async def new_env(dut):
    env = Env(dut)
    await env.start()
    return env


async def expect_status(env, bits, mask=0x7F):
    status = await env.status()
    assert status & mask == bits, f"STATUS 0x{status:02x}, expected 0x{bits:02x} in 0x{mask:02x}"
    await env.clear_status()


async def abort_and_check(env, pkt_id, det, hit):
    await env.abort(pkt_id, det)
    await env.clocks(2)
    await expect_status(env, ST_ABORTED if hit else ST_ABORT_MISS, ST_ABORTED | ST_ABORT_MISS)


async def collect(env, count, limit=2000):
    got = []
    for _ in range(limit):
        entry = await env.pop_completion()
        if entry is not None:
            got.append(entry)
            if len(got) == count:
                return got
        else:
            await env.clocks(8)
    raise AssertionError(f"only {len(got)} of {count} completions arrived: started {env.started}, "
                         f"taken {env.taken}, banks {env.bank_log}, issues {list(env.issues)}")


def check_completions(env, got, aborted=()):
    """Compare completions with what the stand-ins produced, in start order."""
    assert [entry["pkt_id"] for entry in got] == env.start_order[:len(got)]
    expected = {entry["pkt_id"]: entry for entry in env.expected}
    for entry in got:
        pkt_id = entry["pkt_id"]
        assert entry["records"] == expected[pkt_id]["records"], entry
        assert entry["erasures"] == expected[pkt_id]["erasures"], entry
        if pkt_id in aborted:
            assert entry["outcome"] == ABORTED, entry
            assert entry["ill"] <= env.ill_counts[pkt_id], entry
        else:
            assert entry["outcome"] == OK, entry
            assert entry["erasures"] == 0, entry
            assert entry["ill"] == env.ill_counts[pkt_id], entry


# BUS AND REGISTERS
@cocotb.test(**WATCHDOG)
async def register_map(dut):
    env = await new_env(dut)
    num_rx, num_streams, max_sc = build()
    assert await env.read("ID") == REGS["ID_RESET"]
    assert await env.read("BUILD") == num_rx | (num_streams << 4) | (max_sc << 16)
    resets = {"LEVELS": 0, "CHAINS": 0, "DESC0": 0, "DESC1": 0, "DESC2": 0, "STATUS": 0,
              "IRQ_ENABLE": 0, "FRAME_ID": 0, "REG_FLOOR": REGS["REG_FLOOR_RESET"],
              "CONFIG": REGS["CONFIG_RESET"], "CMPL0": 0, "CMPL1": 0, "CMPL2": 0, "PUSH": 0,
              "ABORT": 0, "RELEASE": 0, "CMPL_POP": 0}
    for name, value in resets.items():
        assert await env.read(name) == value, name

    # writable bits
    for name, bits in (("DESC0", 0xFFFF3FFF), ("DESC1", 0xFFFFFFFF), ("DESC2", 0x0FFF07FF),
                       ("REG_FLOOR", 0xFFFFFFFF), ("CONFIG", 0xF), ("IRQ_ENABLE", 0x1FFF)):
        await env.write(name, 0xFFFFFFFF)
        assert await env.read(name) == bits, name
        await env.write(name, 0)
        assert await env.read(name) == 0, name

    # byte strobes
    await env.write("REG_FLOOR", 0x11223344)
    await env.write("REG_FLOOR", 0xAABBCCDD, strb=0b0101)
    assert await env.read("REG_FLOOR") == 0x11BB33DD
    await env.write("CONFIG", 5, strb=0)
    assert await env.read("CONFIG") == 0

    # read-only registers ignore writes without an error
    await env.write("ID", 0)
    await env.write("LEVELS", 0xFFFFFFFF)
    await env.write("CHAINS", 0xFFFFFFFF)
    assert await env.read("ID") == REGS["ID_RESET"]
    assert await env.read("LEVELS") == 0
    assert await env.read("CHAINS") == 0

    # unmapped addresses
    for address in (0x02C, 0x050, 0x100, 0xFFC):
        assert await env.apb.read(address, error_expected=True) == 0
        await env.apb.write(address, 0xFFFFFFFF, error_expected=True)
    assert await env.read("LEVELS") == 0
    assert await env.read("STATUS") == 0

    # pprot has no effect
    await env.apb.write(REGS["CONFIG"], 3, prot=7)
    assert await env.read("CONFIG") == 3

    # the low address bits are ignored
    assert await env.apb.read(REGS["ID"] + 2) == REGS["ID_RESET"]


@cocotb.test(**WATCHDOG)
async def access_after_reset(dut):
    env = await new_env(dut)
    await env.write("IRQ_ENABLE", 0x55)
    await env.write("REG_FLOOR", 0x1234)

    # pready is low in reset
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.pready.value)
    await RisingEdge(dut.clk)

    # setup phase in the first cycle after reset, access in the second: no wait state
    dut.rst_n.value = 1
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = REGS["REG_FLOOR"]
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    assert int(dut.pready.value)
    assert int(dut.prdata.value) == REGS["REG_FLOOR_RESET"]
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await env.read("IRQ_ENABLE") == 0

    # access phase in the first cycle after reset: one wait state
    dut.rst_n.value = 0
    await env.clocks(2)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = REGS["IRQ_ENABLE"]
    dut.pwdata.value = 0x3
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    await ReadOnly()
    assert not int(dut.pready.value)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    assert await env.read("IRQ_ENABLE") == 0x3


# DESCRIPTORS
@cocotb.test(**WATCHDOG)
async def illegal_descriptors(dut):
    env = await new_env(dut)
    num_rx, num_streams, max_sc = build()
    env.allow_start = False

    def legal(pkt_id):
        return Packet(pkt_id, num_sc=4, num_sym=1, streams=num_streams, antennas=num_rx,
                      qam=[1 + s % 5 for s in range(num_streams)])

    cases = []
    p = legal(1); p.streams = 0; cases.append(("no streams", p))
    p = legal(2); p.streams = num_streams + 1; p.qam = [1] * (num_streams + 1); p.antennas = 15
    cases.append(("too many streams", p))
    p = legal(3); p.antennas = num_streams - 1; cases.append(("fewer antennas than streams", p))
    p = legal(4); p.antennas = num_rx + 1; cases.append(("too many antennas", p))
    p = legal(5); p.qam[0] = 0; cases.append(("code 0 on stream 0", p))
    p = legal(6); p.qam[num_streams - 1] = 6; cases.append(("code 6 on the last stream", p))
    p = legal(7); p.qam[num_streams - 1] = 7; cases.append(("code 7 on the last stream", p))
    p = legal(8); p.num_sc = 0; cases.append(("no subcarriers", p))
    p = legal(9); p.num_sc = max_sc + 1; cases.append(("too many subcarriers", p))
    p = legal(10); p.num_sym = 0; cases.append(("no symbols", p))
    for label, packet in cases:
        await env.push(packet)
        await expect_status(env, ST_DESC_ERR)
        assert (await env.levels())["desc"] == 0, label

    # boundary values are legal, and codes of unused streams are ignored
    p = legal(20); p.num_sc = max_sc; p.num_sym = 4095; p.counter_hyp = 1
    await env.push(p)
    p = Packet(21, num_sc=1, num_sym=1, streams=1, antennas=1, qam=[5, 0, 7, 6])
    await env.push(p)
    await expect_status(env, 0)
    assert (await env.levels())["desc"] == 2

    # duplicate of a queued packet
    await env.push(Packet(21, num_sc=2, num_sym=2))
    await expect_status(env, ST_DESC_ERR)
    assert (await env.levels())["desc"] == 2


DRSD_MAX_STREAMS = 4
DRSD_CODES = (1, 2, 3)


def model_refuses(packet):
    num_rx, num_streams, max_sc = build()
    desc = Descriptor(pkt_id=packet.pkt_id, mode=packet.mode, counter_hyp=packet.counter_hyp,
                      num_streams=packet.streams, num_rx=packet.antennas, qam=(list(packet.qam) + [0] * 8)[:8],
                      num_sc=packet.num_sc, num_sym=packet.num_sym)
    return descriptor_error(desc, Build(num_rx, num_streams, max_sc))


def drsd_packet(pkt_id, streams, qam, counter_hyp=0):
    packet = Packet(pkt_id, num_sc=3, num_sym=2, streams=streams, antennas=streams, qam=qam)
    packet.mode = 1
    packet.counter_hyp = counter_hyp
    return packet


@cocotb.test(**WATCHDOG)
async def drsd_descriptors(dut):
    env = await new_env(dut)
    num_rx, num_streams, _ = build()
    top = min(DRSD_MAX_STREAMS, num_streams)
    env.allow_start = False

    # illegal DRSD fields, one at a time
    cases = []
    for code in (0, 4, 5, 6, 7):
        qam = [1] * top
        qam[top - 1] = code
        cases.append((f"code {code} on the last stream", drsd_packet(0x10 + code, top, qam)))
    for wide in sorted({DRSD_MAX_STREAMS + 1, num_streams}):
        if DRSD_MAX_STREAMS < wide <= num_streams:
            cases.append((f"{wide} streams", drsd_packet(0x20 + wide, wide, [1] * wide)))
    cases.append((f"{num_streams + 1} streams",
                  drsd_packet(0x30, num_streams + 1, [1] * (num_streams + 1))))
    cases.append(("no streams", drsd_packet(0x31, 0, [])))
    for label, packet in cases:
        assert model_refuses(packet), f"model accepts {label}"
        await env.push(packet)
        await expect_status(env, ST_DESC_ERR)
        assert (await env.levels())["desc"] == 0, label

    # every legal stream count and code, counter-hypotheses on and off, unused codes ignored
    env.allow_start = True
    legal = []
    for streams in range(1, top + 1):
        for shift in range(len(DRSD_CODES)):
            qam = [DRSD_CODES[(shift + s) % len(DRSD_CODES)] for s in range(streams)]
            qam = (qam + [5, 7, 6])[:8]
            legal.append(drsd_packet(0x40 + len(legal), streams, qam, counter_hyp=len(legal) % 2))
    for packet in legal:
        assert not model_refuses(packet), f"model refuses {packet.streams} streams, codes {packet.qam}"
        while (await env.levels())["desc"] == 8:
            await env.clocks(10)
        await env.push(packet)
        await expect_status(env, 0)
    got = await collect(env, len(legal))
    assert [entry["pkt_id"] for entry in got] == [p.pkt_id for p in legal]
    check_completions(env, got)


# PAIR MODE
def pair_packet(pkt_id, streams, qam, mode=1, counter_hyp=0):
    packet = drsd_packet(pkt_id, streams, qam, counter_hyp=counter_hyp)
    packet.mode = mode
    packet.pair = 1
    return packet


def staged(packet):
    desc0, desc1, desc2 = packet.regs()
    if hasattr(packet, "staged_sc"):
        desc2 = packet.staged_sc | (packet.num_sym << 16)
    return unpack_staging(desc0, desc1, desc2)


async def push_expect(env, packet, bits):
    await env.push(packet)
    await quiet(env, 2)
    status = await env.status()
    got = status & (ST_DESC_ERR | ST_CHAIN_ERR | ST_OVERFLOW)
    assert got == bits, f"STATUS 0x{status:04x} for {packet.pkt_id:#x}, expected 0x{bits:04x}"
    await clear_all(env)


@cocotb.test(**WATCHDOG)
async def pair_descriptors(dut):
    """PAIR is refused with MMSE, below 2 streams and past the DRSD limits, and accepted on DRSD at
    2 to 4 streams in any mix of QPSK, 16-QAM and 64-QAM, queued among the other forms."""
    env = await new_env(dut)
    _, num_streams, _ = build()
    top = min(DRSD_MAX_STREAMS, num_streams)
    env.allow_start = False

    cases = []
    for streams in sorted({1, 2, num_streams}):
        cases.append((f"MMSE at {streams} streams", pair_packet(0x10 + streams, streams, [4] * streams,
                                                                mode=0)))
    cases.append(("DRSD at 1 stream", pair_packet(0x20, 1, [3])))
    cases.append(("DRSD at 1 stream with counter-hypotheses", pair_packet(0x21, 1, [1], counter_hyp=1)))
    cases.append(("no streams", pair_packet(0x22, 0, [])))
    if num_streams > DRSD_MAX_STREAMS:
        cases.append(("DRSD at 5 streams", pair_packet(0x23, 5, [1] * 5)))
    for code in (4, 5):
        qam = [2] * top
        qam[top - 1] = code
        cases.append((f"code {code} on the last stream", pair_packet(0x24 + code, top, qam)))
    for label, packet in cases:
        illegal, chain_err, _ = env.model.judge(staged(packet))
        assert illegal and not chain_err, f"model accepts {label}"
        await push_expect(env, packet, ST_DESC_ERR)
        assert (await env.levels())["desc"] == 0, label
    await check_model(env)

    # every legal stream count with rotated codes, and every mix at 2 streams
    env.allow_start = True
    pairs = []
    for streams in range(2, top + 1):
        for shift in range(len(DRSD_CODES)):
            qam = [DRSD_CODES[(shift + s) % len(DRSD_CODES)] for s in range(streams)]
            pairs.append(pair_packet(0x40 + len(pairs), streams, (qam + [5, 7, 6])[:8],
                                     counter_hyp=len(pairs) % 2))
    for first in DRSD_CODES:
        for second in DRSD_CODES:
            pairs.append(pair_packet(0x40 + len(pairs), 2, [first, second], counter_hyp=first % 2))

    # one-stream DRSD and MMSE packets in between
    mixed = []
    for index, packet in enumerate(pairs):
        mixed.append(packet)
        if index % 3 == 0:
            mixed.append(drsd_packet(0x80 + index, 2, [3, 1]))
        elif index % 3 == 1:
            mixed.append(Packet(0x80 + index, num_sc=2, num_sym=1, streams=2, antennas=2, qam=[5, 2]))
    got = []
    for start in range(0, len(mixed), 6):
        batch = mixed[start:start + 6]
        for packet in batch:
            illegal, _, _ = env.model.judge(staged(packet))
            assert not illegal, f"model refuses {packet.pkt_id:#x}"
            await push_expect(env, packet, 0)
        got += await collect(env, len(batch))
    assert [entry["pkt_id"] for entry in got] == [p.pkt_id for p in mixed]
    check_completions(env, got)
    env.check_model()
    for packet in mixed:
        desc = env.take_descs[packet.pkt_id]
        assert (desc["mode"], desc["pair"]) == (packet.mode, packet.pair), (packet.pkt_id, desc)


@cocotb.test(**WATCHDOG)
async def pair_chain_repasses(dut):
    """A repass runs with its chain's PAIR whatever its own staging registers hold: PAIR clear or
    set with MMSE and one stream on a pair chain, PAIR set on a chain without it. A first pass
    refused for PAIR opens no chain."""
    env = await new_env(dut)
    _, num_streams, _ = build()
    top = min(DRSD_MAX_STREAMS, num_streams)

    # a pair chain and its repasses
    a = first_pass(0x10, streams=top, antennas=top, qam=[3, 1, 2, 3][:top])
    a.pair = 1
    await push_expect(env, a, 0)
    await settle(env, 1)
    scrambled = repass_of(a, 0x11, keep=1)
    assert scrambled.pair == 0
    plain = repass_of(a, 0x12, keep=1, scramble=False)
    plain.pair = 0
    odd = repass_of(a, 0x13, keep=0, scramble=False)
    odd.mode, odd.streams, odd.antennas, odd.qam = 0, 1, 1, [4]
    for count, packet in enumerate((scrambled, plain, odd), start=2):
        assert not env.model.judge(staged(packet))[0]
        await push_expect(env, packet, 0)
        await settle(env, count)
    await check_model(env)
    assert env.model.closed == [0x10]

    # a chain without PAIR whose repasses stage it
    b = first_pass(0x20, streams=2, antennas=2, qam=[1, 2])
    await push_expect(env, b, 0)
    await settle(env, 5)
    scrambled_b = repass_of(b, 0x21, keep=1)
    assert scrambled_b.pair == 1
    single = repass_of(b, 0x22, keep=0, scramble=False)
    single.pair, single.streams, single.antennas, single.qam = 1, 1, 1, [1]
    for count, packet in enumerate((scrambled_b, single), start=6):
        await push_expect(env, packet, 0)
        await settle(env, count)
    await check_model(env)
    assert env.model.closed == [0x10, 0x20]

    for pkt_id, pair in ((0x10, 1), (0x11, 1), (0x12, 1), (0x13, 1), (0x20, 0), (0x21, 0), (0x22, 0)):
        desc = env.take_descs[pkt_id]
        assert (desc["mode"], desc["pair"], desc["num_streams"]) == \
            (1, pair, top if pair else 2), (pkt_id, desc)

    # a first pass with KEEP refused for PAIR opens no chain, so its repass names none
    bad = first_pass(0x30, streams=1, antennas=1, qam=[2])
    bad.pair = 1
    await push_expect(env, bad, ST_DESC_ERR)
    await push_expect(env, repass_of(bad, 0x31), ST_DESC_ERR | ST_CHAIN_ERR)
    assert await env.read("CHAINS") & 0x01000100 == 0, "a chain slot is open"
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def duplicate_of_started_packet(dut):
    env = await new_env(dut)
    env.allow_take = False
    await env.push(Packet(0x40, num_sc=3, num_sym=2))
    await env.wait_for(lambda: len(env.started) == 1)
    await env.push(Packet(0x40, num_sc=3, num_sym=2))
    await expect_status(env, ST_DESC_ERR)
    assert (await env.levels())["started"] == 1
    env.allow_take = True
    got = await collect(env, 1)
    check_completions(env, got)

    # after completion the ID is free again
    await env.push(Packet(0x40, num_sc=3, num_sym=2))
    await expect_status(env, 0)
    got += await collect(env, 1)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def full_queue(dut):
    env = await new_env(dut)
    env.allow_start = False
    for pkt_id in range(8):
        await env.push(Packet(pkt_id, num_sc=2, num_sym=1))
    assert (await env.levels())["desc"] == 8
    await env.push(Packet(8, num_sc=2, num_sym=1))
    await expect_status(env, ST_OVERFLOW)
    assert (await env.levels())["desc"] == 8

    # illegal while full sets only DESC_ERR
    await env.push(Packet(9, num_sc=0, num_sym=1))
    await expect_status(env, ST_DESC_ERR)

    # push acting in the cycle of a start: both happen
    desc0, desc1, desc2 = Packet(10, num_sc=2, num_sym=1).regs()
    env.packets[10] = Packet(10, num_sc=2, num_sym=1)
    await env.write("DESC0", desc0)
    await env.write("DESC1", desc1)
    await env.write("DESC2", desc2)
    env.at_setup(REGS["PUSH"], 2, {"noise_ready": 1})
    await env.write("PUSH", 1)
    await env.clocks(3)
    assert len(env.started) == 1
    await expect_status(env, 0)
    assert (await env.levels())["desc"] == 8

    env.allow_start = True
    got = await collect(env, 9)
    assert env.start_order == [0, 1, 2, 3, 4, 5, 6, 7, 10]
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def twelve_unread_completions(dut):
    env = await new_env(dut)
    packets = [Packet(0x80 + n, num_sc=3 + n % 4, num_sym=1 + n % 3, ill={n % 3}) for n in range(12)]
    for packet in packets:
        while (await env.levels())["desc"] == 8:
            await env.clocks(10)
        await env.push(packet)

    # eight completions fill the reservation and nothing more starts
    await env.wait_for(lambda: len(env.expected) == 8)
    await env.clocks(200)
    levels = await env.levels()
    assert levels == {"desc": 4, "started": 0, "cmpl": 8, "bank0": BANK_FREE, "bank1": BANK_FREE,
                      "squash": 0}, levels
    assert len(env.started) == 8

    got = await collect(env, 12)
    assert [entry["pkt_id"] for entry in got] == [p.pkt_id for p in packets]
    check_completions(env, got)
    assert all(entry["ill"] == 1 for entry in got)
    assert await env.status() & ST_ILL


@cocotb.test(**WATCHDOG)
async def bank_overlap(dut):
    env = await new_env(dut)
    env.allow_take = False
    await env.push(Packet(1, num_sc=4, num_sym=6))
    await env.push(Packet(2, num_sc=4, num_sym=6))
    await env.push(Packet(3, num_sc=4, num_sym=2))
    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_READY and env.bank_log[1][-1] == BANK_READY)
    assert len(env.started) == 2
    levels = await env.levels()
    assert (levels["bank0"], levels["bank1"]) == (BANK_READY, BANK_READY)
    env.allow_take = True
    got = await collect(env, 3)
    check_completions(env, got)
    assert [entry[1] for entry in env.started] == [0, 1, 0]
    assert env.bank_log[0] == [BANK_FREE, BANK_FILLING, BANK_READY, BANK_DRAINING, BANK_FREE,
                               BANK_FILLING, BANK_READY, BANK_DRAINING, BANK_FREE]
    assert env.bank_log[1] == [BANK_FREE, BANK_FILLING, BANK_READY, BANK_DRAINING, BANK_FREE]
    # packet 3 filled bank 0 while packet 2 was draining bank 1
    assert (BANK_FILLING, BANK_DRAINING) in env.bank_pairs
    assert env.started[0][2] == REGS["REG_FLOOR_RESET"] and env.started[0][3] == REGS["CONFIG_RESET"]


@cocotb.test(**WATCHDOG)
async def floor_and_shift_copied_at_start(dut):
    env = await new_env(dut)
    env.allow_start = False
    await env.push(Packet(1, num_sc=2, num_sym=1))
    await env.write("REG_FLOOR", 0xCAFE0001)
    await env.write("CONFIG", 11)
    env.allow_start = True
    await env.wait_for(lambda: len(env.started) == 1)
    await env.write("REG_FLOOR", 7)
    await env.write("CONFIG", 6)
    await env.push(Packet(2, num_sc=2, num_sym=1))
    await collect(env, 2)
    assert env.started[0][2:] == (0xCAFE0001, 11)
    assert env.started[1][2:] == (7, 6)


# ABORTS
@cocotb.test(**WATCHDOG)
async def abort_pre(dut):
    env = await new_env(dut)
    env.issue_gap = 4
    env.allow_take = False

    # hit while the channel stream is open; the next packet is untouched
    num_sc = min(20, build()[2])
    await env.push(Packet(0x11, num_sc=num_sc, num_sym=2, ill={0, 1, 15}))
    await env.push(Packet(0x12, num_sc=5, num_sym=2, ill={2}))
    await env.wait_for(lambda: env.ingest is not None and env.ingest["next_sc"] >= 4)
    await env.abort(0x11, PRE)
    levels = await env.levels()
    assert levels["squash"] == 1 and levels["bank0"] == BANK_FILLING
    await expect_status(env, ST_ABORTED, ST_ABORTED | ST_ABORT_MISS)
    assert env.pre_aborts == [0x11]
    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_FREE)
    assert BANK_READY not in env.bank_log[0]

    # misses: after the last channel beat, a queued packet, an unknown ID, an aborted packet
    await env.wait_for(lambda: len(env.started) == 2 and env.ingest is None)
    await abort_and_check(env, 0x12, PRE, hit=False)
    env.allow_start = False
    await env.push(Packet(0x13, num_sc=2, num_sym=1))
    await abort_and_check(env, 0x13, PRE, hit=False)
    await abort_and_check(env, 0x77, PRE, hit=False)
    await abort_and_check(env, 0x11, PRE, hit=False)
    await abort_and_check(env, 0x11, DET, hit=False)
    assert env.pre_aborts == [0x11]

    env.allow_start = True
    env.allow_take = True
    got = await collect(env, 3)
    check_completions(env, got, aborted={0x11})
    assert env.taken[0] == (0x11, 1, 0)
    late = [cycle for cycle, _, pkt_id, _ in env.issued
            if pkt_id == 0x11 and cycle > env.pre_abort_at[0x11] + 4]
    assert late, "no subcarrier issued after the abort"

    assert got[0]["erasures"] == 2 * num_sc


@cocotb.test(**WATCHDOG)
async def abort_pre_holds_bank_until_last_beat(dut):
    env = await new_env(dut)
    env.issue_gap = 4
    env.allow_take = False
    env.abort_tail = 300

    # the packet's channel beats are still being discarded long after its subcarriers retired
    await env.push(Packet(0x21, num_sc=min(20, build()[2]), num_sym=1))
    await env.wait_for(lambda: env.ingest is not None and env.ingest["next_sc"] >= 4)
    await env.abort(0x21, PRE)
    for _ in range(150):
        await RisingEdge(dut.clk)
    levels = await env.levels()
    assert levels["bank0"] == BANK_FILLING and levels["squash"] == 1, \
        "bank left filling before the aborted packet's last channel beat"
    assert env.ingest is not None

    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_FREE, limit=1000)
    assert env.ingest is None, "bank freed before the last channel beat"


@cocotb.test(**WATCHDOG)
async def abort_pre_against_last_beat(dut):
    env = await new_env(dut)
    env.issue_gap = 4
    env.allow_take = False
    env.hold_chan_done = True
    await env.push(Packet(0x21, num_sc=6, num_sym=1))
    await env.wait_for(lambda: env.ingest is not None and env.ingest.get("held"))

    # the last channel beat is reported in the cycle the abort acts
    env.at_setup(REGS["ABORT"], 2, {"chan_done": 1})
    await abort_and_check(env, 0x21, PRE, hit=False)
    env.ingest = None
    env.hold_chan_done = False
    assert env.pre_aborts == []
    env.allow_take = True
    got = await collect(env, 1)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def abort_det(dut):
    env = await new_env(dut)
    env.vector_gap = 3

    # hit on the packet being detected
    await env.push(Packet(0x31, num_sc=4, num_sym=10, ill={1}))
    await env.wait_for(lambda: env.seq is not None and env.seq["taken"] > 5)
    await abort_and_check(env, 0x31, DET, hit=True)
    assert env.det_forwards == [0x31]
    await abort_and_check(env, 0x31, DET, hit=False)
    got = await collect(env, 1)
    check_completions(env, got, aborted={0x31})
    assert 0 < got[0]["erasures"] < 40
    assert got[0]["ill"] == 1

    # queued packet: taken as a drain, its bank never drains
    env.allow_start = False
    await env.push(Packet(0x32, num_sc=4, num_sym=2))
    await abort_and_check(env, 0x32, DET, hit=True)
    log_length = len(env.bank_log[0])
    env.allow_start = True
    got += await collect(env, 1)
    assert env.taken[-1][:2] == (0x32, 1)
    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_FREE)
    assert BANK_DRAINING not in env.bank_log[0][log_length:]

    # filling packet: its bank goes free at the last retire without becoming ready
    env.allow_take = False
    await env.push(Packet(0x33, num_sc=8, num_sym=2))
    await env.wait_for(lambda: len(env.started) == 3
                       and env.bank_log[env.started[-1][1]][-1] == BANK_FILLING)
    bank = env.started[-1][1]
    log_length = len(env.bank_log[bank])
    await abort_and_check(env, 0x33, DET, hit=True)
    await env.wait_for(lambda: env.bank_log[bank][-1] == BANK_FREE)
    assert env.bank_log[bank][log_length:] == [BANK_FREE]

    # ready packet: its bank goes free at once
    await env.push(Packet(0x34, num_sc=3, num_sym=2))
    await env.wait_for(lambda: len(env.started) == 4)
    bank = env.started[-1][1]
    await env.wait_for(lambda: env.bank_log[bank][-1] == BANK_READY)
    await abort_and_check(env, 0x34, DET, hit=True)
    assert env.bank_log[bank][-1] == BANK_FREE
    env.allow_take = True
    got += await collect(env, 2)
    check_completions(env, got, aborted={0x31, 0x32, 0x33, 0x34})
    assert all(entry["erasures"] == entry["records"] for entry in got[1:])
    assert env.det_forwards == [0x31]


@cocotb.test(**WATCHDOG)
async def abort_det_against_take(dut):
    env = await new_env(dut)
    env.allow_take = False
    await env.push(Packet(0x45, num_sc=3, num_sym=2))
    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_READY)

    # the sequencer takes the packet in the cycle the abort acts
    env.at_setup(REGS["ABORT"], 2, {"head_take": 1})
    await abort_and_check(env, 0x45, DET, hit=True)
    assert env.taken == [(0x45, 1, 0)]
    assert env.det_forwards == []
    assert env.bank_log[0] == [BANK_FREE, BANK_FILLING, BANK_READY, BANK_FREE]
    got = await collect(env, 1)
    check_completions(env, got, aborted={0x45})
    assert got[0]["erasures"] == 6


@cocotb.test(**WATCHDOG)
async def completion_read_against_write(dut):
    env = await new_env(dut)
    env.hold_records = True
    await env.push(Packet(0x46, num_sc=1, num_sym=1))
    await env.wait_for(lambda: len(env.records) == 1)

    # the record arrives in the access cycle of the CMPL0 read
    _, pkt_id, erasure, last = env.records.popleft()
    env.expected.append({"pkt_id": pkt_id, "records": 1, "erasures": 0})
    env.at_setup(REGS["CMPL0"], 1, {"rec": 1, "rec_id": pkt_id, "rec_erasure": int(erasure),
                                    "rec_last": int(last)})
    assert await env.read("CMPL0") == 0
    got = await collect(env, 1)
    check_completions(env, got)

    # pop on an empty queue is ignored
    await env.write("CMPL_POP", 1)
    await env.clocks(2)
    assert (await env.levels())["cmpl"] == 0
    assert await env.status() == 0


@cocotb.test(**WATCHDOG)
async def push_against_completion(dut):
    env = await new_env(dut)
    env.hold_records = True
    await env.push(Packet(0x49, num_sc=1, num_sym=1))
    await env.wait_for(lambda: len(env.records) == 1)

    # the packet completes in the cycle a push of its ID acts
    _, pkt_id, erasure, last = env.records.popleft()
    env.expected.append({"pkt_id": pkt_id, "records": 1, "erasures": 0})
    env.at_setup(REGS["PUSH"], 2, {"rec": 1, "rec_id": pkt_id, "rec_erasure": int(erasure),
                                   "rec_last": int(last)})
    await env.write("PUSH", 1)
    await env.clocks(3)
    await expect_status(env, ST_DESC_ERR)
    assert (await env.levels())["desc"] == 0
    got = await collect(env, 1)
    check_completions(env, got)

    # one cycle later the ID is free
    env.hold_records = False
    await env.write("PUSH", 1)
    await env.clocks(3)
    await expect_status(env, 0)
    got += await collect(env, 1)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def abort_det_after_last_vector(dut):
    env = await new_env(dut)
    env.hold_records = True
    await env.push(Packet(0x41, num_sc=3, num_sym=2))
    await env.wait_for(lambda: len(env.taken) == 1 and env.seq is None)
    await env.clocks(4)
    await abort_and_check(env, 0x41, DET, hit=False)
    assert env.det_forwards == []
    env.hold_records = False
    got = await collect(env, 1)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def abort_det_against_last_vector(dut):
    env = await new_env(dut)
    env.hold_records = True
    for pkt_id, delay, forwarded in ((0x47, 0, False), (0x48, 1, True)):
        await env.push(Packet(pkt_id, num_sc=2, num_sym=2))
        await env.wait_for(lambda: env.seq is not None and env.seq["pkt_id"] == pkt_id
                           and env.seq["taken"] == 3)
        env.allow_vectors = False
        await env.clocks(3)
        # delay 0: vec_done in the cycle the abort acts; delay 1: the last vector itself
        env.at_setup(REGS["ABORT"], delay, {"_allow_vectors": True})
        await abort_and_check(env, pkt_id, DET, hit=False)
        assert env.det_forwards == ([pkt_id] if forwarded else [])
        env.det_forwards.clear()
    env.hold_records = False
    got = await collect(env, 2)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def stale_id_race(dut):
    env = await new_env(dut)
    env.vector_gap = 3

    # A completes and B is filling: an abort of A misses in either stage
    await env.push(Packet(0x51, num_sc=2, num_sym=2))
    got = await collect(env, 1)
    env.issue_gap = 6
    await env.push(Packet(0x52, num_sc=6, num_sym=4))
    await env.wait_for(lambda: len(env.started) == 2 and env.ingest is not None)
    await abort_and_check(env, 0x51, PRE, hit=False)
    await abort_and_check(env, 0x51, DET, hit=False)

    # B is being detected while A's ID is stale
    await env.wait_for(lambda: env.seq is not None and env.seq["pkt_id"] == 0x52)
    await abort_and_check(env, 0x51, DET, hit=False)
    assert env.det_forwards == []

    # A's vectors are all taken and its records still held while B is taken
    env.hold_records = True
    await env.push(Packet(0x53, num_sc=2, num_sym=1))
    await env.push(Packet(0x54, num_sc=2, num_sym=8))
    await env.wait_for(lambda: len(env.taken) == 4)
    await abort_and_check(env, 0x53, DET, hit=False)
    env.hold_records = False
    got += await collect(env, 3)
    check_completions(env, got)


# STATUS AND INTERRUPT
@cocotb.test(**WATCHDOG)
async def status_clear_against_set(dut):
    env = await new_env(dut)
    env.scheduled[env.cycle + 2] = {"chan_frame_err": 1, "chan_frame_err_id": 0x3C}
    await env.clocks(4)
    assert await env.status() == ST_CHAN_FRAME
    assert await env.read("FRAME_ID") == 0x3C

    # a set in the access cycle of the clearing write wins
    env.at_setup(REGS["STATUS"], 1, {"chan_frame_err": 1, "chan_frame_err_id": 0x3D,
                                     "vec_frame_err": 1, "vec_frame_err_id": 0x7E})
    await env.write("STATUS", ST_CHAN_FRAME)
    assert await env.status() == ST_CHAN_FRAME | ST_VEC_FRAME
    assert await env.read("FRAME_ID") == 0x7E3D

    # strobes and bits select what is cleared
    await env.write("STATUS", 0xFF, strb=0b1110)
    assert await env.status() == ST_CHAN_FRAME | ST_VEC_FRAME
    await env.write("STATUS", ST_VEC_FRAME)
    assert await env.status() == ST_CHAN_FRAME
    await env.write("STATUS", ST_CHAN_FRAME)
    assert await env.status() == 0
    assert await env.read("FRAME_ID") == 0x7E3D


@cocotb.test(**WATCHDOG)
async def interrupt_mask(dut):
    env = await new_env(dut)

    async def irq():
        # A write returns in its access cycle, so look one cycle later.
        await RisingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.irq.value)
        await RisingEdge(dut.clk)
        return value

    await env.push(Packet(1, num_sc=0, num_sym=1))
    assert await env.status() == ST_DESC_ERR
    assert await irq() == 0
    await env.write("IRQ_ENABLE", 0xFF & ~ST_DESC_ERR)
    assert await irq() == 0
    await env.write("IRQ_ENABLE", ST_DESC_ERR)
    assert await irq() == 1
    await env.clear_status(ST_DESC_ERR)
    assert await irq() == 0

    # completion available is a level
    await env.write("IRQ_ENABLE", ST_CMPL_AVAIL)
    await env.push(Packet(2, num_sc=2, num_sym=1))
    await env.wait_for(lambda: len(env.expected) == 1)
    await env.clocks(2)
    assert await irq() == 1
    await env.clear_status(ST_CMPL_AVAIL)
    assert await env.status() == ST_CMPL_AVAIL
    assert await irq() == 1
    got = await collect(env, 1)
    check_completions(env, got)
    assert await env.status() == 0
    assert await irq() == 0


# RESET
@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    env = await new_env(dut)
    env.vector_gap = 3
    await env.write("IRQ_ENABLE", 0xFF)
    await env.write("REG_FLOOR", 0x99)
    for n in range(6):
        await env.push(Packet(0x60 + n, num_sc=5, num_sym=3, ill={1}))
    await env.wait_for(lambda: len(env.expected) >= 1 and env.seq is not None)
    await env.apb.wait()
    dut.rst_n.value = 0
    await env.clocks(3)
    dut.rst_n.value = 1
    await env.clocks(1)
    levels = await env.levels()
    assert levels == {"desc": 0, "started": 0, "cmpl": 0, "bank0": BANK_FREE, "bank1": BANK_FREE,
                      "squash": 0}
    assert await env.status() == 0
    assert await env.read("REG_FLOOR") == REGS["REG_FLOOR_RESET"]
    assert await env.read("IRQ_ENABLE") == 0
    assert await env.read("CMPL0") == 0
    assert not int(dut.irq.value)

    # traffic after reset, with IDs that were outstanding before it
    for n in range(3):
        await env.push(Packet(0x60 + n, num_sc=3, num_sym=2))
    got = await collect(env, 3)
    check_completions(env, got)


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    rng = random.Random(7)
    env = await new_env(dut)
    got = []
    aborted = set()
    next_id = 0
    pushed = 0
    for _ in range(40):
        env.vector_gap = rng.choice([1, 2, 3])
        env.issue_gap = rng.choice([2, 3, 5])
        if (await env.levels())["desc"] < 8:
            packet = Packet(next_id, num_sc=rng.randint(1, 8), num_sym=rng.randint(1, 4),
                            ill={rng.randint(0, 7)})
            next_id += 1
            await env.push(packet)
            pushed += 1
        if rng.random() < 0.3 and env.start_order:
            target = rng.choice(env.start_order[-3:])
            await env.abort(target, rng.random() < 0.5)
            await env.clocks(2)
            status = await env.status()
            assert bool(status & ST_ABORTED) != bool(status & ST_ABORT_MISS), hex(status)
            if status & ST_ABORTED:
                aborted.add(target)
            await env.clear_status(ST_ABORTED | ST_ABORT_MISS)
        entry = await env.pop_completion()
        if entry is not None:
            got.append(entry)
        await env.clocks(rng.randint(0, 30))
    got += await collect(env, pushed - len(got))
    check_completions(env, got, aborted=aborted)
    assert set(entry["pkt_id"] for entry in got if entry["outcome"] == ABORTED) == aborted


# CHAINS AND REPASSES
DRAINED = REGS["OUTCOME_DRAINED"]
ST_PRIOR_FRAME = REGS["STATUS_PRIOR_FRAME"]
ST_CHAIN_ERR = REGS["STATUS_CHAIN_ERR"]
ST_RELEASED = REGS["STATUS_RELEASED"]
ST_RELEASE_MISS = REGS["STATUS_RELEASE_MISS"]
ST_CHAIN_CLOSED = REGS["STATUS_CHAIN_CLOSED"]
CHAIN_BITS = ST_CHAIN_ERR | ST_RELEASED | ST_RELEASE_MISS | ST_CHAIN_CLOSED | ST_PRIOR_FRAME


async def quiet(env, cycles=6):
    await env.apb.wait()
    await env.clocks(cycles)


async def check_model(env, completions=True):
    """Compare registers and the completion queue with the job-control model at a quiet point."""
    await quiet(env)
    env.check_model()
    model = env.model
    assert await env.read("CHAINS") == model.chains_reg(), \
        f"CHAINS 0x{await env.read('CHAINS'):08x}, model 0x{model.chains_reg():08x}"
    status = await env.status() & MODEL_STATUS
    assert status == model.status & MODEL_STATUS, f"STATUS 0x{status:04x}, model 0x{model.status:04x}"
    retained = await env.retained()
    assert retained == model.retained[0] | model.retained[1] << 1, (retained, model.retained)
    levels = await env.levels()
    for b in range(2):
        if model.retained[b]:
            assert levels[f"bank{b}"] == BANK_READY, levels
    assert levels["desc"] == len(model.desc) and levels["started"] == len(model.order), \
        (levels, model.desc, model.order)
    if completions:
        while model.cmpl:
            expected = model.cmpl[0]
            entry = await env.pop_completion()
            assert entry is not None, f"completion {expected} missing"
            await quiet(env, 2)
            compare_completion(entry, expected)
        assert await env.pop_completion() is None
        env.check_model()


def compare_completion(entry, expected):
    got = {key: entry[key] for key in expected if key != "ill"}
    want = {key: expected[key] for key in expected if key != "ill"}
    assert got == want, f"completion {entry}, model {expected}"
    if want["outcome"] == OK:
        assert entry["ill"] == expected["ill"], (entry, expected)


async def clear_all(env):
    await env.write("STATUS", 0x1FFF)
    await quiet(env, 2)


async def settle(env, count, limit=4000):
    """Wait until `count` completions have been written in all."""
    await env.wait_for(lambda: len(env.model.completions) >= count, limit=limit)
    await quiet(env)


@cocotb.test(**WATCHDOG)
async def chain_basic(dut):
    env = await new_env(dut)
    a = first_pass(0x10, num_sc=4, num_sym=2, ill={1, 2})
    await env.push(a)
    await settle(env, 1)
    await check_model(env)
    assert env.model.retained[0]
    assert (await env.read("CHAINS")) & 0x1FFF == 0x1110  # open, started, bank 0

    # two repasses with their own symbol counts, the second ends the chain
    await env.push(repass_of(a, 0x11, num_sym=5, keep=1))
    await settle(env, 2)
    await check_model(env)
    await env.push(repass_of(a, 0x12, num_sym=1, keep=0))
    await settle(env, 3)
    assert env.repass_starts == [0x11, 0x12]
    assert env.model.closed == [0x10]
    assert [t[0] for t in env.taken] == [0x10, 0x11, 0x12]
    assert await env.status() & ST_CHAIN_CLOSED
    await check_model(env)
    levels = await env.levels()
    assert (levels["bank0"], levels["bank1"]) == (BANK_FREE, BANK_FREE)
    assert [entry["repass"] for entry in env.model.completions] == [0, 1, 1]
    assert [entry["retained"] for entry in env.model.completions] == [1, 1, 0]

    # the channel stream goes on with the next first pass, which takes the freed bank
    await env.push(Packet(0x13, num_sc=2, num_sym=1))
    await settle(env, 4)
    assert env.started[-1][:2] == (0x13, 0)
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def release_with_repass_queued(dut):
    # A's bank is retained, B holds the other bank, A' is queued and C waits for a bank
    env = await new_env(dut)
    a = first_pass(0x20)
    await env.push(a)
    await settle(env, 1)
    env.allow_take = False
    await env.push(Packet(0x21, num_sc=3, num_sym=2))
    await env.push(repass_of(a, 0x22))
    await env.push(Packet(0x23, num_sc=3, num_sym=1))
    await env.wait_for(lambda: env.bank_log[1][-1] == BANK_READY)
    await quiet(env, 20)
    assert [entry[0] for entry in env.started] == [0x20, 0x21]
    await check_model(env)

    await env.release(0x20)
    await quiet(env)
    status = await env.status()
    assert status & (ST_RELEASED | ST_CHAIN_CLOSED) == ST_RELEASED | ST_CHAIN_CLOSED
    await env.wait_for(lambda: len(env.started) == 3)
    assert env.started[2][:2] == (0x23, 0), "C did not get A's bank"
    env.allow_take = True
    await settle(env, 4)
    await check_model(env)
    assert env.taken[1:] == [(0x21, 0, 1), (0x22, 1, env.taken[2][2]), (0x23, 0, 0)]
    assert env.model.completions[2]["outcome"] == DRAINED

    # a second release of the closed chain misses
    await env.release(0x20)
    await check_model(env)
    assert await env.status() & ST_RELEASE_MISS


@cocotb.test(**WATCHDOG)
async def abort_pre_of_first_pass(dut):
    env = await new_env(dut)
    env.issue_gap = 4
    env.allow_take = False
    a = first_pass(0x30, num_sc=min(20, build()[2]), num_sym=2)
    await env.push(a)
    await env.push(repass_of(a, 0x31, keep=1))
    await env.wait_for(lambda: env.ingest is not None and env.ingest["next_sc"] >= 4)
    await abort_and_check(env, 0x30, PRE, hit=True)
    await quiet(env)
    assert env.pre_aborts == [0x30]
    assert env.model.closed == [0x30]

    # ABORT.PRE of a repass always misses, and the chain's name is free again once A completes
    await abort_and_check(env, 0x31, PRE, hit=False)
    env.allow_take = True
    await settle(env, 2)
    await check_model(env)
    assert [entry["outcome"] for entry in env.model.completions] == [ABORTED, DRAINED]
    await env.wait_for(lambda: env.bank_log[0][-1] == BANK_FREE)
    assert BANK_READY not in env.bank_log[0]
    await env.push(first_pass(0x30, keep=0))
    await settle(env, 3)
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def abort_det_of_repasses(dut):
    env = await new_env(dut)
    env.vector_gap = 3
    a = first_pass(0x40, num_sc=4, num_sym=3)
    await env.push(a)
    await settle(env, 1)

    # A' is hit while it runs and A'' with KEEP waits: the bank is retained for A''
    await env.push(repass_of(a, 0x41, num_sym=8, keep=1))
    await env.push(repass_of(a, 0x42, num_sym=2, keep=1))
    await env.wait_for(lambda: env.seq is not None and env.seq["pkt_id"] == 0x41
                       and env.seq["taken"] > 4)
    await abort_and_check(env, 0x41, DET, hit=True)
    await settle(env, 3)
    await check_model(env)
    got = env.model.completions
    assert [(entry["outcome"], entry["retained"]) for entry in got[1:]] == [(ABORTED, 1), (OK, 1)]
    assert env.taken[2] == (0x42, 0, 0)

    # a queued repass with KEEP marked by ABORT.DET drains and leaves the chain as it was
    env.allow_take = False
    await env.push(repass_of(a, 0x43, keep=1))
    await env.push(repass_of(a, 0x44, keep=0))
    await quiet(env)
    await abort_and_check(env, 0x43, DET, hit=True)
    await check_model(env)
    assert (await env.read("CHAINS")) & 0x700 == 0x500  # open, end queued, not released
    env.allow_take = True
    await settle(env, 5)
    await check_model(env)
    assert [entry["outcome"] for entry in env.model.completions[3:]] == [ABORTED, OK]
    assert env.model.closed == [0x40]


@cocotb.test(**WATCHDOG)
async def drained_end_releases_chain(dut):
    env = await new_env(dut)
    a = first_pass(0x48, num_sc=3, num_sym=2)
    await env.push(a)
    await settle(env, 1)

    # the end is aborted while queued, so its take as a drain releases the chain
    env.allow_take = False
    await env.push(repass_of(a, 0x49, keep=0))
    await quiet(env)
    await abort_and_check(env, 0x49, DET, hit=True)
    await check_model(env)
    env.allow_take = True
    await settle(env, 2)
    await check_model(env)
    assert env.model.closed == [0x48]
    levels = await env.levels()
    assert levels["bank0"] == BANK_FREE

    # the drained end is taken in the cycle the pass before it releases the bank
    b = first_pass(0x4A, num_sc=3, num_sym=2)
    await env.push(b)
    await settle(env, 3)
    env.vector_gap = 3
    env.release_delay = 1
    env.allow_take = False
    await env.push(repass_of(b, 0x4B, num_sym=4, keep=1))
    await env.push(repass_of(b, 0x4C, keep=0))
    await quiet(env)
    await abort_and_check(env, 0x4C, DET, hit=True)
    env.allow_take = True
    await settle(env, 5)
    assert env.take_with_release, "the take and the bank release did not meet"
    await check_model(env)
    assert env.model.closed == [0x48, 0x4A]
    levels = await env.levels()
    assert (levels["bank0"], levels["bank1"]) == (BANK_FREE, BANK_FREE)


@cocotb.test(**WATCHDOG)
async def release_while_read_then_abort(dut):
    env = await new_env(dut)
    env.vector_gap = 4
    a = first_pass(0x50, num_sc=4, num_sym=2)
    await env.push(a)
    await settle(env, 1)
    await env.push(repass_of(a, 0x51, num_sym=20, keep=1))
    await env.wait_for(lambda: env.seq is not None and env.seq["pkt_id"] == 0x51
                       and env.seq["taken"] > 2)

    # the chain stays open and released while A' reads its bank
    await env.release(0x50)
    await quiet(env, 2)
    chains = await env.read("CHAINS")
    assert chains & 0x300 == 0x300, hex(chains)
    await abort_and_check(env, 0x51, DET, hit=True)
    await settle(env, 2)
    await check_model(env)
    assert env.model.completions[1]["outcome"] == ABORTED
    assert env.model.completions[1]["retained"] == 0
    levels = await env.levels()
    assert (levels["bank0"], await env.retained()) == (BANK_FREE, 0)

    # a new packet gets the freed bank
    await env.push(Packet(0x52, num_sc=2, num_sym=1))
    await settle(env, 3)
    assert env.started[-1][:2] == (0x52, 0)
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def chain_refusals(dut):
    env = await new_env(dut)
    num_rx, num_streams, max_sc = build()
    a = first_pass(0x60)
    await env.push(a)
    await settle(env, 1)

    async def refused(packet, chain_err):
        await env.push(packet)
        await quiet(env, 2)
        want = ST_DESC_ERR | (ST_CHAIN_ERR if chain_err else 0)
        status = await env.status()
        assert status & (ST_DESC_ERR | ST_CHAIN_ERR | ST_OVERFLOW) == want, \
            f"STATUS 0x{status:04x} for {packet.pkt_id:#x}, expected 0x{want:04x}"
        await check_model(env)
        await clear_all(env)

    async def accepted(packet):
        await env.push(packet)
        await quiet(env, 2)
        status = await env.status()
        assert status & (ST_DESC_ERR | ST_CHAIN_ERR | ST_OVERFLOW) == 0, \
            f"STATUS 0x{status:04x} for {packet.pkt_id:#x}, expected it accepted"

    # reuse of the retained first pass's ID, for a first pass and for a repass
    await refused(first_pass(0x60, keep=0), True)
    await refused(repass_of(a, 0x60), True)

    # repass naming no chain, then a repass with no symbols
    stray = repass_of(a, 0x61)
    stray.source_id = 0x7F
    await refused(stray, True)
    await refused(repass_of(a, 0x61, num_sym=0), False)

    # priors: LLR scale 0 refused in either mode
    p = repass_of(a, 0x62)
    p.llr_scale = 0
    await refused(p, False)
    p = Packet(0x63, num_sc=2, num_sym=1)
    p.prior = 1
    p.llr_scale = 0
    await refused(p, False)

    # an MMSE first pass and a repass of its chain take PRIOR
    m = Packet(0x64, num_sc=2, num_sym=1)
    m.keep = 1
    m.prior = 1
    await accepted(m)
    await settle(env, 2)
    p = repass_of(m, 0x65, prior=1, keep=0)
    p.llr_scale = 0
    await refused(p, False)
    p.llr_scale = 0x10
    await accepted(p)
    await settle(env, 3)
    await check_model(env)
    assert [entry["pkt_id"] for entry in env.model.completions[-2:]] == [0x64, 0x65]

    # repass after the end is queued, then of the closed chain
    env.allow_take = False
    await env.push(repass_of(a, 0x66, keep=0))
    await quiet(env)
    await refused(repass_of(a, 0x67), True)
    env.allow_take = True
    await settle(env, 4)
    await refused(repass_of(a, 0x67), True)
    assert env.model.closed == [0x64, 0x60]

    # a repass of a released chain whose pass still runs
    b = first_pass(0x68, num_sc=4, num_sym=2)
    await env.push(b)
    await settle(env, 5)
    env.vector_gap = 4
    await env.push(repass_of(b, 0x69, num_sym=20, keep=1))
    await env.wait_for(lambda: env.seq is not None and env.seq["pkt_id"] == 0x69)
    await env.release(0x68)
    await refused(repass_of(b, 0x6A), True)
    await settle(env, 6)
    await check_model(env)
    assert env.model.completions[-1]["outcome"] == OK and env.model.completions[-1]["retained"] == 0


@cocotb.test(**WATCHDOG)
async def two_chains_open(dut):
    env = await new_env(dut)
    a = first_pass(0x70)
    b = first_pass(0x71)
    await env.push(a)
    await env.push(b)
    await settle(env, 2)
    await check_model(env)
    chains = await env.read("CHAINS")
    assert (chains & 0xFFFF, chains >> 16) == (0x1170, 0x1971), hex(chains)

    # neither chain has its end queued: every first pass is refused
    for keep in (1, 0):
        await env.push(first_pass(0x72, keep=keep))
        await quiet(env, 2)
        assert await env.status() & (ST_DESC_ERR | ST_CHAIN_ERR) == ST_DESC_ERR | ST_CHAIN_ERR
        await clear_all(env)
    await check_model(env)

    # with B's end queued a first pass without KEEP is accepted, one with KEEP is not
    env.allow_take = False
    await env.push(repass_of(b, 0x73, keep=0))
    await env.push(first_pass(0x74, keep=1))
    await quiet(env, 2)
    assert await env.status() & ST_CHAIN_ERR
    await clear_all(env)
    await env.push(first_pass(0x74, keep=0))
    await quiet(env, 2)
    assert await env.status() & (ST_DESC_ERR | ST_CHAIN_ERR) == 0
    await check_model(env)
    env.allow_take = True
    await settle(env, 4)
    await check_model(env)
    assert env.started[-1][:2] == (0x74, 1)

    # the free slot 1 takes the next chain
    c = first_pass(0x75)
    await env.push(c)
    await settle(env, 5)
    await check_model(env)
    assert (await env.read("CHAINS")) >> 16 & 0x1FFF == 0x1975
    await env.release(0x70)
    await env.release(0x75)
    await check_model(env)
    assert await env.read("CHAINS") & 0x01000100 == 0


@cocotb.test(**WATCHDOG)
async def release_against_take(dut):
    env = await new_env(dut)
    a = first_pass(0x80)
    await env.push(a)
    await settle(env, 1)
    env.allow_take = False
    await env.push(repass_of(a, 0x81, keep=1))
    await env.wait_for(lambda: int(dut.det_head_valid.value) and int(dut.det_head_ready.value))

    # the sequencer takes the ready repass in the cycle the release acts
    env.at_setup(REGS["RELEASE"], 2, {"head_take": 1})
    await env.release(0x80)
    await env.clocks(3)
    assert env.taken[-1][:2] == (0x81, 1)
    assert env.events[("take", 0x81)] == env.events[("release", 0x80)]
    env.allow_take = True
    await settle(env, 2)
    await check_model(env)
    assert env.model.completions[1]["outcome"] == DRAINED
    assert (await env.levels())["bank0"] == BANK_FREE


@cocotb.test(**WATCHDOG)
async def release_against_starts(dut):
    env = await new_env(dut)
    a = first_pass(0x90)
    await env.push(a)
    await settle(env, 1)

    # a repass leaves the descriptor queue in the cycle the release acts: it drains
    env.allow_start = False
    await env.push(Packet(0x91, num_sc=2, num_sym=1))
    await env.push(repass_of(a, 0x92, keep=1))
    await quiet(env)
    env.at_setup(REGS["RELEASE"], 1, {"noise_ready": 1})
    await env.release(0x90)
    await env.clocks(3)
    assert env.repass_starts == [0x92]
    assert env.events[("start", 0x92)] == env.events[("release", 0x90)]
    env.allow_start = True
    await settle(env, 3)
    await check_model(env)
    assert env.model.completions[2]["outcome"] == DRAINED

    # a first pass starts in the cycle its chain is released: it drains and its bank never readies
    env.allow_start = False
    await env.push(first_pass(0x93, num_sc=4, num_sym=1))
    await quiet(env)
    env.at_setup(REGS["RELEASE"], 2, {"noise_ready": 1})
    await env.release(0x93)
    await env.clocks(3)
    assert env.started[-1][0] == 0x93
    assert env.events[("start", 0x93)] == env.events[("release", 0x93)]
    bank = env.started[-1][1]
    log_length = len(env.bank_log[bank]) - 1
    env.allow_start = True
    await settle(env, 4)
    await env.wait_for(lambda: env.bank_log[bank][-1] == BANK_FREE)
    assert env.bank_log[bank][log_length:] == [BANK_FILLING, BANK_FREE]
    await check_model(env)
    assert env.model.completions[3]["outcome"] == DRAINED


@cocotb.test(**WATCHDOG)
async def push_against_repass_start(dut):
    env = await new_env(dut)
    a = first_pass(0xD0)
    await env.push(a)
    await settle(env, 1)

    # X waits for its noise beat, A's end and B's first pass queue behind it
    env.allow_start = False
    await env.push(Packet(0xD1, num_sc=2, num_sym=1))
    await env.push(repass_of(a, 0xD2, keep=0))
    await env.push(first_pass(0xD3))
    await quiet(env)
    assert await env.status() & (ST_DESC_ERR | ST_CHAIN_ERR) == 0

    # C is pushed in the cycle A's end starts: A's end was queued at its push, so C is accepted
    c = first_pass(0xD4, keep=0)
    desc0, desc1, desc2 = c.regs()
    await env.write("DESC0", desc0)
    await env.write("DESC1", desc1)
    await env.write("DESC2", desc2)
    env.packets[0xD4] = c
    env.at_setup(REGS["PUSH"], 1, {"noise_ready": 1})
    await env.write("PUSH", 1)
    await quiet(env, 2)
    assert env.events[("start", 0xD2)] == env.events[("push", 0xD4)]
    assert await env.status() & (ST_DESC_ERR | ST_CHAIN_ERR) == 0
    env.allow_start = True
    await settle(env, 5)
    await check_model(env)
    assert env.model.closed == [0xD0]


async def stage(env, packet):
    desc0, desc1, desc2 = packet.regs()
    await env.write("DESC0", desc0)
    await env.write("DESC1", desc1)
    await env.write("DESC2", desc2)
    env.packets[packet.pkt_id] = packet


async def drain_all(env, limit=400):
    """Pop every completion as it arrives until the model has nothing outstanding."""
    for _ in range(limit):
        model = env.model
        if not model.desc and not model.order and not model.cmpl:
            break
        if model.cmpl:
            expected = model.cmpl[0]
            entry = await env.pop_completion()
            assert entry is not None, f"completion {expected} missing"
            await quiet(env, 2)
            compare_completion(entry, expected)
        else:
            await env.clocks(8)
    else:
        raise AssertionError(f"still outstanding: {env.model.desc} {env.model.order}")
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def full_queue_against_repass_start(dut):
    # Pushes and pops act at least two cycles apart, so a full queue never meets a push in the
    # cycle its head repass leaves. The push is swept through the cycles on either side instead.
    env = await new_env(dut)
    seen = {}

    # HEAD BECOMES A REPASS BEHIND A FIRST PASS
    for step, delay in enumerate((1, 2, 3)):
        base = 0x40 + 0x10 * step
        a = first_pass(base)
        await env.push(a)
        await settle(env, len(env.model.completions) + 1)
        env.allow_start = False
        head = Packet(base + 1, num_sc=2, num_sym=1)
        repass = repass_of(a, base + 2, keep=0)
        fill = [Packet(base + 3 + n, num_sc=2, num_sym=1) for n in range(6)]
        for packet in [head, repass, *fill]:
            await env.push(packet)
        await quiet(env)
        assert (await env.levels())["desc"] == 8
        await check_model(env, completions=False)

        late = Packet(base + 9, num_sc=2, num_sym=1)
        await stage(env, late)
        env.at_setup(REGS["PUSH"], delay, {"noise_ready": 1})
        await env.write("PUSH", 1)
        await quiet(env)
        push_at = env.events[("push", late.pkt_id)]
        level = env.push_levels[late.pkt_id]
        left = {pkt_id for (kind, pkt_id), cycle in env.events.items()
                if kind == "start" and cycle == push_at}
        seen[(level, tuple(sorted(left)))] = delay
        status = await env.status()
        assert env.events[("start", repass.pkt_id)] == env.events[("start", head.pkt_id)] + 1
        if delay == 1:
            assert (level, left) == (7, {repass.pkt_id}), (level, left)
            assert status & ST_OVERFLOW == 0
        elif delay == 2:
            assert (level, left) == (8, {head.pkt_id}), (level, left)
            assert status & ST_OVERFLOW == 0
        else:
            assert (level, left) == (8, set()), (level, left)
            assert status & ST_OVERFLOW
        assert status & (ST_DESC_ERR | ST_CHAIN_ERR) == 0
        assert (await env.levels())["desc"] == (6 if delay == 3 else 7)
        await check_model(env, completions=False)
        env.allow_start = True
        await drain_all(env)
        await clear_all(env)
        started = [pkt_id for pkt_id in env.start_order if base <= pkt_id < base + 0x10]
        assert started == [a.pkt_id, head.pkt_id] + [f.pkt_id for f in fill] + (
            [] if delay == 3 else [late.pkt_id])

    # REPASS HELD AT THE HEAD BY EIGHT UNREAD COMPLETIONS
    a = first_pass(0x80)
    await env.push(a)
    await settle(env, len(env.model.completions) + 1)
    for n in range(7):
        await env.push(Packet(0x81 + n, num_sc=2, num_sym=1))
    await env.wait_for(lambda: len(env.model.cmpl) == 8)
    repass = repass_of(a, 0x88, keep=0)
    await env.push(repass)
    for n in range(7):
        await env.push(Packet(0x89 + n, num_sc=2, num_sym=1))
    await quiet(env, 20)
    assert (await env.levels())["desc"] == 8
    await check_model(env, completions=False)

    # pushed into the full queue before the pop: dropped
    await env.push(Packet(0x90, num_sc=2, num_sym=1))
    await quiet(env)
    assert env.push_levels[0x90] == 8
    assert await env.status() & ST_OVERFLOW
    await check_model(env, completions=False)
    await clear_all(env)

    # pop and push back to back: the repass leaves between them and the push is taken
    late = Packet(0x91, num_sc=2, num_sym=1)
    await stage(env, late)
    await env.apb.wait()
    env.apb.write_nowait(REGS["CMPL_POP"], 1)
    env.apb.write_nowait(REGS["PUSH"], 1)
    await quiet(env)
    pop_at = env.pop_cycles[-1]
    push_at = env.events[("push", late.pkt_id)]
    assert push_at == pop_at + 2, (pop_at, push_at)
    assert pop_at < env.events[("start", repass.pkt_id)] < push_at
    level = env.push_levels[late.pkt_id]
    seen[(level, ())] = "pop"
    assert level == 7
    assert await env.status() & (ST_OVERFLOW | ST_DESC_ERR | ST_CHAIN_ERR) == 0
    levels = await env.levels()
    assert (levels["desc"], levels["started"] + levels["cmpl"]) == (8, 8), levels
    await check_model(env, completions=False)
    await drain_all(env)
    assert env.model.closed[-1] == 0x80
    assert [pkt_id for pkt_id in env.start_order if pkt_id >= 0x80] == [
        0x80, *range(0x81, 0x88), *range(0x89, 0x90), 0x91]
    assert env.repass_starts[-1] == 0x88
    dut._log.info(f"push level and packets leaving in the push's cycle: {seen}")


@cocotb.test(**WATCHDOG)
async def release_against_bank_release(dut):
    env = await new_env(dut)
    a = first_pass(0xA0)
    await env.push(a)
    await settle(env, 1)
    env.manual_release = True
    await env.push(repass_of(a, 0xA1, keep=1))
    await env.wait_for(lambda: env.held_releases)
    bank = env.held_releases.pop()

    # the bank release after A' meets the release of its chain: the bank goes free
    env.at_setup(REGS["RELEASE"], 2, {"bank_release": 1, "release_bank": bank})
    await env.release(0xA0)
    await settle(env, 2)
    assert env.events[("bank_release", bank)] == env.events[("release", 0xA0)]
    await check_model(env)
    assert env.model.completions[1]["retained"] == 0
    assert (await env.levels())[f"bank{bank}"] == BANK_FREE

    # a repass pushed as its chain's end releases the bank is refused
    b = first_pass(0xA2)
    env.manual_release = False
    await env.push(b)
    await settle(env, 3)
    env.manual_release = True
    await env.push(repass_of(b, 0xA3, keep=0))
    await env.wait_for(lambda: env.held_releases)
    bank = env.held_releases.pop()
    p = repass_of(b, 0xA4)
    desc0, desc1, desc2 = p.regs()
    await env.write("DESC0", desc0)
    await env.write("DESC1", desc1)
    await env.write("DESC2", desc2)
    env.packets[0xA4] = p
    env.at_setup(REGS["PUSH"], 2, {"bank_release": 1, "release_bank": bank})
    await env.write("PUSH", 1)
    await quiet(env, 2)
    assert await env.status() & (ST_CHAIN_ERR | ST_CHAIN_CLOSED) == ST_CHAIN_ERR | ST_CHAIN_CLOSED
    await settle(env, 4)
    await check_model(env)

    # a first pass with KEEP pushed while one of two chains closes is judged with both open
    env.manual_release = False
    c, d = first_pass(0xA5), first_pass(0xA6)
    await env.push(c)
    await env.push(d)
    await settle(env, 6)
    env.manual_release = True
    await env.push(repass_of(c, 0xA7, keep=0))
    await env.wait_for(lambda: env.held_releases)
    bank = env.held_releases.pop()
    p = first_pass(0xA8)
    desc0, desc1, desc2 = p.regs()
    await env.write("DESC0", desc0)
    await env.write("DESC1", desc1)
    await env.write("DESC2", desc2)
    env.packets[0xA8] = p
    env.at_setup(REGS["PUSH"], 2, {"bank_release": 1, "release_bank": bank})
    await env.write("PUSH", 1)
    await quiet(env, 2)
    assert await env.status() & ST_CHAIN_ERR
    await settle(env, 7)
    await check_model(env)

    # a first pass is released as its single subcarrier retires: the bank goes free, never ready
    env.manual_release = False
    env.hold_retires = True
    e = first_pass(0xA9, num_sc=1, num_sym=2)
    await env.push(e)
    await env.wait_for(lambda: env.retires and env.retires[0][2] == 0xA9
                       and env.retires[0][0] < env.cycle)
    bank = env.retires[0][1]
    log_length = len(env.bank_log[bank]) - 1
    env.at_setup(REGS["RELEASE"], 1, {"_hold_retires": False})
    await env.release(0xA9)
    await settle(env, 8)
    assert env.events[("last_retire", bank)] == env.events[("release", 0xA9)]
    assert env.bank_log[bank][log_length:] == [BANK_FILLING, BANK_FREE]
    await check_model(env)
    assert env.model.completions[-1]["outcome"] == DRAINED


@cocotb.test(**WATCHDOG)
async def prior_frame_error(dut):
    env = await new_env(dut)
    env.vector_gap = 3
    a = first_pass(0xB0, num_sc=3, num_sym=3)
    await env.push(a)
    await settle(env, 1)
    env.prior_frame_at = 0
    await env.push(repass_of(a, 0xB1, num_sym=4, keep=1))
    await env.push(repass_of(a, 0xB2, keep=0))
    await settle(env, 3)
    await check_model(env)
    assert [entry["prior_frame"] for entry in env.model.completions] == [0, 1, 0]
    assert (await env.read("FRAME_ID") >> 16) & 0xFF == 0xB1


@cocotb.test(**WATCHDOG)
async def reset_with_chains_open(dut):
    env = await new_env(dut)
    a, b = first_pass(0xC0), first_pass(0xC1)
    await env.push(a)
    await env.push(b)
    await settle(env, 2)
    env.allow_take = False
    await env.push(repass_of(a, 0xC2, keep=1))
    await quiet(env)
    await env.apb.wait()
    dut.rst_n.value = 0
    await env.clocks(3)
    dut.rst_n.value = 1
    await env.clocks(1)
    env.allow_take = True
    assert await env.read("CHAINS") == 0
    assert await env.read("LEVELS") == 0
    assert await env.status() == 0

    # the chains are gone: a repass is refused, the names are free
    await env.push(repass_of(a, 0xC3))
    await quiet(env, 2)
    assert await env.status() & (ST_DESC_ERR | ST_CHAIN_ERR) == ST_DESC_ERR | ST_CHAIN_ERR
    await clear_all(env)
    await env.push(first_pass(0xC0, keep=0))
    await env.push(first_pass(0xC1))
    await settle(env, 2)
    await check_model(env)


@cocotb.test(**WATCHDOG)
async def random_chains(dut):
    rng = random.Random(11)
    env = await new_env(dut)
    next_id = 0
    firsts = {}
    popped = 0

    async def pop_one():
        nonlocal popped
        entry = await env.pop_completion()
        if entry is not None:
            await quiet(env, 1)
            compare_completion(entry, env.model.completions[popped])
            popped += 1
        return entry

    kinds = {"push": 0, "release": 0, "abort": 0}
    for _ in range(120):
        env.vector_gap = rng.choice([1, 2, 3])
        env.allow_take = rng.random() < 0.8
        roll = rng.random()
        model = env.model
        open_slots = [s for s in model.slots if s.open and not s.released and not s.end]
        stray = rng.random() < 0.1  # a repass of any earlier first pass, mostly refused
        if roll < 0.35 or not firsts or (roll < 0.75 and not open_slots and not stray):
            packet = first_pass(next_id, num_sc=rng.randint(1, 5), num_sym=rng.randint(1, 3),
                                keep=int(rng.random() < 0.6))
            firsts[next_id] = packet
        elif roll < 0.75:
            name = rng.choice(list(firsts) if stray else [s.name for s in open_slots])
            packet = repass_of(firsts[name], next_id, num_sym=rng.randint(1, 4),
                               keep=int(rng.random() < 0.6), prior=rng.randint(0, 1))
        else:
            packet = None
        if packet is not None and len(model.desc) < 8:
            next_id = (next_id + 1) % 256
            await env.push(packet)
            kinds["push"] += 1
        elif roll < 0.87 and (open_slots or firsts):
            await env.release(rng.choice([s.name for s in open_slots] or list(firsts)))
            kinds["release"] += 1
        elif model.order or model.desc:
            target = rng.choice([p.pkt_id for p in model.order + model.desc])
            await env.abort(target, rng.random() < 0.7)
            kinds["abort"] += 1
        await pop_one()
        await env.clocks(rng.randint(0, 40))
        env.check_model()
    env.allow_take = True
    for name in [s.name for s in env.model.slots if s.open and not s.released]:
        await env.release(name)
    for _ in range(2000):
        if not env.model.order and not env.model.desc:
            break
        if await pop_one() is None:
            await env.clocks(10)
    await quiet(env, 20)
    while await pop_one() is not None:
        pass
    await check_model(env)
    dut._log.info(f"random chains: {popped} completions, {kinds}, chains closed {env.model.closed}")
    assert popped == len(env.model.completions) > 40, popped
    assert min(kinds.values()) > 5, kinds
    outcomes = {entry["outcome"] for entry in env.model.completions}
    assert outcomes == {OK, ABORTED, DRAINED}, outcomes
    assert len(env.model.closed) > 5, env.model.closed


BUILDS = {"small": (4, 4, 256), "large": (8, 8, 1024), "proof": (2, 2, 16)}


@pytest.mark.parametrize("build", list(BUILDS))
def test_job_ctrl(build):
    num_rx, num_streams, max_sc = BUILDS[build]
    run(f"job_ctrl_{build}", "gmd_job_ctrl_tb",
        ["rtl/gmd_pkg.sv", "rtl/if/gmd_pre_ctrl_if.sv", "rtl/if/gmd_bank_if.sv",
         "rtl/if/gmd_det_ctrl_if.sv", "rtl/if/gmd_cmpl_if.sv", "rtl/lib/gmd_fifo.sv",
         "rtl/units/gmd_job_pkg.sv", "rtl/units/gmd_apb_regs.sv",
         "rtl/units/gmd_job_desc_queue.sv", "rtl/units/gmd_job_order.sv",
         "rtl/units/gmd_job_banks.sv", "rtl/units/gmd_job_chains.sv", "rtl/units/gmd_job_ctrl.sv",
         "dv/checkers/gmd_fifo_chk.sv", "dv/checkers/gmd_job_ctrl_chk.sv",
         "dv/unit/job_ctrl/gmd_job_ctrl_tb.sv"],
        "test_job_ctrl", Path(__file__).parent,
        parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams, "MAX_SUBCARRIERS": max_sc},
        plusargs=[f"+NUM_RX={num_rx}", f"+NUM_STREAMS={num_streams}",
                  f"+MAX_SUBCARRIERS={max_sc}"])
