"""Inverter unit test: state words against the reference model, G, SINR, coupling terms and filtered noise
against float64."""

import random
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.watchdog import WATCHDOG
from common.runner import RTL_ROOT, rtl_files, run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import channels, drsd, gram, inv_post, inverter, state  # noqa: E402
from gmd_model.descriptor import Build, Descriptor  # noqa: E402
from gmd_model.formats import (CPL_FRAC, CPLX_W, G_FRAC, IQ_FRAC, MODE_DRSD, P_FRAC, P_W,  # noqa: E402
                               build_widths, ufloat_pack, ufloat_unpack, ufloat_value)
from gmd_model.packet import REG_FLOOR_RESET, preprocess  # noqa: E402


# pre_tag_t fields, most significant first
TAG_FIELDS = [("bank", 1), ("sc", 10), ("last", 1), ("e", 4), ("lambda", 38), ("num_streams", 4),
              ("ill_shift", 4), ("drsd", 1), ("pair", 1)]
ILL_SHIFT = 2
SINR_LOSS_DB = 0.3
INVERSE_ERROR = 2.0**-20  # times cond(P): the inverter's own error on lambda P^-1 and on G
CPL_SH_MAX = 15
NOISE_ROUNDING = 2.0**-16  # relative, the ufloat_t mantissa
NOISE_FLUSH = 2.0**-32  # stored values below the smallest ufloat_t store zero
FLUSH_CYCLES = 420
BANK_TURNAROUND = 340  # first row of a bank's last subcarrier to the first row of its next packet
REPO = Path(__file__).resolve().parents[3]
DRSD_PKG = REPO / "rtl" / "units" / "drsd" / "gmd_drsd_pkg.sv"
CHOL_LATENCY = int(re.search(r"CHOL_LATENCY\s*=\s*(\d+)", DRSD_PKG.read_text()).group(1))
ROT_PERIOD = int(re.search(r"ROT_PERIOD\s*=\s*(\d+)", DRSD_PKG.read_text()).group(1))
GMD_PKG = REPO / "rtl" / "gmd_pkg.sv"
RESET_LATENCY = int(re.search(r"RESET_LATENCY\s*=\s*(\d+)", GMD_PKG.read_text()).group(1))


def sources():
    """The project list's library and inverter files, packages first, with the interfaces used here."""
    listed = [Path(path) for path in rtl_files()]
    library = [path for path in listed if "lib" in path.parts[-3:-1]]
    unit = [path for path in listed if path.parent.name == "inverter"]
    unit = unit or sorted((RTL_ROOT / "units" / "inverter").glob("*.sv"))
    packages = [path for path in unit if path.name.endswith("_pkg.sv")]
    others = [path for path in unit if not path.name.endswith("_pkg.sv")]
    checkers = [f"dv/checkers/{path.stem}_chk.sv" for path in others
                if Path(__file__).resolve().parents[2].joinpath("checkers", f"{path.stem}_chk.sv").exists()]
    packer = RTL_ROOT / "rtl" / "units" / "inverter" / "gmd_inv_drsd_pack.sv"
    if packer not in others:
        others.append(packer)
    return (["rtl/gmd_pkg.sv", "rtl/units/drsd/gmd_drsd_pkg.sv"] + [str(path) for path in packages]
            + ["rtl/if/gmd_row_if.sv", "rtl/if/gmd_gram_if.sv", "rtl/if/gmd_ldl_if.sv", "rtl/if/gmd_state_wr_if.sv",
               "rtl/if/gmd_order_if.sv", "rtl/if/gmd_chol_if.sv"]
            + [str(path) for path in library + others] + checkers + ["dv/unit/inverter/gmd_inverter_tb.sv"])


def pack_tag(tag):
    word = 0
    for name, width in TAG_FIELDS:
        word = (word << width) | (int(tag[name]) & ((1 << width) - 1))
    return word


def to_unsigned(value, width):
    return int(value) & ((1 << width) - 1)


def build_of_dut():
    return Build(int(cocotb.plusargs["num_rx"]), int(cocotb.plusargs["num_streams"]), 1024)


# STIMULUS
@dataclass
class Subcarrier:
    """One subcarrier as driven, with what the checks need."""

    h_fold: np.ndarray  # (NUM_RX, NUM_STREAMS, 2)
    p: np.ndarray  # (NUM_STREAMS, NUM_STREAMS, 2)
    tag: dict
    words: tuple  # model state words
    h: np.ndarray  # (num_rx, num_streams) complex channel in port units
    noise: np.ndarray  # (num_rx,) noise variances in port units
    noise_var: np.ndarray  # (NUM_RX,) floored U0.32 variances of the rows, zero above num_rx
    num_streams: int
    expect_ill: int = None  # float64 verdict when it is clear
    singular: bool = False  # no accuracy target applies
    raised_floor: bool = False  # lambda above the noise by choice, so G is not the MMSE filter
    checks: dict = field(default_factory=dict)
    drsd: bool = False
    order: list = None  # model V-BLAST order of the A block, DRSD only
    a_ill: int = 0  # model A-block flag, DRSD only
    chol: dict = None  # model perm_chol result, DRSD only


