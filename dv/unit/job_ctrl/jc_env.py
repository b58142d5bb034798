"""Stand-ins for ingest, state memory, sequencer and assembler around gmd_job_ctrl_tb."""

import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from unit.job_ctrl.jc_model import JobModel, unpack_staging

REPO = Path(__file__).resolve().parents[3]

# Register addresses and fields come from the C header, so the tests also check it.
REGS = {}
for name, value in re.findall(r"#define\s+(GMD_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b",
                              (REPO / "doc" / "gmd_regs.h").read_text()):
    REGS[name[4:]] = int(value, 0)

BANK_FREE, BANK_FILLING, BANK_READY, BANK_DRAINING = 0, 1, 2, 3

MEM_LATENCY = 5  # sc_issue to retire
DET_LATENCY = 4  # vector taken to record


def desc_fields(value):
    """Unpack gmd_pkg::desc_t."""
    return {
        "llr_scale": value & 0xFF,
        "num_sym": (value >> 8) & 0xFFF,
        "num_sc": (value >> 20) & 0x7FF,
        "qam": (value >> 31) & 0xFFFFFF,
        "num_rx": (value >> 55) & 0xF,
        "num_streams": (value >> 59) & 0xF,
        "source_id": (value >> 63) & 0xFF,
        "repass": (value >> 71) & 1,
        "prior": (value >> 72) & 1,
        "keep": (value >> 73) & 1,
        "pair": (value >> 74) & 1,
        "counter_hyp": (value >> 75) & 1,
        "mode": (value >> 76) & 1,
        "pkt_id": (value >> 77) & 0xFF,
    }


# Writable bits of the staging registers
STAGING_BITS = {"DESC0": 0xFFFF3FFF, "DESC1": 0xFFFFFFFF, "DESC2": 0x0FFF07FF}


class Packet:
    def __init__(self, pkt_id, num_sc, num_sym, streams=2, antennas=2, qam=None, ill=()):
        self.pkt_id = pkt_id
        self.num_sc = num_sc
        self.num_sym = num_sym
        self.streams = streams
        self.antennas = antennas
        self.qam = qam if qam is not None else [2] * streams
        self.ill = set(ill)  # subcarriers the state memory flags ill-conditioned
        self.mode = 0
        self.counter_hyp = 0
        self.llr_scale = 0x10
        self.keep = 0
        self.prior = 0
        self.repass = 0
        self.pair = 0
        self.source_id = 0

    def regs(self):
        desc0 = (self.pkt_id | (self.mode << 8) | (self.counter_hyp << 9) | (self.keep << 10)
                 | (self.prior << 11) | (self.repass << 12) | (self.pair << 13) | (self.streams << 16)
                 | (self.antennas << 20) | (self.llr_scale << 24))
        desc1 = self.source_id << 24
        for s, code in enumerate(self.qam):
            desc1 |= code << (3 * s)
        desc2 = self.num_sc | (self.num_sym << 16)
        return desc0, desc1, desc2


def first_pass(pkt_id, num_sc=3, num_sym=2, keep=1, **shape):
    """A DRSD first pass, with KEEP unless told otherwise."""
    packet = Packet(pkt_id, num_sc=num_sc, num_sym=num_sym, **shape)
    packet.mode = 1
    packet.keep = keep
    return packet


def repass_of(chain, pkt_id, num_sym=2, keep=0, prior=1, scramble=True):
    """A repass of the chain whose first pass is `chain`. With scramble the staged shape fields hold
    values that would be illegal for a first pass, PAIR the opposite of the chain's, which the repass
    must ignore."""
    packet = Packet(pkt_id, num_sc=chain.num_sc, num_sym=num_sym, streams=chain.streams,
                    antennas=chain.antennas, qam=list(chain.qam))
    packet.mode = chain.mode
    packet.pair = chain.pair
    if scramble:
        packet.streams, packet.antennas, packet.qam, packet.mode = 0, 15, [7] * 8, 0
        packet.pair = 1 - chain.pair
        packet.staged_sc = 0
    packet.repass = 1
    packet.source_id = chain.pkt_id
    packet.keep = keep
    packet.prior = prior
    return packet


