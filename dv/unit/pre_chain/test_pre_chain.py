"""Preprocessing chain from the channel port to the state memory, MMSE and DRSD packets back to back."""

from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common.runner import REPO, RTL_ROOT, rtl_files, run
from common.watchdog import WATCHDOG
from gmd_model import channels, drsd, state
from gmd_model.descriptor import Build, Descriptor, channel_beats
from gmd_model.formats import MODE_DRSD
from gmd_model.packet import REG_FLOOR_RESET, preprocess

ILL_SHIFT = 2
BANK_FREE, BANK_FILLING, BANK_READY, BANK_DRAINING = range(4)

# desc_t fields, most significant first
DESC_FIELDS = [("pkt_id", 8), ("mode", 1), ("counter_hyp", 1), ("pair", 1), ("keep", 1), ("prior", 1),
               ("repass", 1), ("source_id", 8), ("num_streams", 4), ("num_rx", 4), ("qam", 24),
               ("num_sc", 11), ("num_sym", 12), ("llr_scale", 8)]


def pack_desc(desc):
    qam = sum(int(code) << (3 * s) for s, code in enumerate(desc.qam[:8]))
    values = dict(vars(desc), qam=qam, pair=getattr(desc, "pair", 0))
    word = 0
    for name, width in DESC_FIELDS:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


class Packet:
    def __init__(self, build, pkt_id, mode, num_streams, num_sc, snr_db, rho=0.0, pair=0):
        name = f"pre chain {pkt_id} {mode} {num_streams}"
        qam = [1 + s % 3 for s in range(num_streams)] if mode == MODE_DRSD else [4] * num_streams
        link = channels.make_link(name, build.num_rx, num_streams, 2, num_sc, 1, snr_db, rho=rho, fit="h")
        self.desc = Descriptor(pkt_id=pkt_id, mode=mode, num_streams=num_streams, num_rx=build.num_rx, qam=qam,
                               num_sc=num_sc, num_sym=1, pair=pair)
        self.pre = preprocess(self.desc, link.noise_port, link.h_port, build, floor=REG_FLOOR_RESET,
                              ill_shift=ILL_SHIFT)
        self.beats = channel_beats(link.noise_port, link.h_port, build.num_rx)
        self.bank = None
        self.retired = 0

    @property
    def drsd(self):
        return self.desc.mode == MODE_DRSD