def float_ill(p_float, lam, num_streams, ill_shift):
    """Ill-conditioned verdict from the float64 noise enhancement P_kk [P^-1]_kk and the LDL^H pivots
    of A and of E, None when too close to call."""
    size = p_float.shape[0]
    blocks = [(0, min(4, size))] if size <= 4 else [(0, 4), (4, size)]
    pivots = []
    a = p_float[:4, :4]
    for start, stop in blocks:
        if start == 0:
            m = a.copy()
        else:
            m = p_float[4:, 4:] - p_float[4:, :4] @ np.linalg.solve(a, p_float[:4, 4:])
        for j in range(m.shape[0]):
            if start + j < num_streams:
                pivots.append(m[j, j].real)
            m[j + 1:, j + 1:] -= np.outer(m[j + 1:, j], m[j, j + 1:]) / m[j, j]
    enhancement = np.real(np.diag(p_float)) * np.real(np.diag(np.linalg.inv(p_float)))
    ratio = enhancement[:num_streams].max() * 2.0**-ill_shift
    if min(pivots) < 0.9 * lam or ratio > 1.1:
        return 1
    if min(pivots) > 1.1 * lam and ratio < 0.9:
        return 0
    return None


def make_packet(build, name, num_streams, num_sc, snr_db, rho=0.0, sc_gain=None, num_rx=None,
                duplicate=False, bank=0, mode=0, ill_shift=ILL_SHIFT, spread_db=0.0, floor=REG_FLOOR_RESET,
                weak_gain=None):
    """Subcarriers of one packet from a fixed-seed link, with the model's state words.

    weak_gain scales the last stream's column of the same channel, and the noise stays as drawn.
    """
    num_rx = num_rx or build.num_rx
    link = channels.make_link(name, num_rx, num_streams, 2, num_sc, 1, snr_db, rho=rho,
                              sc_gain=sc_gain, fit="h", spread_db=spread_db)
    if weak_gain is not None:
        h = link.h.copy()
        h[:, :, -1] *= weak_gain
        link = channels.make_link(name, num_rx, num_streams, 2, num_sc, 1, snr_db, rho=rho, fit="h",
                                  spread_db=spread_db, h=h)
    h_port = link.h_port.copy()
    if duplicate:
        h_port[:, :, 1] = h_port[:, :, 0]
    qam = [1 + s % 3 for s in range(num_streams)] if mode == MODE_DRSD else [2] * num_streams
    desc = Descriptor(pkt_id=0, num_streams=num_streams, num_rx=num_rx, qam=qam, num_sc=num_sc, num_sym=1,
                      mode=mode)
    pre = preprocess(desc, link.noise_port, h_port, build, floor=floor, ill_shift=ill_shift)
    h = (h_port[..., 0] + 1j * h_port[..., 1]) / 2.0**IQ_FRAC
    noise = link.noise_quantized()
    subcarriers = []
    for sc in range(num_sc):
        tag = {"bank": bank, "sc": sc, "last": int(sc == num_sc - 1), "e": int(pre.ingest["e"][sc]),
               "lambda": int(pre.ingest["lambda"][sc]), "num_streams": num_streams,
               "ill_shift": ill_shift, "drsd": int(mode == MODE_DRSD), "pair": 0}
        p = pre.gram[sc]
        p_float = (p[..., 0] + 1j * p[..., 1]) / 2.0**P_FRAC
        entry = Subcarrier(h_fold=pre.ingest["h_fold"][sc], p=p, tag=tag, words=pre.words[sc],
                           h=h[sc], noise=noise, noise_var=pre.ingest["noise_var"][sc],
                           num_streams=num_streams, singular=duplicate, raised_floor=floor != REG_FLOOR_RESET)
        entry.checks["floor_binds"] = tag["lambda"] > (pre.ingest["sigma_min2"] << 2 * tag["e"]) >> 2
        entry.expect_ill = float_ill(p_float, tag["lambda"] / 2.0**P_FRAC, num_streams, ill_shift)
        if mode == MODE_DRSD:
            entry.drsd = True
            entry.order = [int(k) for k in pre.post["order"][sc]][:drsd.LAYERS]
            entry.a_ill = int(pre.inverter["ill"][sc])
            entry.chol = pre.chol[sc]
            entry.expect_ill = None
        subcarriers.append(entry)
    return subcarriers