class Env:
    """Cycle model of the units around job control, driven from one clock loop."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = ApbMaster(Apb4Bus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.cycle = 0
        self.scheduled = {}  # cycle -> {signal: value}
        self.setup_hooks = []  # (address, delay, {signal: value}), fired once
        self.allow_start = True
        self.allow_take = True
        self.allow_vectors = True
        self.vector_gap = 2
        self.issue_gap = 3
        self.hold_records = False
        self.hold_retires = False
        self.hold_chan_done = False
        self.abort_tail = 3  # cycles from ABORT.PRE to ingest's last discarded channel beat
        self.release_delay = 2  # cycles from a pass's last vector to its bank release
        self.manual_release = False  # bank releases wait in held_releases for the test to drive
        self.held_releases = []
        self.packets = {}  # pkt_id -> Packet of pushed descriptors
        self.model = JobModel(self.build())
        self.staging = {"DESC0": 0, "DESC1": 0, "DESC2": 0}
        self.command = None  # APB command that acts in the next cycle
        self.model_errors = []
        self.reset_models()

    def build(self):
        args = cocotb.plusargs
        return int(args["NUM_RX"]), int(args["NUM_STREAMS"]), int(args["MAX_SUBCARRIERS"])

    # MODEL STATE
    def reset_models(self):
        self.ingest = None  # packet receiving channel beats
        self.issues = deque()  # (cycle, bank, pkt_id, sc)
        self.retires = deque()  # (cycle, bank, pkt_id, sc)
        self.issued = []
        self.seq = None  # packet in detection
        self.take_pending = False
        self.records = deque()  # (cycle, pkt_id, erasure, last)
        self.det_answer = None
        self.release_at = None
        self.start_order = []  # pkt_ids in start order, expected detection order
        self.started = []  # (pkt_id, bank, floor, ill_shift)
        self.taken = []  # (pkt_id, drain, bank)
        self.pre_aborts = []
        self.pre_abort_at = {}
        self.det_forwards = []
        self.expected = []  # completions in order: dict
        self.ill_counts = {}
        self.erasures = {}
        self.bank_log = {0: [BANK_FREE], 1: [BANK_FREE]}
        self.bank_pairs = set()
        self.abort_hit_for = set()
        self.take_with_release = False
        self.events = {}  # (kind, pkt_id or bank) -> cycle of starts, takes, releases and retires
        self.prior_frame_at = None  # cycle in which the sequencer reports a prior framing error
        self.repass_starts = []
        self.push_levels = {}  # pkt_id -> descriptor queue level at the start of its push's cycle
        self.pop_cycles = []
        self.take_descs = {}  # pkt_id -> desc_t fields at the sequencer's take

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        for name in ("noise_ready", "chan_done", "sc_issue", "sc_issue_bank", "chan_frame_err",
                     "chan_frame_err_id", "retire", "retire_bank", "retire_last", "retire_ill",
                     "retire_dropped", "head_take", "bank_release", "release_bank", "vec_done",
                     "abort_hit", "abort_miss", "vec_frame_err", "vec_frame_err_id",
                     "prior_frame_err", "prior_frame_err_id", "rec",
                     "rec_id", "rec_erasure", "rec_last"):
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        cocotb.start_soon(self._loop())
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # APB HELPERS
    async def read(self, name):
        return await self.apb.read(REGS[name])

    async def write(self, name, value, strb=-1):
        await self.apb.write(REGS[name], value, strb=strb)

    async def push(self, packet):
        desc0, desc1, desc2 = packet.regs()
        if hasattr(packet, "staged_sc"):
            desc2 = packet.staged_sc | (packet.num_sym << 16)
        await self.write("DESC0", desc0)
        await self.write("DESC1", desc1)
        await self.write("DESC2", desc2)
        self.packets[packet.pkt_id] = packet
        await self.write("PUSH", 1)

    async def release(self, name):
        await self.write("RELEASE", name)

    async def status(self):
        return await self.read("STATUS")

    async def clear_status(self, bits=0xFF):
        await self.write("STATUS", bits)

    async def abort(self, pkt_id, det):
        await self.write("ABORT", pkt_id | (int(det) << REGS["ABORT_STAGE_SHIFT"]))

    async def pop_completion(self):
        cmpl0 = await self.read("CMPL0")
        if not cmpl0 >> 31:
            return None
        records = await self.read("CMPL1")
        erasures = await self.read("CMPL2")
        await self.write("CMPL_POP", 1)
        return {
            "pkt_id": cmpl0 & 0xFF,
            "outcome": (cmpl0 >> 8) & 3,
            "retained": (cmpl0 >> 10) & 1,
            "repass": (cmpl0 >> 11) & 1,
            "prior_frame": (cmpl0 >> 12) & 1,
            "ill": (cmpl0 >> 16) & 0x7FF,
            "records": records,
            "erasures": erasures,
        }

    async def levels(self):
        value = await self.read("LEVELS")
        return {
            "desc": value & 0xF,
            "started": (value >> 4) & 0xF,
            "cmpl": (value >> 8) & 0xF,
            "bank0": (value >> 16) & 3,
            "bank1": (value >> 18) & 3,
            "squash": (value >> 20) & 3,
        }

    async def retained(self):
        return (await self.read("LEVELS") >> 24) & 3

    async def wait_for(self, condition, limit=5000):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError("timed out waiting for the environment")

    def at_setup(self, address, delay, drives):
        """Drive signals `delay` cycles after the setup phase of the next transfer to address."""
        self.setup_hooks.append((address, delay, drives))

    # CLOCK LOOP
    async def _loop(self):
        dut = self.dut
        drives = {}
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for name, value in drives.items():
                getattr(dut, name).value = value
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.reset_models()
                self.model.reset()
                self.staging = {"DESC0": 0, "DESC1": 0, "DESC2": 0}
                self.command = None
                drives = self._idle_drives()
                continue
            try:
                self._step_model(drives)
            except AssertionError as error:
                # Kept for the test to raise, because the clock loop must keep running.
                self.model_errors.append(f"cycle {self.cycle}: {error}")
            drives = self._observe_and_plan(drives)

    # JOB CONTROL MODEL
    def _step_model(self, driven):
        """Apply this cycle's events to the model, every rule judged on the state at its start."""
        dut = self.dut
        model = self.model
        due = model.start_due()
        cmpl_before = len(model.cmpl)

        # APB access in this cycle: writes to W1C and staging registers act at its end
        command, self.command = self.command, None
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value) and \
                int(dut.pwrite.value):
            address = int(dut.paddr.value) & ~3
            data = int(dut.pwdata.value)
            mask = 0
            for lane in range(4):
                if (int(dut.pstrb.value) >> lane) & 1:
                    mask |= 0xFF << (8 * lane)
            name = next((key for key, value in REGS.items() if value == address and key in (
                "DESC0", "DESC1", "DESC2", "STATUS", "PUSH", "RELEASE", "ABORT", "CMPL_POP")), None)
            if name in STAGING_BITS:
                bits = mask & STAGING_BITS[name]
                self.staging[name] = (self.staging[name] & ~bits) | (data & bits)
            elif name == "STATUS":
                model.status &= ~(data & mask)
            elif name is not None:
                self.command = (name, data)

        if driven.get("vec_done"):
            model.vec_done = True
        if driven.get("abort_hit") or driven.get("abort_miss"):
            model.answer(bool(driven.get("abort_hit")))

        # commands from the previous cycle's access
        judged = None
        forwarded = False
        if command is not None:
            name, data = command
            if name == "PUSH":
                self.events[("push", self.staging["DESC0"] & 0xFF)] = self.cycle
                self.push_levels[self.staging["DESC0"] & 0xFF] = len(model.desc)
                judged = model.judge(unpack_staging(self.staging["DESC0"], self.staging["DESC1"],
                                                    self.staging["DESC2"]))
            elif name == "RELEASE":
                model.release(data & 0xFF)
                self.events[("release", data & 0xFF)] = self.cycle
            elif name == "CMPL_POP":
                self.pop_cycles.append(self.cycle)
            elif name == "ABORT":
                forwarded = model.abort(data & 0xFF, bool((data >> 8) & 1),
                                        bool(driven.get("chan_done")))
        assert int(dut.det_abort.value) == int(forwarded), "ABORT.DET forwarding differs"
        pre_hit = command is not None and command[0] == "ABORT" and model.pre_hit
        model.pre_hit = False
        assert int(dut.pre_abort.value) == int(pre_hit), "ABORT.PRE differs"

        # ingest never sees a repass
        if model.desc:
            assert int(dut.pre_head_valid.value) == int(not model.desc[0].repass), \
                f"ingest head valid {int(dut.pre_head_valid.value)} with {model.desc[0]} at the head"
        else:
            assert not int(dut.pre_head_valid.value), "ingest head valid with an empty queue"
        if driven.get("head_take") and driven.get("bank_release"):
            self.take_with_release = True

        # packet start
        if int(dut.pre_start.value):
            desc = desc_fields(int(dut.pre_head_desc.value))
            assert not due, "first pass started while a repass is due"
            model.start(desc["pkt_id"], int(dut.pre_start_bank.value), desc)
            self.events[("start", desc["pkt_id"])] = self.cycle
        elif due:
            self.repass_starts.append(model.desc[0].pkt_id)
            self.events[("start", model.desc[0].pkt_id)] = self.cycle
            model.start()
        if driven.get("chan_done"):
            model.input = None

        # detection
        if driven.get("head_take"):
            desc = desc_fields(int(dut.det_head_desc.value))
            pkt_id = desc["pkt_id"]
            self.events[("take", pkt_id)] = self.cycle
            self.take_descs[pkt_id] = desc
            model.take(pkt_id, int(dut.det_head_drain.value), int(dut.det_head_bank.value), desc)
        if driven.get("prior_frame_err"):
            model.last_taken.prior_frame = True
            model.status |= 1 << 8
        if driven.get("bank_release"):
            self.events[("bank_release", driven["release_bank"])] = self.cycle
            model.bank_release(driven["release_bank"])
        if driven.get("retire") and driven.get("retire_last"):
            self.events[("last_retire", driven["retire_bank"])] = self.cycle
        if driven.get("rec") and driven.get("rec_last"):
            pkt_id = driven["rec_id"]
            model.complete(pkt_id, self.erasures.get(pkt_id, 0), self.ill_counts.get(pkt_id, 0))
        model.close_idle()

        # push, then pop
        if judged is not None:
            illegal, chain_err, new = judged
            if chain_err:
                model.status |= 1 << 9
            if illegal:
                model.status |= 1 << 0
            elif len(model.desc) == 8:
                model.status |= 1 << 1
            else:
                model.accept(new)
        if command is not None and command[0] == "CMPL_POP" and cmpl_before:
            model.cmpl.pop(0)

    def _bank_release(self, cycle, bank):
        if self.manual_release:
            self.held_releases.append(bank)
        else:
            self.release_at = (cycle, bank)

    def check_model(self):
        if self.model_errors:
            raise AssertionError("; ".join(self.model_errors))

    def _idle_drives(self):
        drives = {name: 0 for name in ("chan_done", "sc_issue", "retire", "retire_last",
                                       "retire_ill", "retire_dropped", "head_take",
                                       "bank_release", "vec_done", "abort_hit", "abort_miss",
                                       "rec", "rec_last", "rec_erasure", "chan_frame_err",
                                       "vec_frame_err", "prior_frame_err")}
        drives["noise_ready"] = 0
        return drives

    def _observe_and_plan(self, driven):
        dut = self.dut
        now = self.cycle
        nxt = now + 1
        plan = self._idle_drives()

        for b in range(2):
            state = (int(dut.bank_state.value) >> (2 * b)) & 3
            if self.bank_log[b][-1] != state:
                self.bank_log[b].append(state)
        self.bank_pairs.add((self.bank_log[0][-1], self.bank_log[1][-1]))
        squash = int(dut.bank_squash.value)

        # APB setup hooks
        if int(dut.psel.value) and not int(dut.penable.value):
            address = int(dut.paddr.value)
            for hook in list(self.setup_hooks):
                if hook[0] == address:
                    self.setup_hooks.remove(hook)
                    self.scheduled.setdefault(now + hook[1], {}).update(hook[2])

        # Keys starting with an underscore set environment knobs in their cycle.
        for key, value in list(self.scheduled.get(now, {}).items()):
            if key.startswith("_"):
                setattr(self, key[1:], value)
                del self.scheduled[now][key]

        # Ingest: start, abort, channel beats
        if int(dut.pre_start.value):
            desc = desc_fields(int(dut.pre_head_desc.value))
            bank = int(dut.pre_start_bank.value)
            assert self.ingest is None, "start while a channel stream is still open"
            self.started.append((desc["pkt_id"], bank, int(dut.pre_start_floor.value),
                                 int(dut.pre_start_ill_shift.value)))
            self.start_order.append(desc["pkt_id"])
            self.ill_counts[desc["pkt_id"]] = 0
            self.ingest = {"pkt_id": desc["pkt_id"], "bank": bank, "num_sc": desc["num_sc"],
                           "next_sc": 0, "next_at": now + self.issue_gap, "done_at": None,
                           "aborted": False}
        if int(dut.pre_abort.value):
            ing = self.ingest
            assert ing is not None and ing["done_at"] is None
            self.pre_aborts.append(ing["pkt_id"])
            self.pre_abort_at[ing["pkt_id"]] = now
            ing["aborted"] = True
            ing["done_at"] = now + self.abort_tail
            # A subcarrier already on its way out of ingest still issues after the last beat.
            if ing["next_sc"] < ing["num_sc"]:
                self.issues.append((now + 7, ing["bank"], ing["pkt_id"], ing["next_sc"]))
        if self.ingest is not None:
            ing = self.ingest
            if not ing["aborted"] and ing["next_sc"] < ing["num_sc"] and ing["next_at"] == nxt:
                sc = ing["next_sc"]
                self.issues.append((nxt + 1 if sc == ing["num_sc"] - 1 else nxt, ing["bank"],
                                    ing["pkt_id"], sc))
                ing["next_sc"] += 1
                ing["next_at"] = nxt + self.issue_gap
                if ing["next_sc"] == ing["num_sc"]:
                    ing["done_at"] = nxt
            if ing["done_at"] == nxt and self.hold_chan_done and not ing["aborted"]:
                ing["done_at"] = None
                ing["held"] = True
            elif ing["done_at"] == nxt:
                plan["chan_done"] = 1
                self.ingest = None
        plan["noise_ready"] = int(self.allow_start and self.ingest is None)
        if self.issues and self.issues[0][0] <= nxt:
            _, bank, pkt_id, sc = self.issues.popleft()
            plan["sc_issue"] = 1
            plan["sc_issue_bank"] = bank
            self.retires.append((nxt + MEM_LATENCY, bank, pkt_id, sc))
            self.issued.append((nxt, bank, pkt_id, sc))

        # State memory: drop writes of a squashed bank
        if self.retires and self.retires[0][0] <= nxt and not self.hold_retires:
            _, bank, pkt_id, sc = self.retires.popleft()
            dropped = bool((squash >> bank) & 1) or (
                int(dut.pre_abort.value) and self.started and self.started[-1][1] == bank)
            packet = self.packets[pkt_id]
            ill = sc in packet.ill
            plan.update(retire=1, retire_bank=bank, retire_last=int(sc == packet.num_sc - 1),
                        retire_ill=int(ill), retire_dropped=int(dropped))
            if ill and not dropped:
                self.ill_counts[pkt_id] += 1

        # Sequencer
        if driven.get("head_take"):
            desc = desc_fields(int(dut.det_head_desc.value))
            drain = int(dut.det_head_drain.value)
            bank = int(dut.det_head_bank.value)
            assert int(dut.det_head_valid.value) and int(dut.det_head_ready.value)
            self.taken.append((desc["pkt_id"], drain, bank))
            self.seq = {"pkt_id": desc["pkt_id"], "total": desc["num_sc"] * desc["num_sym"],
                        "taken": 0, "erase": bool(drain), "drain": bool(drain), "bank": bank,
                        "next_at": nxt, "aborted": False}
            self.erasures[desc["pkt_id"]] = 0
            self.take_pending = False
        if int(dut.det_abort.value):
            abort_id = int(dut.det_abort_id.value)
            self.det_forwards.append(abort_id)
            seq = self.seq
            hit = (seq is not None and seq["pkt_id"] == abort_id and not seq["erase"]
                   and seq["taken"] < seq["total"])
            plan["abort_hit" if hit else "abort_miss"] = 1
            if hit:
                seq["erase"] = True
                seq["aborted"] = True
                self.abort_hit_for.add(abort_id)
                if not seq["drain"]:
                    self._bank_release(nxt + 1, seq["bank"])
        seq = self.seq
        if seq is not None and self.prior_frame_at is not None and self.prior_frame_at <= nxt:
            plan["prior_frame_err"] = 1
            plan["prior_frame_err_id"] = seq["pkt_id"]
            self.prior_frame_at = None
        if seq is not None and self.allow_vectors and seq["next_at"] <= nxt:
            index = seq["taken"]
            last = index == seq["total"] - 1
            self.records.append((nxt + DET_LATENCY, seq["pkt_id"], seq["erase"], last))
            if seq["erase"]:
                self.erasures[seq["pkt_id"]] += 1
            seq["taken"] += 1
            seq["next_at"] = nxt + self.vector_gap
            if last:
                self.seq = None
                self.scheduled.setdefault(nxt + 1, {})["vec_done"] = 1
                if not seq["erase"]:
                    self._bank_release(nxt + self.release_delay, seq["bank"])
        elif (seq is None and not self.take_pending and self.allow_take
              and int(dut.det_head_valid.value) and int(dut.det_head_ready.value)
              and not driven.get("head_take")):
            plan["head_take"] = 1
            self.take_pending = True
        if self.release_at is not None and self.release_at[0] == nxt:
            plan["bank_release"] = 1
            plan["release_bank"] = self.release_at[1]
            self.release_at = None

        # Assembler
        if self.records and self.records[0][0] <= nxt and not self.hold_records:
            _, pkt_id, erasure, last = self.records.popleft()
            plan.update(rec=1, rec_id=pkt_id, rec_erasure=int(erasure), rec_last=int(last))
            if last:
                packet = self.packets[pkt_id]
                self.expected.append({
                    "pkt_id": pkt_id,
                    "records": packet.num_sc * packet.num_sym,
                    "erasures": self.erasures[pkt_id],
                })

        entries = self.scheduled.pop(nxt, {})
        plan.update({key: value for key, value in entries.items() if not key.startswith("_")})
        knobs = {key: value for key, value in entries.items() if key.startswith("_")}
        if knobs:
            self.scheduled[nxt] = knobs
        return plan