class Chain:
    """Channel stream and a job control stand-in, one step per clock cycle."""

    def __init__(self, dut, build):
        self.dut = dut
        self.build = build
        self.cycle = 0
        self.queue = []
        self.started = []
        self.stream = []  # (packet, tdata, tlast) not yet taken
        self.bank_owner = [None, None]
        self.bank_state = [BANK_FREE, BANK_FREE]
        self.writes = []
        self.orders = []
        self.rotations = []
        self.retires = []
        self.frame_errors = 0

    async def start(self):
        dut = self.dut
        for name in ("rst_n", "start", "head_valid", "s_axis_chan_tvalid", "rd_req"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for _ in range(4):
            await self.step(reset=True)

    def push(self, packet):
        self.queue.append(packet)
        self.stream += [(packet, tdata, tlast) for tdata, tlast in packet.beats]

    def bank_free(self, bank):
        owner = self.bank_owner[bank]
        return owner is None or owner.retired == owner.desc.num_sc

    async def step(self, reset=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.rst_n.value = int(not reset)

        # packet start, bank 0 first, as job control does
        dut.start.value = 0
        if not reset and self.queue and int(dut.noise_ready.value):
            free = [bank for bank in (0, 1) if self.bank_free(bank)]
            if free:
                packet = self.queue.pop(0)
                packet.bank = free[0]
                self.bank_owner[packet.bank] = packet
                self.bank_state[packet.bank] = BANK_FILLING
                self.started.append(packet)
                dut.start.value = 1
                dut.start_bank.value = packet.bank
                dut.start_floor.value = REG_FLOOR_RESET
                dut.start_ill_shift.value = ILL_SHIFT
        dut.head_valid.value = int(bool(self.queue))
        dut.head_desc.value = pack_desc(self.queue[0].desc) if self.queue else 0
        dut.bank_state.value = self.bank_state[0] | self.bank_state[1] << 2

        # channel stream, offered on every cycle while beats remain
        if self.stream and not reset:
            _, tdata, tlast = self.stream[0]
            dut.s_axis_chan_tvalid.value = 1
            dut.s_axis_chan_tdata.value = tdata
            dut.s_axis_chan_tlast.value = tlast
        else:
            dut.s_axis_chan_tvalid.value = 0
            dut.s_axis_chan_tdata.value = 0
            dut.s_axis_chan_tlast.value = 0

        await ReadOnly()
        if reset:
            return
        if self.stream and int(dut.s_axis_chan_tready.value):
            self.stream.pop(0)
        self.frame_errors += int(dut.frame_err.value)
        if int(dut.wr_valid.value):
            self.writes.append({"cycle": self.cycle, "bank": int(dut.wr_bank.value), "sc": int(dut.wr_sc.value),
                                "word": int(dut.wr_word.value), "data": dut.wr_data.value.to_unsigned(),
                                "last_sc": int(dut.wr_last_sc.value), "ill": int(dut.wr_ill.value)})
        if int(dut.order_valid.value):
            self.orders.append((self.cycle, int(dut.order_sc.value)))
        if int(dut.chol_valid.value):
            self.rotations.append((self.cycle, int(dut.chol_rot.value)))
        if int(dut.retire.value):
            bank = int(dut.retire_bank.value)
            owner = self.bank_owner[bank]
            owner.retired += 1
            self.retires.append((self.cycle, bank, int(dut.retire_last.value), int(dut.retire_ill.value)))
            if int(dut.retire_last.value):
                self.bank_state[bank] = BANK_READY

    async def run_until_retired(self, limit=40000):
        for _ in range(limit):
            await self.step()
            if not self.queue and not self.stream and all(p.retired == p.desc.num_sc for p in self.started):
                return
        raise AssertionError(f"packets not retired after {limit} cycles")

    async def read_back(self, packet):
        """Both words of every subcarrier of a packet from its bank, now draining."""
        dut = self.dut
        self.bank_state[packet.bank] = BANK_DRAINING
        await FallingEdge(dut.clk)
        dut.bank_state.value = self.bank_state[0] | self.bank_state[1] << 2
        requests = [(sc, word) for sc in range(packet.desc.num_sc) for word in (0, 1)]
        pending = list(requests)
        got = []
        for _ in range(len(requests) + 20):
            await FallingEdge(dut.clk)
            if pending:
                sc, word = pending.pop(0)
                dut.rd_req.value = 1
                dut.rd_bank.value = packet.bank
                dut.rd_sc.value = sc
                dut.rd_word.value = word
            else:
                dut.rd_req.value = 0
            await ReadOnly()
            if int(dut.rd_rsp_valid.value):
                got.append(dut.rd_rsp_data.value.to_unsigned())
        await FallingEdge(dut.clk)
        dut.rd_req.value = 0
        assert len(got) == len(requests), f"{len(got)} read responses for {len(requests)} reads"
        return [(got[2 * sc], got[2 * sc + 1]) for sc in range(packet.desc.num_sc)]


def field_differences(build, packet, have, want):
    """Names of the state fields that differ, for the failure message."""
    if packet.drsd:
        got = drsd.unpack_state(*have, build.num_rx)
        model = drsd.unpack_state(*want, build.num_rx)
        names = [name for name in ("hw_mant", "hw_exp", "e", "lambda_d", "lambda_inv", "ill")
                 if got[name] != model[name]]
        names += [f"rotation {r} {name}" for r in range(drsd.ROTATIONS) for name in model["rots"][r]
                  if got["rots"][r][name] != model["rots"][r][name]]
        return names
    got = state.unpack_words(have, build.num_rx, build.num_streams)
    model = state.unpack_words(want, build.num_rx, build.num_streams)
    names = [f"stream {s} {name}" for s, (a, b) in enumerate(zip(got.streams, model.streams))
             for name in ("g", "g_exp", "bias", "noise") if getattr(a, name) != getattr(b, name)]
    names += [name for name in ("order", "ill", "c_sh") if getattr(got, name) != getattr(model, name)]
    names += [f"coupling {pair}" for pair, value in model.coupling.items() if got.coupling[pair] != value]
    return names


def check_writes(chain):
    build = chain.build
    expected = [(packet, sc) for packet in chain.started for sc in range(packet.desc.num_sc)]
    assert len(chain.writes) == 2 * len(expected), f"{len(chain.writes)} writes for {len(expected)} subcarriers"
    failures = []
    for index, (packet, sc) in enumerate(expected):
        pair = chain.writes[2 * index:2 * index + 2]
        label = f"packet {packet.desc.pkt_id} ({'DRSD' if packet.drsd else 'MMSE'}) sc {sc}"
        for word, write in enumerate(pair):
            want = {"bank": packet.bank, "sc": sc, "word": word, "last_sc": int(sc == packet.desc.num_sc - 1)}
            seen = {key: write[key] for key in want}
            if seen != want:
                failures.append(f"{label} word {word}: {seen} != {want}")
        have = (pair[0]["data"], pair[1]["data"])
        want = tuple(packet.pre.words[sc])
        if have != want:
            failures.append(f"{label}: differs from the model in {field_differences(build, packet, have, want)}")
        if pair[1]["ill"] != int(packet.pre.ill[sc]) or pair[0]["ill"]:
            failures.append(f"{label}: state_wr.ill {pair[1]['ill']} != model {int(packet.pre.ill[sc])}")
    assert not failures, "\n".join(failures[:40])


def make_packets(build, plan):
    """Packets from (mode, subcarriers) pairs, DRSD stream counts cycling from 1 to the largest.

    A DRSD entry may add the pair bit and a stream count, (mode, subcarriers, pair, streams).
    """
    streams = min(drsd.LAYERS, build.num_streams)
    packets = []
    for index, (mode, num_sc, *form) in enumerate(plan):
        if mode == MODE_DRSD and form:
            pair, num_streams = form
            packets.append(Packet(build, index, MODE_DRSD, num_streams, num_sc, 25 + index, rho=0.5, pair=pair))
        elif mode == MODE_DRSD:
            packets.append(Packet(build, index, MODE_DRSD, 1 + (index // 2) % streams, num_sc, 25 + index))
        else:
            packets.append(Packet(build, index, 0, build.num_streams, num_sc, 20 + index, rho=0.5))
    return packets


async def run_chain(dut, plan):
    build = Build(int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"]),
                  int(cocotb.plusargs["max_sc"]))
    chain = Chain(dut, build)
    await chain.start()
    packets = make_packets(build, plan)
    for packet in packets:
        chain.push(packet)
    await chain.run_until_retired()

    check_writes(chain)
    assert chain.frame_errors == 0
    drsd_count = sum(packet.desc.num_sc for packet in packets if packet.drsd)
    assert len(chain.orders) == drsd_count, f"{len(chain.orders)} orders for {drsd_count} DRSD subcarriers"
    assert len(chain.rotations) == drsd.ROTATIONS * drsd_count
    cycles = [write["cycle"] for write in chain.writes]
    assert min(b - a for a, b in zip(cycles, cycles[1:])) >= 4

    # retirement, and the last packet of each bank read back from the memory
    assert len(chain.retires) == sum(packet.desc.num_sc for packet in packets)
    for packet in packets[-2:]:
        stored = await chain.read_back(packet)
        for sc, pair in enumerate(stored):
            assert pair == tuple(packet.pre.words[sc]), f"packet {packet.desc.pkt_id} sc {sc} stored wrong"


@cocotb.test(**WATCHDOG)
async def modes_back_to_back(dut):
    """MMSE and DRSD packets alternating on the channel port with no gap: every state word against the model.
    The MMSE packets are long enough that a bank is free again before its next packet needs it."""
    await run_chain(dut, [(0, 40), (MODE_DRSD, 32), (0, 40), (MODE_DRSD, 32)])


@cocotb.test(**WATCHDOG)
async def drsd_ring_reuse(dut):
    """A short DRSD packet and a DRSD packet past 32 subcarriers, each followed at once by another packet,
    whose first subcarriers reach the Cholesky unit's ring before the DRSD orders do."""
    await run_chain(dut, [(MODE_DRSD, 6), (0, 6), (MODE_DRSD, 40), (0, 6)])


@cocotb.test(**WATCHDOG)
async def pair_packets(dut):
    """Pair packets of 4, 3 and 2 streams between MMSE and one-stream DRSD packets, with no gap."""
    await run_chain(dut, [(MODE_DRSD, 20, 1, 4), (0, 40), (MODE_DRSD, 20, 1, 3), (MODE_DRSD, 12, 0, 3),
                          (MODE_DRSD, 12, 1, 2), (0, 40)])


def sources():
    listed = [str(path) for path in rtl_files() if not str(path).endswith("gmd_top.sv")]
    drsd_dir = RTL_ROOT / "rtl" / "units" / "drsd"
    extra = [drsd_dir / "gmd_perm_chol_pkg.sv", drsd_dir / "gmd_perm_chol_layer.sv",
             drsd_dir / "gmd_perm_chol_exp.sv", drsd_dir / "gmd_perm_chol.sv",
             RTL_ROOT / "rtl" / "units" / "inverter" / "gmd_inv_drsd_pack.sv"]
    packages = [str(path) for path in extra if path.name.endswith("_pkg.sv") and str(path) not in listed]
    modules = [str(path) for path in extra if not path.name.endswith("_pkg.sv") and str(path) not in listed]
    first_unit = next(index for index, path in enumerate(listed) if "/if/" in path)
    checkers = [str(REPO / "dv" / "checkers" / f"{name}_chk.sv")
                for name in ("gmd_chan_ingest", "gmd_gram_array", "gmd_inverter", "gmd_inv_cpl",
                             "gmd_state_mem", "gmd_ldl_core", "gmd_perm_chol")
                if (REPO / "dv" / "checkers" / f"{name}_chk.sv").exists()]
    return (listed[:first_unit] + packages + listed[first_unit:] + modules + checkers
            + ["dv/unit/pre_chain/gmd_pre_chain_tb.sv"])


BUILDS = {"large": (8, 8, 1024), "small": (4, 4, 256)}


CASES = [pytest.param("modes_back_to_back"), pytest.param("drsd_ring_reuse"), pytest.param("pair_packets")]


@pytest.mark.parametrize("case", CASES)
@pytest.mark.parametrize("build", list(BUILDS))
def test_pre_chain(build, case):
    num_rx, num_streams, max_sc = BUILDS[build]
    run(f"pre_chain_{build}", "gmd_pre_chain_tb", sources(), "test_pre_chain", Path(__file__).parent,
        parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams, "MAX_SUBCARRIERS": max_sc},
        plusargs=[f"+num_rx={num_rx}", f"+num_streams={num_streams}", f"+max_sc={max_sc}"], testcase=case)