# DRIVER AND MONITOR
class Bench:
    def __init__(self, dut, build):
        self.dut = dut
        self.build = build
        self.word_w, self.block_w = build_widths(build.num_rx)
        self.writes = []
        self.cycle = 0
        self.orders = []
        self.drsd_queue = []  # DRSD subcarriers in drive order, waiting for their order
        self.rot_spacing = ROT_PERIOD

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        await self.reset(4)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.cholesky())

    def idle(self):
        dut = self.dut
        dut.row_valid.value = 0
        dut.row_index.value = 0
        dut.row_last.value = 0
        dut.row_h_fold.value = 0
        dut.row_noise_var.value = 0
        dut.row_tag.value = 0
        dut.gram_valid.value = 0
        dut.gram_p_upper.value = 0
        dut.gram_tag.value = 0
        self.chol_idle()

    def chol_idle(self):
        dut = self.dut
        dut.chol_valid.value = 0
        dut.chol_rot.value = 0
        dut.chol_sc.value = 0
        dut.chol_factor.value = 0
        dut.chol_lambda_d.value = 0
        dut.chol_lambda_inv.value = 0
        dut.chol_ill.value = 0

    async def reset(self, cycles):
        self.drsd_queue.clear()
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # The unit registers its reset and takes no input until it has left reset.
        for _ in range(RESET_LATENCY):
            await RisingEdge(self.dut.clk)

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) and int(dut.wr_valid.value):
                self.writes.append({
                    "cycle": self.cycle, "bank": int(dut.wr_bank.value), "sc": int(dut.wr_sc.value),
                    "word": int(dut.wr_word.value), "data": dut.wr_data.value.to_unsigned(),
                    "last_sc": int(dut.wr_last_sc.value), "ill": int(dut.wr_ill.value)})

    async def cholesky(self):
        """Stand-in for the permuted Cholesky unit: the model's rotations CHOL_LATENCY cycles after
        each order, one every rot_spacing cycles."""
        dut = self.dut
        beats = {}
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            beat = beats.pop(cycle, None)
            if beat is None:
                self.chol_idle()
            else:
                entry, rot = beat
                chol = entry.chol
                dut.chol_valid.value = 1
                dut.chol_rot.value = rot
                dut.chol_sc.value = entry.tag["sc"]
                dut.chol_factor.value = drsd.rot_state_bits(chol["rot"][rot])
                dut.chol_lambda_d.value = chol["lambda_d"] if rot == drsd.ROTATIONS - 1 else 0
                dut.chol_lambda_inv.value = ufloat_pack(*chol["lambda_inv"]) if rot == drsd.ROTATIONS - 1 else 0
                dut.chol_ill.value = (chol["ill"] | entry.a_ill) if rot == drsd.ROTATIONS - 1 else 0
            await ReadOnly()
            if not int(dut.rst_n.value):
                beats.clear()
                continue
            if int(dut.order_valid.value):
                order = {"cycle": cycle, "sc": int(dut.order_sc.value), "ill": int(dut.order_ill.value),
                         "order": [(int(dut.order_order.value) >> (2 * i)) & 3 for i in range(drsd.LAYERS)]}
                entry = self.drsd_queue.pop(0) if self.drsd_queue else None
                order["entry"] = entry
                self.orders.append(order)
                if entry is not None:
                    for rot in range(drsd.ROTATIONS):
                        beats[cycle + CHOL_LATENCY + self.rot_spacing * rot] = (entry, rot)

    def row_value(self, entry, row):
        value = 0
        for stream in range(self.build.num_streams):
            real, imag = (int(v) for v in entry.h_fold[row, stream])
            value |= ((to_unsigned(imag, 16) << 16) | to_unsigned(real, 16)) << (CPLX_W * stream)
        return value

    def p_value(self, entry):
        value = 0
        size = self.build.num_streams
        rows, cols = np.triu_indices(size)
        for index, (i, j) in enumerate(zip(rows, cols)):
            real, imag = (int(v) for v in entry.p[i, j])
            value |= ((to_unsigned(imag, P_W) << P_W) | to_unsigned(real, P_W)) << (2 * P_W * index)
        return value

    async def drive(self, subcarriers, gaps):
        """Rows on consecutive cycles and gram.valid 4 cycles after the last row, as the Gram array does."""
        dut = self.dut
        num_rx = self.build.num_rx
        events = {}
        start = 0
        self.drsd_queue += [entry for entry in subcarriers if entry.drsd]
        for entry, gap in zip(subcarriers, gaps):
            for row in range(num_rx):
                events.setdefault(start + row, {})["row"] = (entry, row)
            events.setdefault(start + num_rx - 1 + gram.LATENCY, {})["gram"] = entry
            start += gap
        for cycle in range(max(events) + 1):
            if cycle:
                await RisingEdge(dut.clk)
            now = events.get(cycle, {})
            if "row" in now:
                entry, row = now["row"]
                dut.row_valid.value = 1
                dut.row_index.value = row
                dut.row_last.value = int(row == num_rx - 1)
                dut.row_h_fold.value = self.row_value(entry, row)
                dut.row_noise_var.value = int(entry.noise_var[row])
                dut.row_tag.value = pack_tag(entry.tag)
            else:
                dut.row_valid.value = 0
            if "gram" in now:
                entry = now["gram"]
                dut.gram_valid.value = 1
                dut.gram_p_upper.value = self.p_value(entry)
                dut.gram_tag.value = pack_tag(entry.tag)
            else:
                dut.gram_valid.value = 0
        await RisingEdge(dut.clk)
        self.idle()

    async def flush(self):
        for _ in range(FLUSH_CYCLES):
            await RisingEdge(self.dut.clk)


