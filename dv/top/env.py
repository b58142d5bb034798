import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from top import regs
from top.packets import Build
from top.scoreboard import ChainModel, Scoreboard

CLOCK_PS = 2778


class DescriptorRefused(Exception):
    pass


class LlrSink(AxiStreamSink):
    """AxiStreamSink that reads tdata, tkeep and tuser once per beat.

    The stock sink reads every wide signal once per byte lane, which costs more than the
    simulation itself on a 40-lane bus.
    """

    async def _run(self):
        frame = None
        self.active = False
        lanes = self.byte_lanes
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)
            await clock_edge_event
            tready_sample = bool(self.bus.tready.value)
            tvalid_sample = bool(self.bus.tvalid.value)

            if tready_sample and tvalid_sample:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True
                keep = int(self.bus.tkeep.value)
                user = int(self.bus.tuser.value)
                frame.tdata.extend(int(self.bus.tdata.value).to_bytes(lanes, "little"))
                frame.tkeep.extend((keep >> lane) & 1 for lane in range(lanes))
                frame.tuser.extend([user] * lanes)
                if self.bus.tlast.value:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)

            paused = self.full() or pause_sample
            self.bus.tready.value = not paused
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


# PAUSE PATTERNS
def never():
    while True:
        yield False


def random_gaps(rng, probability):
    while True:
        yield rng.random() < probability


def long_holds(rng, probability, hold, period=1500):
    """Random pauses, and a hold of the given length once every period cycles."""
    while True:
        for _ in range(period):
            yield rng.random() < probability
        for _ in range(hold):
            yield True


# RATE MEASUREMENT
def trace_rates(trace, packet_list, period):
    """Cycles per vector, vector count, output gaps and preprocessing cycles per subcarrier.

    A gap is the time between two records' last beats beyond the record period. The first
    channel beat of each packet is left out of its preprocessing rate.
    """
    vec_cycles = [cycle for cycle, vec, _, _, _ in trace if vec]
    vectors = len(vec_cycles)
    vector_interval = (vec_cycles[-1] - vec_cycles[0]) / (vectors - 1)

    ends = [cycle for cycle, _, _, llr, last in trace if llr and last]
    gaps = [b - a - period for a, b in zip(ends, ends[1:]) if b - a > period]

    chan_cycles = [cycle for cycle, _, chan, _, _ in trace if chan]
    per_sc = []
    position = 0
    for packet in packet_list:
        rows = chan_cycles[position + 1:position + 1 + packet.num_sc * packet.num_rx]
        position += 1 + packet.num_sc * packet.num_rx
        per_sc.append((rows[-1] - rows[0] + 1) / packet.num_sc)
    return vector_interval, vectors, gaps, per_sc