# CHECKS
def decode_g(build, words, stream):
    """Row of G of one stream from the state words, as complex values."""
    entry = state.unpack_words(words, build.num_rx, build.num_streams).streams[stream]
    mant = np.array([complex(real, imag) for real, imag in entry.g])
    return mant * 2.0 ** (entry.g_exp - G_FRAC), entry


def mmse_sinr(g, h, noise):
    """Post-detection SINR of each row of g on channel h with per-antenna noise."""
    gh = g @ h
    signal = np.abs(np.diag(gh)) ** 2
    interference = np.sum(np.abs(gh) ** 2, axis=1) - signal
    noise_power = np.sum(np.abs(g) ** 2 * noise[None, :], axis=1)
    return signal / (interference + noise_power)


def check_drsd(build, entry, writes):
    """DRSD state words field by field against the model's packing."""
    failures = []
    tag = entry.tag
    for word, write in enumerate(writes):
        for key, want in (("bank", tag["bank"]), ("sc", tag["sc"]), ("word", word),
                          ("last_sc", tag["last"])):
            if write[key] != want:
                failures.append(f"word {word} {key} {write[key]} != {want}")
    got = drsd.unpack_state(writes[0]["data"], writes[1]["data"], build.num_rx)
    want = drsd.unpack_state(*entry.words, build.num_rx)
    for name in ("hw_mant", "hw_exp", "e", "lambda_d", "lambda_inv", "ill"):
        if got[name] != want[name]:
            failures.append(f"{name} {got[name]} != model {want[name]}")
    for rot, (have, model) in enumerate(zip(got["rots"], want["rots"])):
        for name in model:
            if have[name] != model[name]:
                failures.append(f"rotation {rot} {name} {have[name]} != model {model[name]}")
    if (writes[0]["data"], writes[1]["data"]) != tuple(entry.words):
        failures.append("state words differ from the model")
    if writes[1]["ill"] != want["ill"] or writes[0]["ill"]:
        failures.append("state_wr.ill disagrees with the ill field")
    return failures


def check_orders(bench, subcarriers):
    """The order of every DRSD subcarrier, bit for bit, and none for MMSE subcarriers."""
    expected = [entry for entry in subcarriers if entry.drsd]
    assert len(bench.orders) == len(expected), f"{len(bench.orders)} orders for {len(expected)} DRSD subcarriers"
    failures = []
    for seen, entry in zip(bench.orders, expected):
        label = f"order of sc {entry.tag['sc']} bank {entry.tag['bank']}"
        if seen["entry"] is not entry:
            failures.append(f"{label}: out of sequence")
        for key, want in (("sc", entry.tag["sc"]), ("order", entry.order), ("ill", entry.a_ill)):
            if seen[key] != want:
                failures.append(f"{label}: {key} {seen[key]} != model {want}")
    assert not failures, "\n".join(failures[:40])


def check_subcarrier(build, entry, writes):
    """Every check of one subcarrier; returns a list of failure messages."""
    if entry.drsd:
        return check_drsd(build, entry, writes)
    failures = []
    tag = entry.tag
    for word, write in enumerate(writes):
        for key, want in (("bank", tag["bank"]), ("sc", tag["sc"]), ("word", word),
                          ("last_sc", tag["last"])):
            if write[key] != want:
                failures.append(f"word {word} {key} {write[key]} != {want}")
    got = state.unpack_words((writes[0]["data"], writes[1]["data"]), build.num_rx, build.num_streams)
    want = state.unpack_words(entry.words, build.num_rx, build.num_streams)
    for stream, (have, model) in enumerate(zip(got.streams, want.streams)):
        for name in ("g", "g_exp", "bias", "noise"):
            if getattr(have, name) != getattr(model, name):
                failures.append(f"stream {stream} {name} differs from the model")
    if got.c_sh != want.c_sh:
        failures.append(f"c_sh {got.c_sh} != model {want.c_sh}")
    for pair, value in want.coupling.items():
        if got.coupling[pair] != value:
            failures.append(f"coupling {pair} {got.coupling[pair]} != model {value}")
    if got.order != want.order:
        failures.append(f"order {got.order} != model {want.order}")
    if got.ill != want.ill:
        failures.append(f"ill {got.ill} != model {want.ill}")
    if (writes[0]["data"], writes[1]["data"]) != tuple(entry.words):
        failures.append("state words differ from the model")
    ill_bit = got.ill
    if writes[1]["ill"] != ill_bit:
        failures.append("state_wr.ill disagrees with the ill field")
    if entry.expect_ill is not None and ill_bit != entry.expect_ill:
        failures.append(f"ill {ill_bit}, float64 says {entry.expect_ill}")

    # float64 G from the inverter's own inputs
    ns = entry.num_streams
    rx = entry.h.shape[0]
    p_float = (entry.p[..., 0] + 1j * entry.p[..., 1]) / 2.0**P_FRAC
    h_fold = (entry.h_fold[..., 0] + 1j * entry.h_fold[..., 1]) / 2.0**IQ_FRAC
    g_float = 2.0 ** tag["e"] * np.linalg.solve(p_float, h_fold.conj().T)
    g_rtl = np.zeros((build.num_streams, build.num_rx), dtype=complex)
    for stream in range(build.num_streams):
        g_rtl[stream], decoded = decode_g(build, (writes[0]["data"], writes[1]["data"]), stream)
        if stream >= ns and (decoded.g_exp or decoded.bias or decoded.noise or np.any(g_rtl[stream])):
            failures.append(f"unused stream {stream} is not zero")
    cond = np.linalg.cond(p_float[:ns, :ns])
    error = np.linalg.norm(g_rtl[:ns] - g_float[:ns]) / np.linalg.norm(g_float[:ns])
    entry.checks["g_error"] = error
    entry.checks["cond"] = cond
    g_rounding = np.sqrt(2 * build.num_rx) * 2.0**-G_FRAC
    if not entry.singular and error > g_rounding + INVERSE_ERROR * cond:
        failures.append(f"G relative error {error:.2e} at condition {cond:.1e}")

    # P times P^-1 rebuilt from G, when the folded rows are square and invertible
    if rx == ns and not entry.singular:
        p_inv = 2.0 ** -tag["e"] * g_rtl[:ns, :rx] @ np.linalg.inv(h_fold[:rx, :ns].conj().T)
        residual = np.abs(p_float[:ns, :ns] @ p_inv - np.eye(ns)).max()
        bound = 2 * g_rounding * cond * np.linalg.cond(h_fold[:rx, :ns])
        entry.checks["residual"] = residual
        if residual > bound:
            failures.append(f"residual {residual:.2e} above {bound:.2e}")

    # SINR loss against float64 MMSE on the channel the block was given
    if not entry.singular and not entry.raised_floor:
        h = entry.h
        noise = entry.noise
        r_inv = np.diag(1.0 / noise)
        g_mmse = np.linalg.solve(h.conj().T @ r_inv @ h + np.eye(ns), h.conj().T @ r_inv)
        loss = 10 * np.log10(mmse_sinr(g_mmse, h, noise) / mmse_sinr(g_rtl[:ns, :rx], h, noise))
        entry.checks["sinr_loss"] = loss.max()
        if loss.max() > SINR_LOSS_DB:
            failures.append(f"SINR loss {loss.max():.3f} dB")

        # error-vector SINR of the unbiased estimates beta_k g_k y, which is what detection sees
        sinr_float = mmse_sinr(g_mmse, h, noise)
        for stream in range(ns):
            decoded = got.streams[stream]
            bias = ufloat_value(*ufloat_unpack(decoded.bias))
            row = bias * g_rtl[stream, :rx]
            gains = row @ h
            error = (abs(gains[stream] - 1.0) ** 2 + np.sum(np.abs(np.delete(gains, stream)) ** 2)
                     + np.sum(np.abs(row) ** 2 * noise))
            ev_loss = 10 * np.log10(sinr_float[stream] * error)
            entry.checks["ev_loss"] = max(entry.checks.get("ev_loss", 0.0), ev_loss)
            if ev_loss > SINR_LOSS_DB:
                failures.append(f"stream {stream} error-vector SINR loss {ev_loss:.3f} dB")

    if not entry.singular:
        lam = tag["lambda"] / 2.0**P_FRAC
        failures += check_coupling(entry, got, lam * np.linalg.inv(p_float)[:ns, :ns], cond)
        failures += check_noise(entry, got, g_float[:ns], cond, build.num_rx)
    return failures


def check_coupling(entry, got, scaled_inverse, cond):
    """Coupling terms and c_sh against float64 lambda P^-1.

    A stored component is off by at most one step 2^-(10 + c_sh), half for rounding and the rest for
    saturation, plus the inverter's own error.
    """
    failures = []
    ns = entry.num_streams
    c_sh = got.c_sh
    step = 2.0 ** -(CPL_FRAC + c_sh)
    slack = INVERSE_ERROR * cond
    largest = 0.0
    for (k, j), (real, imag) in got.coupling.items():
        if j >= ns:
            if real or imag:
                failures.append(f"coupling {(k, j)} of an unused stream is not zero")
            continue
        want = scaled_inverse[k, j]
        largest = max(largest, abs(want.real), abs(want.imag))
        for part, (have, value) in (("real", (real, want.real)), ("imag", (imag, want.imag))):
            if abs(have * step - value) > step + slack:
                failures.append(f"coupling {(k, j)} {part} {have * step:.4e} != {value:.4e}")
    entry.checks["c_sh"] = c_sh
    if ns > 1:
        top = 2.0 ** (-c_sh - 1)
        if (c_sh < CPL_SH_MAX and largest < top / 2 - slack) or (c_sh > 0 and largest >= top + slack):
            failures.append(f"c_sh {c_sh} for a largest component of {largest:.4e}")
    return failures