class TopEnv:

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.num_rx = int(cocotb.plusargs.get("NUM_RX", 8))
        self.num_streams = int(cocotb.plusargs.get("NUM_STREAMS", 8))
        self.max_subcarriers = int(cocotb.plusargs.get("MAX_SUBCARRIERS", 1024))
        self.long = bool(int(cocotb.plusargs.get("GMD_LONG", 0)))

        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.rst_n.value = 0
        self.apb = ApbMaster(Apb4Bus.from_entity(dut), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        self.regs = regs.Registers(self.apb, regs.load())
        self.map = self.regs.map

        self.chan = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_chan"), dut.clk,
                                    dut.rst_n, reset_active_level=False)
        self.vec = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_vec"), dut.clk,
                                   dut.rst_n, reset_active_level=False)
        self.llr = LlrSink(AxiStreamBus.from_prefix(dut, "m_axis_llr"), dut.clk, dut.rst_n,
                           reset_active_level=False)
        # The prior port idles with tvalid low, so tests without priors never see it
        self.prior = None
        if hasattr(dut, "s_axis_prior_tdata"):
            self.prior = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_prior"), dut.clk,
                                         dut.rst_n, reset_active_level=False)
        for port in (self.chan, self.vec, self.llr, self.prior):
            if port is not None:
                port.log.setLevel(logging.WARNING)

        self.scoreboard = Scoreboard(log=self.log)
        self.cycle = 0
        self.vectors_taken = 0
        self.chan_taken = 0
        self.priors_taken = 0
        self.priors_sent = 0

        # Chain rules are predicted only for tests that switch them on with check_chains()
        self.chains = None
        self.model_errors = []
        self.trace = None  # per-cycle handshake trace while measuring
        self.pending = {}
        self.completed = []  # completion entries read so far
        self.cmpl_lock = Lock()
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._collect())

    # RESET
    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    # MONITORS
    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not dut.rst_n.value:
                continue
            vec = bool(dut.s_axis_vec_tvalid.value) and bool(dut.s_axis_vec_tready.value)
            chan = bool(dut.s_axis_chan_tvalid.value) and bool(dut.s_axis_chan_tready.value)
            llr = bool(dut.m_axis_llr_tvalid.value) and bool(dut.m_axis_llr_tready.value)
            self.vectors_taken += vec
            self.chan_taken += chan
            if self.prior is not None:
                self.priors_taken += (bool(dut.s_axis_prior_tvalid.value)
                                      and bool(dut.s_axis_prior_tready.value))
            if self.trace is not None and (vec or chan or llr):
                self.trace.append((self.cycle, vec, chan, llr,
                                   llr and bool(dut.m_axis_llr_tlast.value)))

    async def _collect(self):
        while True:
            frame = await self.llr.recv(compact=False)
            self.scoreboard.check_frame(frame)

    # APB
    async def read(self, register):
        return await self.regs.read(register)

    async def write(self, register, value=None, **fields):
        await self.regs.write(register, value, **fields)

    async def status(self):
        return await self.regs.fields("STATUS")

    async def clear_status(self, *names):
        names = names or tuple(self.map.reg("STATUS").fields)
        word = 0
        for name in names:
            word |= self.map.field("STATUS", name).mask
        await self.write("STATUS", word)
        if self.chains is not None:
            self.chains.clear(names)

    async def levels(self):
        return await self.regs.fields("LEVELS")

    async def stage_descriptor(self, desc):
        words = regs.descriptor_words(self.map, desc)
        for register, word in zip(("DESC0", "DESC1", "DESC2"), words):
            await self.write(register, word)

    async def queue_room(self, depth):
        """Room in the descriptor queue, in the block and in the chain model.

        The block frees a bank at its last state read, some cycles before the chain model sees
        the last record, so the model is brought up to the stream positions first and a push
        into the last free entry waits until both agree, to avoid a predicted OVERFLOW that
        the block never raises.
        """
        if self.chains is not None:
            self.chains.channel_taken(self.chan_taken)
            self.chains.advance(self.vectors_taken)
            if self.chains.queue_level() >= depth:
                return False
        return (await self.levels())["DESC_LEVEL"] < depth

    async def push(self, desc, wait_room=True):
        """Stage and push a descriptor, and return the STATUS bits it raised.

        With chain checks on, the chain model predicts the push, and a difference is kept
        for finish().
        """
        depth = self.map.const("DESC_DEPTH")
        while wait_room and not await self.queue_room(depth):
            await ClockCycles(self.dut.clk, 32)
        await self.stage_descriptor(desc)
        predicted = self.chains.push(desc) if self.chains is not None else None
        await self.write("PUSH", 1)
        status = await self.status()
        raised = [name for name in ("DESC_ERR", "OVERFLOW", "CHAIN_ERR") if status[name]]
        if predicted is not None and predicted != raised:
            self.model_error(f"push of {desc.pkt_id} raised {raised}, chain model {predicted}")
        if raised:
            await self.clear_status(*raised)
        return raised

    async def release(self, chain_id):
        """Write RELEASE and return the answer, 'RELEASED' or 'RELEASE_MISS', clearing it."""
        predicted = None
        if self.chains is not None:
            self.chains.channel_taken(self.chan_taken)
            self.chains.advance(self.vectors_taken)
            predicted = self.chains.release(chain_id)
        await self.write("RELEASE", CHAIN_ID=chain_id)
        status = await self.status()
        answers = [name for name in ("RELEASED", "RELEASE_MISS") if status[name]]
        assert len(answers) == 1, f"release of {chain_id} raised {answers}"
        if predicted is not None and predicted != answers[0]:
            self.model_error(f"release of {chain_id}: {answers[0]}, chain model {predicted}")
        await self.clear_status(*answers)
        return answers[0]

    async def chain_slots(self):
        return await self.regs.fields("CHAINS")

    async def abort(self, pkt_id, stage):
        """Write ABORT and return the answer, 'ABORTED' or 'ABORT_MISS', clearing it."""
        stage_code = self.map.const(f"STAGE_{stage}")
        predicted = None
        if self.chains is not None:
            self.chains.channel_taken(self.chan_taken)
            self.chains.advance(self.vectors_taken)
            predicted = self.chains.abort(pkt_id, stage, self.chan_taken, self.vectors_taken)
        await self.write("ABORT", PKT_ID=pkt_id, STAGE=stage_code)
        await ClockCycles(self.dut.clk, 2)
        status = await self.status()
        answers = [name for name in ("ABORTED", "ABORT_MISS") if status[name]]
        assert len(answers) == 1, f"abort of {pkt_id} raised {answers}"
        if predicted is not None and predicted != answers[0]:
            self.model_error(f"abort {stage} of {pkt_id}: {answers[0]}, chain model {predicted}")
        await self.clear_status(*answers)
        return answers[0]

    async def completion(self):
        """Pop and return the completion queue head, or None when it is empty.

        Every entry popped is also kept in completed, in pop order, under the lock, because
        the poller and a test may read at the same time.
        """
        async with self.cmpl_lock:
            head = await self.regs.fields("CMPL0")
            if not head["VALID"]:
                return None
            head.update(await self.regs.fields("CMPL1"))
            head.update(await self.regs.fields("CMPL2"))
            await self.write("CMPL_POP", 1)
            self.completed.append(head)
            return head

    async def completions(self):
        entries = []
        while (entry := await self.completion()) is not None:
            entries.append(entry)
        return entries

    async def poll_completions(self, period=256):
        """Keep the completion queue read, so that long runs never wait for software."""
        while True:
            await self.completions()
            await ClockCycles(self.dut.clk, period)

    # CHAIN MODEL
    def check_chains(self):
        """Predict pushes, aborts, releases, completions and chain state from here on.

        Calling it again, as after a reset, starts from an empty block.
        """
        if self.chains is not None:
            self.scoreboard.listeners.remove(self.chains.record)
        build = Build(self.num_rx, self.num_streams, self.max_subcarriers)
        self.chains = ChainModel(build, self.map.const("DESC_DEPTH"), self.map.const("CHAIN_SLOTS"))
        self.scoreboard.listeners.append(self.chains.record)

    def model_error(self, text):
        self.log.error(text)
        self.model_errors.append(text)

    def note_pass(self, packet):
        """Give the chain model what it cannot see at the push: the pass's flags and counts."""
        item = self.chains.outstanding(packet.pkt_id)
        if item is not None:
            item.prior_frame = packet.prior_framing_error
            if packet.completion is not None:
                item.ill_count = packet.completion.ill_count

    def completion_problems(self):
        """Completions read so far against the chain model's, in order, then forgotten.

        An erasure count the model leaves open comes from the records that arrived.
        """
        problems = []
        expected = list(self.chains.completions)
        got = self.completed
        if len(got) != len(expected):
            problems.append(f"{len(got)} completions read, chain model has {len(expected)}: "
                            f"{[e['PKT_ID'] for e in got]} against "
                            f"{[e['PKT_ID'] for e in expected]}")
        for seen, want in zip(got, expected):
            tally = self.scoreboard.tally.get(want["PKT_ID"])
            for name, value in want.items():
                if value is None and name == "ERASURES" and tally is not None:
                    value = tally.erasures
                if value is not None and seen.get(name) != value:
                    problems.append(f"completion of {want['PKT_ID']}: {name} {seen.get(name)}, "
                                    f"expected {value}")
        self.chains.completions.clear()
        self.completed = []
        return problems

    async def state_problems(self):
        """CHAINS, LEVELS, the sticky STATUS bits and FRAME_ID.PRIOR_ID against the model.

        Call it only with the streams idle and every record in, because the model's banks
        move by the records and channel beats it has seen.
        """
        model = self.chains
        model.channel_taken(self.chan_taken)
        model.advance(self.vectors_taken)
        problems = []
        chains = await self.chain_slots()
        for name, value in model.chains_word().items():
            if chains[name] != value:
                problems.append(f"CHAINS.{name} {chains[name]}, expected {value}")
        levels = await self.levels()
        for name, value in model.levels().items():
            if levels[name] != value:
                problems.append(f"LEVELS.{name} {levels[name]}, expected {value}")
        status = await self.status()
        for name in model.STICKY:
            if status[name] != (name in model.status):
                problems.append(f"STATUS.{name} {status[name]}, expected {int(name in model.status)}")
        if "PRIOR_FRAME" in model.status:
            frame_id = await self.regs.fields("FRAME_ID")
            if frame_id["PRIOR_ID"] != model.prior_id:
                problems.append(f"FRAME_ID.PRIOR_ID {frame_id['PRIOR_ID']}, "
                                f"expected {model.prior_id}")
        return problems

    # STREAMS
    def send_beats(self, source, beats, tlasts):
        """Queue beats on a source, cutting a frame after every beat with tlast.

        Beats after the last tlast wait for the next call, because the source can only end
        a frame with tlast. A missing tlast therefore joins two packets in one frame.
        """
        width = len(source.bus.tdata) // 8
        pending = self.pending.setdefault(source, [])
        for beat, last in zip(beats, tlasts):
            pending.append(int(beat).to_bytes(width, "little"))
            if last:
                source.send_nowait(AxiStreamFrame(b"".join(pending)))
                pending.clear()

    async def submit(self, packet, expect_refusal=None, chan_fault=None, vec_fault=None):
        """Push a packet's descriptor, queue its beats and its expected records.

        expect_refusal names the one STATUS bit expected, or lists them.
        """
        raised = await self.push(packet.staged())
        if expect_refusal is not None:
            wanted = [expect_refusal] if isinstance(expect_refusal, str) else list(expect_refusal)
            assert raised == wanted, (
                f"packet {packet.pkt_id}: expected {wanted}, status raised {raised}")
            return
        if raised:
            raise DescriptorRefused(f"packet {packet.pkt_id} refused: {raised}")
        if self.chains is not None:
            self.note_pass(packet)
        self.queue_beats(packet, chan_fault, vec_fault)

    def queue_beats(self, packet, chan_fault=None, vec_fault=None, records=None):
        """Queue the streams a pass takes: channel for a first pass, vectors, and priors."""
        if not packet.repass:
            self.send_beats(self.chan, *packet.chan_stream(chan_fault))
        self.send_beats(self.vec, *packet.vec_stream(vec_fault))
        if packet.prior:
            assert self.prior is not None, "the top has no s_axis_prior port"
            beats, tlasts = packet.prior_stream()
            self.send_beats(self.prior, beats, tlasts)
            self.priors_sent += len(beats)
        self.scoreboard.expect(packet.records if records is None else records)

    async def wait_records(self, timeout_cycles, stall_cycles=10000):
        """Wait until every expected record has arrived.

        Fails after timeout_cycles, or earlier when no beat moves on any stream for
        stall_cycles.
        """
        start = self.cycle
        progress = None
        last_move = self.cycle
        while self.scoreboard.pending:
            now = (self.scoreboard.received, self.vectors_taken, self.chan_taken)
            if now != progress:
                progress, last_move = now, self.cycle
            waited = self.cycle - start
            if waited > timeout_cycles or self.cycle - last_move > stall_cycles:
                reason = "timeout" if waited > timeout_cycles else "stall"
                raise AssertionError(
                    f"{reason} after {waited} cycles: {self.scoreboard.summary()}, "
                    f"{self.vectors_taken} vectors taken, {self.chan_taken} channel beats taken")
            await ClockCycles(self.dut.clk, 64)

    async def traced_run(self, packet_list, timeout_cycles):
        """Submit the packets with the output never paused and return the handshake trace."""
        self.set_output_pause(never())
        self.trace = []
        for packet in packet_list:
            await self.submit(packet)
        await self.wait_records(timeout_cycles)
        trace = self.trace
        self.trace = None
        return trace

    def set_output_pause(self, generator):
        self.llr.set_pause_generator(generator)

    def set_input_gaps(self, chan=None, vec=None, prior=None):
        self.chan.set_pause_generator(chan)
        self.vec.set_pause_generator(vec)
        if self.prior is not None:
            self.prior.set_pause_generator(prior)

    def problems(self):
        """Scoreboard faults, beats left unsent and any vector without exactly one record."""
        found = []
        board = self.scoreboard
        if board.errors or board.expected:
            first = f"; first: {board.errors[0]}" if board.errors else ""
            found.append(f"scoreboard: {board.summary()}{first}")
        if any(self.pending.values()):
            found.append("beats left unsent after a missing tlast")
        if board.received != self.vectors_taken:
            found.append(f"{self.vectors_taken} vectors taken, {board.received} records")
        if self.priors_taken != self.priors_sent:
            found.append(f"{self.priors_sent} prior beats sent, {self.priors_taken} taken")
        found += self.model_errors
        return found

    def finish(self, *extra):
        found = list(extra) + self.problems()
        assert not found, " | ".join(found)