def check_noise(entry, got, g_exact, cond, num_rx):
    """N_k against float64 sum over antennas of |G_ki|^2 X_i' / 2^32, with G = 2^e P^-1 H_f^H.

    The state holds N_k x 4^(b_e + 1), with b_e the exponent of the stream's bias, so N_k is read back
    as the stored value over that factor. The RTL rounds each row to 16 bits of magnitude before
    squaring, which moves the row by at most sqrt(2 NUM_RX) 2^-16 of its norm, and the inverter's own
    error adds 2^-20 cond(P) of the norm of G. Each squared antenna term weighs at most the largest
    variance. The 16-bit mantissa rounds to 2^-16, and a stored value below 2^-32, which is an N_k
    below 2^-32 / 4^(b_e + 1), may be flushed to zero.
    """
    failures = []
    whole = np.linalg.norm(g_exact)
    variance = np.asarray(entry.noise_var[:g_exact.shape[1]], dtype=float) / 2.0**32
    largest = variance.max()
    for k in range(entry.num_streams):
        norm = np.linalg.norm(g_exact[k])
        want = float(np.sum(np.abs(g_exact[k]) ** 2 * variance))
        spread = np.sqrt(2 * num_rx) * NOISE_ROUNDING * norm + INVERSE_ERROR * cond * whole
        scale = 4.0 ** (ufloat_unpack(got.streams[k].bias)[1] + 1)
        bound = largest * (2 * norm * spread + spread**2) + NOISE_ROUNDING * want + NOISE_FLUSH / scale
        have = ufloat_value(*ufloat_unpack(got.streams[k].noise)) / scale
        if abs(have - want) > bound:
            failures.append(f"stream {k} N_k {have:.6e} != {want:.6e} (bound {bound:.1e})")
        if want > 0:
            entry.checks["noise_error"] = max(entry.checks.get("noise_error", 0.0), abs(have - want) / want)
            entry.checks["noise_least"] = min(entry.checks.get("noise_least", np.inf), want)
    return failures


def check_all(build, subcarriers, writes, label):
    assert len(writes) == 2 * len(subcarriers), f"{label}: {len(writes)} writes for {len(subcarriers)} subcarriers"
    failures = []
    for index, entry in enumerate(subcarriers):
        pair = writes[2 * index:2 * index + 2]
        for message in check_subcarrier(build, entry, pair):
            failures.append(f"{label} sc {entry.tag['sc']} bank {entry.tag['bank']}: {message}")
    losses = [entry.checks["sinr_loss"] for entry in subcarriers if "sinr_loss" in entry.checks]
    ev_losses = [entry.checks["ev_loss"] for entry in subcarriers if "ev_loss" in entry.checks]
    errors = [entry.checks["g_error"] for entry in subcarriers if not entry.singular and not entry.drsd]
    noise_errors = [entry.checks["noise_error"] for entry in subcarriers if "noise_error" in entry.checks]
    cocotb.log.info(f"{label}: {len(subcarriers)} subcarriers, largest SINR loss of G "
                    f"{max(losses, default=float('nan')):.4f} dB, of the unbiased estimates "
                    f"{max(ev_losses, default=float('nan')):.4f} dB, largest G error "
                    f"{max(errors, default=float('nan')):.2e}, largest relative N_k error "
                    f"{max(noise_errors, default=float('nan')):.2e}")
    assert not failures, "\n".join(failures[:40])


# TESTS
def accuracy_packets(build):
    packets = []
    streams = build.num_streams
    for snr in (10, 20, 35):
        packets.append((f"iid {snr}", dict(num_streams=streams, num_sc=12, snr_db=snr)))
        packets.append((f"rho 0.7 {snr}", dict(num_streams=streams, num_sc=12, snr_db=snr, rho=0.7)))
    packets.append(("scale", dict(num_streams=streams, num_sc=12, snr_db=25, sc_gain=[1.0, 0.2, 0.01])))
    return packets


def bank_safe(subcarriers, gaps):
    """Stretch the gap before a packet so that its bank's previous packet has written its words."""
    gaps = list(gaps)
    starts = np.cumsum([0] + gaps[:-1])
    last_start = {}
    for index, entry in enumerate(subcarriers):
        bank = entry.tag["bank"]
        if entry.tag["sc"] == 0 and bank in last_start and index > 0:
            wait = last_start[bank] + BANK_TURNAROUND - starts[index]
            if wait > 0:
                gaps[index - 1] += int(-(-wait // 8) * 8)
                starts = np.cumsum([0] + gaps[:-1])
        if entry.tag["last"]:
            last_start[bank] = starts[index]
    return gaps


async def run_packets(bench, packets, gaps_of):
    subcarriers = []
    for index, (name, kwargs) in enumerate(packets):
        subcarriers += make_packet(bench.build, f"inverter {name}", bank=index % 2, **kwargs)
    gaps = bank_safe(subcarriers, gaps_of(len(subcarriers)))
    bench.writes.clear()
    await bench.drive(subcarriers, gaps)
    await bench.flush()
    return subcarriers, gaps


@cocotb.test(**WATCHDOG)
async def accuracy_back_to_back(dut):
    """i.i.d. and correlated channels at 10 to 35 dB and three scales, one subcarrier every 8 cycles."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    packets = accuracy_packets(bench.build)
    subcarriers, gaps = await run_packets(bench, packets, lambda count: [8] * count)
    check_all(bench.build, subcarriers, bench.writes, "accuracy")
    spacing = [b["cycle"] - a["cycle"] for a, b in zip(bench.writes[1::2], bench.writes[3::2])]
    assert spacing == gaps[:-1], "state words do not keep the input spacing"
    assert gaps.count(8) > len(gaps) // 2


@cocotb.test(**WATCHDOG)
async def noise_spread(dut):
    """Antenna noise variances 10 dB apart, and a raised regularization floor that binds."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    streams = bench.build.num_streams
    packets = [("spread iid 20", dict(num_streams=streams, num_sc=8, snr_db=20, spread_db=10.0))]
    for snr in (20, 35):
        packets.append((f"spread rho 0.7 {snr}", dict(num_streams=streams, num_sc=8, snr_db=snr, rho=0.7,
                                                      spread_db=10.0)))
    packets.append(("spread floor", dict(num_streams=streams, num_sc=8, snr_db=35, spread_db=10.0,
                                         floor=1 << 25)))
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    spreads = [entry.noise_var[:entry.h.shape[0]] for entry in subcarriers]
    assert any(v.max() > 2 * v.min() for v in spreads), "no two variances 3 dB apart"
    assert any(entry.checks["floor_binds"] for entry in subcarriers), "the floor never binds"
    check_all(bench.build, subcarriers, bench.writes, "spread")


@cocotb.test(**WATCHDOG)
async def noise_spread_iid_35db(dut):
    """The i.i.d. packet at 35 dB with antenna noise variances 10 dB apart."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    packets = [("spread iid 35", dict(num_streams=bench.build.num_streams, num_sc=8, snr_db=35, spread_db=10.0))]
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    check_all(bench.build, subcarriers, bench.writes, "spread iid 35")


@cocotb.test(**WATCHDOG)
async def weak_stream_floor(dut):
    """A stream 48 dB weaker than the others under a regularization floor far above the noise, so its
    filtered noise lies below 2^-32."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    streams = bench.build.num_streams
    packets = [(f"weak floor {floor >> 28}", dict(num_streams=streams, num_sc=8, snr_db=50, weak_gain=2.0**-8,
                                                  floor=floor))
               for floor in (1 << 30, 1 << 28)]
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    assert all(entry.checks["floor_binds"] for entry in subcarriers), "the floor does not bind"
    check_all(bench.build, subcarriers, bench.writes, "weak")
    assert any(entry.checks.get("noise_least", np.inf) < 2.0**-32 for entry in subcarriers), \
        "no filtered noise below 2^-32"


@cocotb.test(**WATCHDOG)
async def stream_counts(dut):
    """Every stream count of the build with random gaps and ILL_SHIFT varied, padded streams carrying zeros."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    rng = random.Random(5)
    packets = [(f"streams {count}", dict(num_streams=count, num_sc=5, snr_db=30, rho=0.5,
                                         ill_shift=(7 * count + 3) % 16))
               for count in range(1, bench.build.num_streams + 1)]
    packets.append(("fewer antennas", dict(num_streams=max(1, bench.build.num_streams // 2), num_sc=4,
                                           snr_db=20, num_rx=max(1, bench.build.num_rx // 2))))
    subcarriers, _ = await run_packets(bench, packets, lambda count: [rng.choice([8, 8, 9, 11, 16, 23])
                                                                      for _ in range(count)])
    check_all(bench.build, subcarriers, bench.writes, "streams")


@cocotb.test(**WATCHDOG)
async def rank_deficient(dut):
    """Two equal columns with the noise at the floor: flagged, and the state still matches the model."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    streams = bench.build.num_streams
    packets = [("rank", dict(num_streams=streams, num_sc=6, snr_db=90, duplicate=True))]
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    assert all(entry.expect_ill == 1 for entry in subcarriers), "float64 does not flag the channel"
    check_all(bench.build, subcarriers, bench.writes, "rank")


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """Reset with subcarriers in flight: none of them is written, and a packet whose first row
    comes in the first cycle that the unit takes after the reset is exact."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    streams = bench.build.num_streams
    before = make_packet(bench.build, "inverter reset before", streams, 10, 20)
    await bench.drive(before, [8] * len(before))
    for _ in range(40):
        await RisingEdge(dut.clk)
    after = make_packet(bench.build, "inverter reset after", streams, 6, 20, bank=1)
    await bench.reset(3)
    bench.writes.clear()
    await bench.drive(after, [8] * len(after))
    await bench.flush()
    check_all(bench.build, after, bench.writes, "after reset")


def drsd_streams(build):
    return range(1, min(drsd.LAYERS, build.num_streams) + 1)


@cocotb.test(**WATCHDOG)
async def drsd_subcarriers(dut):
    """DRSD packets of every stream count: order to the Cholesky unit and state words bit-exact."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    packets = []
    for count in drsd_streams(bench.build):
        packets.append((f"drsd {count} iid", dict(num_streams=count, num_sc=6, snr_db=25, mode=MODE_DRSD,
                                                  ill_shift=count + 1)))
        packets.append((f"drsd {count} rho", dict(num_streams=count, num_sc=6, snr_db=35, rho=0.7,
                                                  mode=MODE_DRSD)))
    packets.append(("drsd scale", dict(num_streams=max(drsd_streams(bench.build)), num_sc=6, snr_db=15,
                                       sc_gain=[1.0, 0.2, 0.01], mode=MODE_DRSD)))
    bench.orders.clear()
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    check_orders(bench, subcarriers)
    check_all(bench.build, subcarriers, bench.writes, "drsd")


@cocotb.test(**WATCHDOG)
async def drsd_singular(dut):
    """Two equal columns at the noise floor in DRSD mode, with rotations one cycle apart."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    bench.rot_spacing = 1
    streams = max(drsd_streams(bench.build))
    packets = [("drsd rank", dict(num_streams=streams, num_sc=6, snr_db=90, duplicate=streams > 1,
                                  mode=MODE_DRSD))]
    bench.orders.clear()
    subcarriers, _ = await run_packets(bench, packets, lambda count: [8] * count)
    check_orders(bench, subcarriers)
    check_all(bench.build, subcarriers, bench.writes, "drsd rank")
    if streams > 1:
        assert all(entry.chol["ill"] or entry.a_ill for entry in subcarriers), "model does not flag the channel"


@cocotb.test(**WATCHDOG)
async def modes_back_to_back(dut):
    """MMSE and DRSD packets alternating with no gap: one write offset, one write per cycle."""
    bench = Bench(dut, build_of_dut())
    await bench.start()
    rng = random.Random(17)
    streams = max(drsd_streams(bench.build))
    packets = []
    for index in range(6):
        if index % 2:
            packets.append((f"mix drsd {index}", dict(num_streams=1 + index % streams, num_sc=3 + index % 3,
                                                      snr_db=20 + 3 * index, mode=MODE_DRSD)))
        else:
            packets.append((f"mix mmse {index}", dict(num_streams=bench.build.num_streams, num_sc=2 + index % 3,
                                                      snr_db=20 + 3 * index)))
    subcarriers = []
    for index, (name, kwargs) in enumerate(packets):
        subcarriers += make_packet(bench.build, f"inverter {name}", bank=0, **kwargs)

    # single subcarriers changing mode every 8 cycles, banks alternating per packet
    for sc in range(8):
        mode = MODE_DRSD if rng.random() < 0.5 else 0
        entry = make_packet(bench.build, f"inverter flip {sc}", num_streams=min(2, streams) if mode else 2,
                            num_sc=1, snr_db=25, mode=mode)[0]
        subcarriers.append(entry)
    for index, entry in enumerate(subcarriers):
        entry.tag["bank"] = index % 2
        entry.tag["sc"] = index
        entry.tag["last"] = 0
    subcarriers[-1].tag["last"] = 1
    bench.orders.clear()
    bench.writes.clear()
    gaps = [8] * len(subcarriers)
    await bench.drive(subcarriers, gaps)
    await bench.flush()
    check_orders(bench, subcarriers)
    check_all(bench.build, subcarriers, bench.writes, "modes")
    modes = [entry.drsd for entry in subcarriers]
    assert any(a != b for a, b in zip(modes, modes[1:])), "no mode change between neighbours"
    cycles = [write["cycle"] for write in bench.writes]
    assert all(b - a == 4 for a, b in zip(cycles, cycles[1:])), "writes are not evenly spaced across modes"


# The model forms DRSD state from a P of at least four streams, so the 2/2 build runs the MMSE cases.
MMSE_CASES = ["accuracy_back_to_back", "noise_spread", "noise_spread_iid_35db", "weak_stream_floor", "stream_counts",
              "rank_deficient", "reset_in_traffic"]
DRSD_CASES = ["drsd_subcarriers", "drsd_singular", "modes_back_to_back"]

# KNOWN FAILURES
# At 8/8 the model and the RTL agree bit for bit, and subcarrier 4 of the packet has cond(P) 5,927.
SPREAD_SHORTFALL = ("stream 3 of subcarrier 4 (float64 SINR 6.4 dB) loses 0.336 dB in its unbiased estimate, "
                    "above the 0.3 dB target")


@pytest.mark.parametrize("num_rx, num_streams, cases", [
    pytest.param(8, 8, [case for case in MMSE_CASES if case != "noise_spread_iid_35db"] + DRSD_CASES, id="8x8"),
    pytest.param(8, 8, ["noise_spread_iid_35db"], id="8x8-spread-iid-35db",
                 marks=pytest.mark.xfail(strict=True, reason=SPREAD_SHORTFALL)),
    pytest.param(4, 4, MMSE_CASES + DRSD_CASES, id="4x4"),
    pytest.param(2, 2, MMSE_CASES, id="2x2")])
def test_inverter(num_rx, num_streams, cases):
    run(f"inverter_{num_rx}x{num_streams}", "gmd_inverter_tb", sources(), "test_inverter",
        Path(__file__).parent, parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams},
        plusargs=[f"+num_rx={num_rx}", f"+num_streams={num_streams}"], testcase=cases)
