import itertools
import random
import re
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from common.watchdog import WATCHDOG
from common.runner import REPO, lib_files, run

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import drsd, drsd_pair, gram, ingest  # noqa: E402
from gmd_model.formats import NOISE_FRAC, P_FRAC, P_W, to_unsigned, ufloat_pack  # noqa: E402
from gmd_model.packet import REG_FLOOR_RESET  # noqa: E402

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "rtl/units/drsd/gmd_perm_chol_pkg.sv",
    "rtl/if/gmd_gram_if.sv",
    "rtl/if/gmd_order_if.sv",
    "rtl/if/gmd_chol_if.sv",
    "rtl/units/gmd_rsqrt_seed.sv",
    "rtl/units/gmd_rsqrt.sv",
    "rtl/units/inverter/gmd_ldl_delay.sv",
    "rtl/units/inverter/gmd_ldl_mul.sv",
    "rtl/units/inverter/gmd_recip_iter.sv",
    "rtl/units/inverter/gmd_recip.sv",
    "rtl/units/drsd/gmd_perm_chol_layer.sv",
    "rtl/units/drsd/gmd_perm_chol_exp.sv",
    "rtl/units/drsd/gmd_perm_chol.sv",
    "dv/checkers/gmd_perm_chol_chk.sv",
    "dv/unit/perm_chol/gmd_perm_chol_tb.sv",
]

# pre_tag_t fields, most significant first
TAG_FIELDS = [("bank", 1), ("sc", 10), ("last", 1), ("e", 4), ("lambda", 38), ("num_streams", 4),
              ("ill_shift", 4), ("drsd", 1), ("pair", 1)]
LAYERS = 4
SC_PERIOD = 8
ROT_PERIOD = 2
RING = 32
ILL_SHIFT = 2


def chol_latency():
    """CHOL_LATENCY as the DRSD package sets it."""
    text = (REPO / "rtl/units/drsd/gmd_drsd_pkg.sv").read_text()
    return int(re.search(r"CHOL_LATENCY\s*=\s*(\d+)", text).group(1))


LATENCY = chol_latency()


def build_streams():
    return int(cocotb.plusargs["num_streams"])


def build_rx():
    return 8 if build_streams() > 4 else 4


def pack_tag(tag):
    word = 0
    for name, width in TAG_FIELDS:
        word = (word << width) | (int(tag.get(name, 0)) & ((1 << width) - 1))
    return word


# STIMULUS
@dataclass
class Subcarrier:
    """One subcarrier's Gram packet and order, with the model's answer."""

    p: np.ndarray  # (S, S, 2) as driven on the Gram interface
    tag: dict
    order: list
    order_ill: int
    expected: dict = None

    def model(self):
        n = self.tag["num_streams"]
        p4 = [[tuple(int(v) for v in self.p[i, j]) for j in range(LAYERS)] for i in range(LAYERS)]
        if self.tag.get("pair"):
            self.expected = drsd_pair.perm_chol(p4, self.tag["lambda"], n, self.order, self.tag["ill_shift"],
                                                pair=True)
        else:
            self.expected = drsd.perm_chol(p4, self.tag["lambda"], n, self.order, self.tag["ill_shift"])
        return self

    def rotations(self):
        n = self.tag["num_streams"]
        return drsd_pair.pair_rotations(n) if self.tag.get("pair") else n


def vblast_order(p, n):
    """Used streams by ascending float [P^-1]_kk, then the unused ones by index."""
    a = (p[:n, :n, 0] + 1j * p[:n, :n, 1]) / 2.0**P_FRAC
    try:
        diag = np.real(np.diag(np.linalg.inv(a)))
    except np.linalg.LinAlgError:
        diag = np.zeros(n)
    used = [int(k) for k in np.argsort(diag, kind="stable")]
    return used + list(range(n, LAYERS))


def random_order(rng, n):
    used = list(range(n))
    rng.shuffle(used)
    return used + list(range(n, LAYERS))


def channel_subcarriers(h, noise, n, num_rx, floor=REG_FLOOR_RESET, ill_shift=ILL_SHIFT, order_of=None,
                        rng=None):
    """Gram packets from port channels (sc, NUM_RX, S, 2) through the ingest and Gram models."""
    rows = ingest.ingest(noise, h, num_rx, n, floor)
    p_all = gram.gram(rows["h_norm"], rows["lambda"], n)
    result = []
    for index in range(h.shape[0]):
        p = p_all[index]
        order = order_of(rng, n) if order_of else vblast_order(p, n)
        tag = {"bank": 0, "sc": 0, "last": 0, "e": int(rows["e"][index]),
               "lambda": int(rows["lambda"][index]), "num_streams": n, "ill_shift": ill_shift,
               "drsd": 1}
        result.append(Subcarrier(p=p, tag=tag, order=order, order_ill=0))
    return result


def random_channels(rng, count, n, num_rx, size, rx_total, snr_db, rho=0.0, amp=0.3):
    """Port channel (count, rx_total, size, 2) and noise (rx_total,) of one packet."""
    nrng = np.random.default_rng(rng.getrandbits(32))
    white = (nrng.standard_normal((count, num_rx, n)) + 1j * nrng.standard_normal((count, num_rx, n))) / np.sqrt(2)
    if rho:
        idx = np.arange(n)
        root = np.linalg.cholesky(rho ** np.abs(idx[:, None] - idx[None, :]))
        white = white @ root.T
    h = np.zeros((count, rx_total, size, 2), dtype=np.int64)
    h[:, :num_rx, :n, 0] = np.clip(np.round(white.real * amp * 2**15), -32768, 32767)
    h[:, :num_rx, :n, 1] = np.clip(np.round(white.imag * amp * 2**15), -32768, 32767)
    noise = np.zeros(rx_total, dtype=np.int64)
    variance = amp**2 * n / 10.0 ** (snr_db / 10.0)
    noise[:num_rx] = np.clip(np.round(variance * 2.0**NOISE_FRAC * nrng.uniform(1.0, 2.0, num_rx)), 0,
                             2**32 - 1)
    return h, noise


def mixed_subcarriers(rng, count, size, rx_total, order_of=None):
    """Random stream counts, antenna counts, SNRs and correlations, a few subcarriers each."""
    result = []
    while len(result) < count:
        n = rng.randint(1, LAYERS)
        num_rx = rng.randint(n, rx_total)
        snr = rng.choice([-10, 0, 10, 20, 30, 40, 60])
        rho = rng.choice([0.0, 0.0, 0.7, 0.95])
        amp = rng.choice([0.3, 0.05, 0.9])
        h, noise = random_channels(rng, 4, n, num_rx, size, rx_total, snr, rho, amp)
        floor = rng.choice([REG_FLOOR_RESET, 0, 1 << 20])
        result += channel_subcarriers(h, noise, n, num_rx, floor=floor, ill_shift=rng.randint(0, 15),
                                      order_of=order_of, rng=rng)
    for entry in result:
        entry.order_ill = rng.randint(0, 1) if rng.random() < 0.2 else 0
    return result[:count]


# BENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.size = build_streams()
        self.rx_total = 8 if self.size > 4 else 4
        self.cycle = 0
        self.events = {}  # cycle -> {"gram": entry, "order": entry, "reset": bool}
        self.seen = []  # (cycle, beat)
        self.expected = {}  # cycle -> (entry, rot)
        self.next_sc = 0
        self.in_reset = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle(self):
        dut = self.dut
        dut.gram_valid.value = 0
        dut.gram_p_upper.value = 0
        dut.gram_tag.value = 0
        dut.order_valid.value = 0
        dut.order_sc.value = 0
        dut.order_bank.value = 0
        dut.order_order.value = 0
        dut.order_ill.value = 0

    def p_value(self, p):
        value = 0
        rows, cols = np.triu_indices(self.size)
        for index, (i, j) in enumerate(zip(rows, cols)):
            real, imag = int(p[i, j, 0]), int(p[i, j, 1])
            value |= ((to_unsigned(imag, P_W) << P_W) | to_unsigned(real, P_W)) << (2 * P_W * index)
        return value

    def place(self, entries, start, gaps, lag):
        """Gram packet of each entry at its slot and its order lag cycles later."""
        when = start
        for entry, gap in zip(entries, gaps):
            entry.tag["sc"] = self.next_sc
            entry.tag["bank"] = (self.next_sc >> 5) & 1
            self.next_sc = (self.next_sc + 1) % 1024
            self.events.setdefault(when, {})["gram"] = entry
            self.events.setdefault(when + lag, {})["order"] = entry
            when += gap
        return when

    def expect(self, entry, order_cycle):
        entry.model()
        for rot in range(LAYERS):
            cycle = order_cycle + LATENCY + ROT_PERIOD * rot
            assert cycle not in self.expected, "two beats expected in one cycle"
            self.expected[cycle] = (entry, rot)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            now = self.events.pop(self.cycle, {})
            if int(dut.rst_n.value) and int(dut.chol_valid.value):
                self.seen.append((self.cycle, self.sample()))
            if "reset" in now:
                self.in_reset = now["reset"]
                dut.rst_n.value = 0 if self.in_reset else 1
            self.idle()
            if "gram" in now:
                entry = now["gram"]
                dut.gram_valid.value = 1
                dut.gram_p_upper.value = self.p_value(entry.p)
                dut.gram_tag.value = pack_tag(entry.tag)
            if "order" in now:
                entry = now["order"]
                dut.order_valid.value = 1
                dut.order_sc.value = entry.tag["sc"]
                dut.order_bank.value = entry.tag["bank"]
                dut.order_order.value = sum(k << (2 * i) for i, k in enumerate(entry.order))
                dut.order_ill.value = entry.order_ill
                if now.get("expect", True) and not self.in_reset:
                    self.expect(entry, self.cycle)

    def sample(self):
        dut = self.dut
        return {"rot": int(dut.chol_rot.value), "sc": int(dut.chol_sc.value),
                "factor": dut.chol_factor.value.to_unsigned(), "lambda_d": int(dut.chol_lambda_d.value),
                "lambda_inv": int(dut.chol_lambda_inv.value), "ill": int(dut.chol_ill.value)}

    def check(self, label):
        failures = []
        beats = dict(self.seen)
        for cycle in sorted(set(beats) | set(self.expected)):
            if cycle not in self.expected:
                failures.append(f"cycle {cycle}: unexpected beat {beats[cycle]['rot']}")
                continue
            entry, rot = self.expected[cycle]
            if cycle not in beats:
                failures.append(f"cycle {cycle}: sc {entry.tag['sc']} rotation {rot} missing")
                continue
            got = beats[cycle]
            want = entry.expected
            where = f"sc {entry.tag['sc']} streams {entry.tag['num_streams']} rotation {rot}"
            if got["rot"] != rot or got["sc"] != entry.tag["sc"]:
                failures.append(f"{where}: rot {got['rot']} sc {got['sc']}")
            factor = drsd.rot_state_bits(want["rot"][rot])
            if got["factor"] != factor:
                have = drsd.rot_from_bits(got["factor"])
                model = drsd.rot_from_bits(factor)
                fields = [name for name in model if have[name] != model[name]]
                failures.append(f"{where}: factor fields {fields} differ, "
                                + ", ".join(f"{name} {have[name]} != {model[name]}" for name in fields[:2]))
            if rot == LAYERS - 1:
                ill = int(want["ill"]) | entry.order_ill
                if got["lambda_d"] != want["lambda_d"]:
                    failures.append(f"{where}: lambda_d {got['lambda_d']} != {want['lambda_d']}")
                if got["lambda_inv"] != ufloat_pack(*want["lambda_inv"]):
                    failures.append(f"{where}: lambda_inv differs")
                if got["ill"] != ill:
                    failures.append(f"{where}: ill {got['ill']} != {ill}")
        cocotb.log.info(f"{label}: {len(beats)} beats checked against {len(self.expected)} expected")
        assert not failures, f"{label}:\n" + "\n".join(failures[:30])
        assert self.expected, f"{label}: nothing was checked"


# FLOAT64 CHECK
def float_check(entry):
    """R^H R of the stored factor against the raised, permuted P, where no pivot was clamped."""
    want = entry.expected
    n = entry.tag["num_streams"]
    p = (entry.p[..., 0] + 1j * entry.p[..., 1]) / 2.0**P_FRAC
    raise_by = (want["lambda_d"] - entry.tag["lambda"]) / 2.0**P_FRAC
    worst = 0.0
    for rot in range(entry.rotations()):
        factor = want["rot"][rot]
        if any(d <= want["lambda_d"] for j, d in enumerate(factor["d"]) if factor["perm"][j] < n):
            continue
        scale = 2.0 ** (factor["r_exp"] - drsd.R_MANT_W + 1)
        r = np.zeros((LAYERS, LAYERS), dtype=complex)
        for i in range(LAYERS):
            r[i, i] = factor["r_diag"][i] * scale
        for (i, j), (re_part, im_part) in zip(drsd.PAIRS, factor["r_off"]):
            r[i, j] = complex(re_part, im_part) * scale
        perm = factor["perm"]
        target = np.array([[p[perm[i], perm[j]] if perm[i] < n and perm[j] < n else float(i == j)
                            for j in range(LAYERS)] for i in range(LAYERS)])
        target += np.diag([raise_by if perm[i] < n else 0.0 for i in range(LAYERS)])
        error = np.abs(r.conj().T @ r - target).max() / np.abs(np.diag(target)).max()
        worst = max(worst, error)
    return worst


# TESTS
def spaced(rng, count, full_rate):
    return [SC_PERIOD if full_rate or rng.random() < 0.5 else SC_PERIOD + rng.randint(1, 20)
            for _ in range(count)]


async def started(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


async def drive(bench, entries, start, gaps, lag, label):
    when = bench.place(entries, start, gaps, lag)
    await bench.run(when + lag + LATENCY + 20)
    bench.check(label)


async def lagged_chunks(bench, rng, entries, label):
    """Chunks of 15 orders at lags of 2 to 200 cycles with random gaps."""
    when = 5
    for lag in (2, 40, 90, 200):
        chunk, entries = entries[:15], entries[15:]
        when = bench.place(chunk, when, spaced(rng, len(chunk), False), lag) + lag + 10
    await bench.run(when + LATENCY + 20)
    bench.check(label)


def full_rate_entries(rng, bench, stream_counts, pair):
    entries = []
    for n in stream_counts:
        for snr in (0, 20, 40):
            h, noise = random_channels(rng, 3, n, bench.rx_total, bench.size, bench.rx_total, snr, rho=0.5)
            made = channel_subcarriers(h, noise, n, bench.rx_total)
            entries += as_pair(made) if pair else made
    return entries


def check_float(entries, label):
    worst = max(float_check(entry) for entry in entries)
    cocotb.log.info(f"{label}: largest R^H R error {worst:.2e} of the largest diagonal")
    assert worst < 2.0**-12, f"R^H R error {worst:.2e}"


def gram_tag(n, lam, ill_shift, **extra):
    return {"bank": 0, "sc": 0, "last": 0, "e": 0, "lambda": lam, "num_streams": n, "ill_shift": ill_shift,
            "drsd": 1, **extra}


def loaded_gram(h, size, lam):
    """P of H^H H scaled to a largest diagonal of 2^26, with lambda / 2 added to the diagonal."""
    n = h.shape[1]
    g = h.conj().T @ h
    g *= (1 << 26) / np.abs(np.diag(g)).max()
    p = np.zeros((size, size, 2), dtype=np.int64)
    for i in range(n):
        p[i, i, 0] = int(round(g[i, i].real)) + lam // 2
        for j in range(i + 1, n):
            p[i, j] = [int(round(g[i, j].real)), int(round(g[i, j].imag))]
    return p


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    """Mixed stream counts and channels with random gaps and lags."""
    rng = random.Random(31)
    bench = await started(dut)
    entries = mixed_subcarriers(rng, 60, bench.size, bench.rx_total, order_of=random_order)
    await lagged_chunks(bench, rng, entries, "random traffic")


@cocotb.test(**WATCHDOG)
async def full_rate(dut):
    """An order every 8 cycles from V-BLAST-ordered channels, and a float64 check of R^H R."""
    rng = random.Random(32)
    bench = await started(dut)
    entries = full_rate_entries(rng, bench, (4, 1, 2, 3, 4), pair=False)
    await drive(bench, entries, 4, [SC_PERIOD] * len(entries), 77, "full rate")
    check_float(entries, "full rate")


@cocotb.test(**WATCHDOG)
async def odd_gaps(dut):
    """Orders 8 and 9 cycles apart in turn, so that back-to-back rotations change cycle parity."""
    rng = random.Random(35)
    bench = await started(dut)
    entries = mixed_subcarriers(rng, 40, bench.size, bench.rx_total, order_of=random_order)
    gaps = [SC_PERIOD + index % 2 for index in range(len(entries))]
    await drive(bench, entries, 3, gaps, 1, "odd gaps")


def corner_cases(rng, size, rx_total):
    cases = []
    nrng = np.random.default_rng(7)

    def port(values):
        h = np.zeros((1, rx_total, size, 2), dtype=np.int64)
        values = np.asarray(values)
        h[0, :values.shape[0], :values.shape[1], 0] = np.clip(np.round(values.real * 2**15), -32768, 32767)
        h[0, :values.shape[0], :values.shape[1], 1] = np.clip(np.round(values.imag * 2**15), -32768, 32767)
        return h

    quiet = np.ones(rx_total, dtype=np.int64)

    # rank-deficient H with the noise at its floor
    for n in (2, 3, 4):
        base = (nrng.standard_normal((rx_total, 2)) + 1j * nrng.standard_normal((rx_total, 2))) * 0.2
        mix = nrng.standard_normal((2, n)) + 1j * nrng.standard_normal((2, n))
        h = base @ mix / np.abs(base @ mix).max() * 0.9
        cases += channel_subcarriers(port(h), quiet, n, rx_total, floor=0)
        cases += channel_subcarriers(port(h), quiet, n, rx_total)

    # two identical columns
    for n in (2, 4):
        h = (nrng.standard_normal((rx_total, n)) + 1j * nrng.standard_normal((rx_total, n))) * 0.25
        h[:, 1] = h[:, 0]
        cases += channel_subcarriers(port(h), quiet, n, rx_total, order_of=random_order, rng=rng)
        cases += channel_subcarriers(port(h), quiet * 1000, n, rx_total, order_of=random_order, rng=rng)

    # one antenna at full scale, the others near zero
    for n in (1, 3, 4):
        h = (nrng.standard_normal((rx_total, n)) + 1j * nrng.standard_normal((rx_total, n))) * 2**-13
        h[0, :] = [complex(-1.0, -1.0) if k % 2 else complex(0.999, -1.0) for k in range(n)]
        cases += channel_subcarriers(port(h), quiet * 50, n, rx_total)

    # noise far above the channel, lambda at its cap
    for n in (1, 4):
        h = (nrng.standard_normal((rx_total, n)) + 1j * nrng.standard_normal((rx_total, n))) * 0.3
        loud = np.full(rx_total, 2**32 - 1, dtype=np.int64)
        cases += channel_subcarriers(port(h), loud, n, rx_total)

    # DR-16: h1 = h0 + delta, delta orthogonal to h0, ||delta||^2 = 10 lambda, ||h0||^2 = 1
    h0 = np.zeros(rx_total, dtype=complex)
    h0[:2] = [0.8, 0.36 + 0.48j]
    step = nrng.standard_normal(rx_total) + 1j * nrng.standard_normal(rx_total)
    step -= h0 * np.vdot(h0, step)
    step *= np.sqrt(10 * REG_FLOOR_RESET / 2.0**P_FRAC) / np.linalg.norm(step)
    h = np.stack([h0, h0 + step], axis=1)
    cases += channel_subcarriers(port(h), quiet, 2, rx_total)
    cases += channel_subcarriers(port(h), quiet, 2, rx_total, order_of=lambda _, n: [1, 0, 2, 3])
    return cases


def padded_live(entries, rng, size):
    """Live values in every padded entry of P, which the unit must ignore."""
    for entry in entries:
        n = entry.tag["num_streams"]
        for i in range(size):
            for j in range(i, size):
                if j >= n:
                    entry.p[i, j] = [rng.randint(-(1 << 36), 1 << 36), 0 if i == j else rng.randint(-(1 << 36), 1 << 36)]
    return entries


@cocotb.test(**WATCHDOG)
async def corner_channels(dut):
    """Rank-deficient and duplicated columns, one loud antenna, lambda at its cap, DR-16's channel, live padding."""
    rng = random.Random(33)
    bench = await started(dut)
    entries = corner_cases(rng, bench.size, bench.rx_total)
    live = padded_live(mixed_subcarriers(rng, 12, bench.size, bench.rx_total), rng, bench.size)
    await drive(bench, entries + live, 4, spaced(rng, len(entries) + len(live), True), 30, "corner channels")
    flagged = [entry for entry in entries if entry.expected["ill"]]
    cocotb.log.info(f"corner channels: {len(flagged)} of {len(entries)} flagged by the model")
    assert flagged, "no corner case reached the flag"


def zero_floor_cases(rng, size):
    """lambda = 0 and a diagonal below 2^16, so that lambda_D is zero."""
    cases = []
    for n in range(1, LAYERS + 1):
        for _ in range(2):
            # P keeps a small dominant diagonal, so that no pivot is zero (see zero_channel).
            p = np.zeros((size, size, 2), dtype=np.int64)
            for i in range(n):
                p[i, i, 0] = rng.randint(40000, (1 << 16) - 1)
                for j in range(i + 1, n):
                    p[i, j] = [rng.randint(-2000, 2000), rng.randint(-2000, 2000)]

            # Driven on the Gram tag, because the channel ingest never sends lambda below 2^-28.
            tag = gram_tag(n, 0, rng.randint(0, 15))
            cases.append(Subcarrier(p=p, tag=tag, order=random_order(rng, n), order_ill=0))
    return cases


@cocotb.test(**WATCHDOG)
async def zero_floor(dut):
    """lambda and the floor both zero: 1 / lambda_D is stored as the largest ufloat."""
    rng = random.Random(36)
    bench = await started(dut)
    entries = zero_floor_cases(rng, bench.size)
    await drive(bench, entries, 4, spaced(rng, len(entries), False), 12, "zero floor")
    assert all(entry.expected["lambda_d"] == 0 for entry in entries), "a case left lambda_D = 0"
    assert all(entry.expected["lambda_inv"] == drsd.UFLOAT_MAX for entry in entries)


def floor_edge_cases(rng, size):
    """Diagonal P whose DRSD floor lands on lambda x 2^ILL_SHIFT or one LSB above, at every ILL_SHIFT."""
    cases = []
    for shift in range(16):
        for above in (0, 1):
            n = rng.randint(1, LAYERS)
            lam = rng.randint(1, (1 << (20 - shift)) - 1)
            target = (lam << shift) + above
            p = np.zeros((size, size, 2), dtype=np.int64)
            for i in range(n):
                p[i, i, 0] = rng.randint(lam, target << drsd.DRSD_FLOOR_SHIFT)
            top = rng.randrange(n)
            p[top, top, 0] = (target << drsd.DRSD_FLOOR_SHIFT) + rng.getrandbits(drsd.DRSD_FLOOR_SHIFT)
            tag = gram_tag(n, lam, shift)
            cases.append(Subcarrier(p=p, tag=tag, order=random_order(rng, n), order_ill=0))
    return cases


@cocotb.test(**WATCHDOG)
async def floor_threshold_edges(dut):
    """The DRSD floor exactly at lambda x 2^ILL_SHIFT or one LSB above it, for ILL_SHIFT 0 to 15."""
    rng = random.Random(39)
    bench = await started(dut)
    entries = floor_edge_cases(rng, bench.size)
    await drive(bench, entries, 4, spaced(rng, len(entries), False), 12, "floor threshold edges")
    for entry in entries:
        lam, shift = entry.tag["lambda"], entry.tag["ill_shift"]
        above = entry.expected["lambda_d"] - (lam << shift)
        assert above in (0, 1) and entry.expected["ill"] == above, f"ILL_SHIFT {shift}: case off its edge"


def clamped_cases(rng, size):
    """P = G + (lambda / 2) I with G of rank n - 1, so one pivot of every rotation falls below lambda_D."""
    cases = []
    lam = 1 << 16
    for n in range(2, LAYERS + 1):
        for _ in range(3):
            h = np.array([[complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(n)] for _ in range(n)])
            h[:, n - 1] = h[:, :n - 1] @ np.array([complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(n - 1)])
            tag = gram_tag(n, lam, rng.randint(0, 15))
            cases.append(Subcarrier(p=loaded_gram(h, size, lam), tag=tag, order=random_order(rng, n), order_ill=0))
    return cases


@cocotb.test(**WATCHDOG)
async def clamped_pivots(dut):
    """A pivot below lambda_D is clamped and flags the subcarrier while the floor does not bind."""
    rng = random.Random(38)
    bench = await started(dut)
    entries = clamped_cases(rng, bench.size)
    await drive(bench, entries, 4, spaced(rng, len(entries), False), 12, "clamped pivots")
    for entry in entries:
        want = entry.expected
        assert want["lambda_d"] == entry.tag["lambda"] and want["ill"] == 1
        assert any(d == want["lambda_d"] for rot in want["rot"] for d in rot["d"])


def zero_channel_cases(rng, size):
    """lambda = 0 with P = 0, and with one used stream's row and column of P zero."""
    cases = []
    for n in range(1, LAYERS + 1):
        for zero_stream in [None] + list(range(n)):
            p = np.zeros((size, size, 2), dtype=np.int64)
            if zero_stream is not None:
                if n == 1:
                    continue
                for i in range(n):
                    p[i, i, 0] = rng.randint(40000, (1 << 16) - 1)
                    for j in range(i + 1, n):
                        p[i, j] = [rng.randint(-2000, 2000), rng.randint(-2000, 2000)]
                p[zero_stream, :] = 0
                p[:, zero_stream] = 0
            tag = gram_tag(n, 0, rng.randint(0, 15))
            cases.append(Subcarrier(p=p, tag=tag, order=random_order(rng, n), order_ill=0))
    return cases


@cocotb.test(**WATCHDOG)
async def zero_channel(dut):
    """lambda = 0 with an all-zero P, or a zero row of P: zero pivots, which lambda_D = 0 does not clamp."""
    rng = random.Random(37)
    bench = await started(dut)
    entries = zero_channel_cases(rng, bench.size)
    await drive(bench, entries, 4, spaced(rng, len(entries), False), 12, "zero channel")
    for entry in entries:
        want = entry.expected
        n = entry.tag["num_streams"]
        assert want["lambda_d"] == 0
        if entry.p.any():
            continue
        for rot in want["rot"][:n]:
            assert all(rot["r_diag"][i] == 0 for i in range(LAYERS) if rot["perm"][i] < n)
            assert (rot["r_exp"] == drsd.R_EXP_MIN) == (n == LAYERS)


@cocotb.test(**WATCHDOG)
async def reset_in_traffic(dut):
    """A reset with orders in flight, then a Gram packet and an order in the first cycle after it."""
    rng = random.Random(34)
    bench = await started(dut)
    lag = 20
    before = mixed_subcarriers(rng, 12, bench.size, bench.rx_total, order_of=random_order)
    bench.place(before, 4, [SC_PERIOD] * len(before), lag)

    # The reset falls between the fourth order's last beat and the fifth order's first one.
    fourth = 4 + 3 * SC_PERIOD + lag
    reset_at = fourth + LATENCY + ROT_PERIOD * (LAYERS - 1) + 1
    for index in range(4, len(before)):
        bench.events[4 + SC_PERIOD * index + lag]["expect"] = False
    bench.events.setdefault(reset_at, {})["reset"] = True
    first = reset_at + 3
    bench.events.setdefault(first, {})["reset"] = False

    # The last subcarrier written before the reset is ordered again in the first cycle after it.
    bench.events.setdefault(first, {})["order"] = before[-1]
    after = mixed_subcarriers(rng, 12, bench.size, bench.rx_total)
    await drive(bench, after, first, [SC_PERIOD] * len(after), 40, "reset in traffic")
    assert len(bench.seen) == LAYERS * (4 + 1 + len(after))


# PAIR FORM
def as_pair(entries):
    for entry in entries:
        entry.tag["pair"] = 1
    return entries


def pair_subcarriers(rng, count, size, rx_total, order_of=None):
    """Mixed channels of 2 to 4 streams in the pair form."""
    result = []
    while len(result) < count:
        result += [entry for entry in mixed_subcarriers(rng, 8, size, rx_total, order_of=order_of)
                   if entry.tag["num_streams"] >= 2]
    return as_pair(result[:count])


# Soft pair of each rotation as V-BLAST positions, layer 3 first, from the pairs and layers
# table of the pair mode section
PAIR_TABLE = {2: ((0, 1),), 3: ((0, 2), (2, 1)), 4: ((0, 3), (1, 2))}


def table_perm(order, n, rot):
    """Stream of every layer of a pair rotation, layer 0 first, by the table alone."""
    used = [k for k in order if k < n]
    layer3, layer2 = (used[position] for position in PAIR_TABLE[n][rot])
    hard = [k for k in used if k not in (layer3, layer2)]
    return list(range(n, LAYERS)) + hard[::-1] + [layer2, layer3]


def pair_checked(bench, entries):
    """Every pair subcarrier gave its rotations in the table's layer order, and the 3- and
    4-stream ones two different ones."""
    for entry in entries:
        n = entry.tag["num_streams"]
        made = [rot for rot in entry.expected["rot"] if rot["r_diag"] != [0] * LAYERS or rot["perm"] != [0] * LAYERS]
        where = f"sc {entry.tag['sc']}, order {entry.order[:n]}"
        assert len(made) == entry.rotations(), f"{where}: model made {len(made)} rotations"
        perms = [list(rot["perm"]) for rot in entry.expected["rot"][:entry.rotations()]]
        for rot, perm in enumerate(perms):
            assert perm == table_perm(entry.order, n, rot), f"{where}: rotation {rot} has layers {perm}"
        if n >= 3:
            assert perms[0] != perms[1], f"{where}: both rotations have layers {perms[0]}"


@cocotb.test(**WATCHDOG)
async def pair_random_traffic(dut):
    """Pair subcarriers of 2 to 4 streams with random orders, gaps and lags."""
    rng = random.Random(41)
    bench = await started(dut)
    entries = pair_subcarriers(rng, 60, bench.size, bench.rx_total, order_of=random_order)
    await lagged_chunks(bench, rng, entries, "pair random traffic")
    pair_checked(bench, entries)


@cocotb.test(**WATCHDOG)
async def pair_full_rate(dut):
    """Pair subcarriers in V-BLAST order every 8 cycles, and a float64 check of R^H R."""
    rng = random.Random(42)
    bench = await started(dut)
    entries = full_rate_entries(rng, bench, (4, 2, 3, 4), pair=True)
    await drive(bench, entries, 4, [SC_PERIOD] * len(entries), 77, "pair full rate")
    pair_checked(bench, entries)
    check_float(entries, "pair full rate")


@cocotb.test(**WATCHDOG)
async def pair_every_order(dut):
    """Every order of the used streams at 2, 3 and 4 streams, so every stream takes every pair role."""
    rng = random.Random(44)
    bench = await started(dut)
    rx_total = bench.rx_total
    entries = []
    for n in (2, 3, 4):
        for order in itertools.permutations(range(n)):
            h, noise = random_channels(rng, 1, n, rx_total, bench.size, rx_total, 25, rho=0.3)
            entry = channel_subcarriers(h, noise, n, rx_total)[0]
            entry.order = list(order) + list(range(n, LAYERS))
            entries.append(entry)
    as_pair(entries)
    await drive(bench, entries, 4, [SC_PERIOD] * len(entries), 9, "pair every order")
    assert len(entries) == 2 + 6 + 24
    pair_checked(bench, entries)


def pair_clamped_cases(rng, size):
    """P = G + (lambda / 2) I with G of rank n - 1, whose null vector lies mostly on the stream in
    layer 3 of rotation 0 or 1, so that this layer's pivot falls below lambda_D.

    The other clamped cases do not serve here, because a pair rotation puts only some streams last
    and the pivot of the others can stay above lambda_D.
    """
    cases = []
    lam = 1 << 16
    for n in range(2, LAYERS + 1):
        for rot in range(2 if n > 2 else 1):
            for _ in range(2):
                order = random_order(rng, n)
                last = drsd_pair.pair_layer_perm(order, n, rot)[LAYERS - 1]
                others = [k for k in range(n) if k != last]
                h = np.array([[complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(n)] for _ in range(n)])
                mix = np.array([complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in others])
                mix *= 0.6 / np.linalg.norm(mix)
                h[:, last] = h[:, others] @ mix
                tag = gram_tag(n, lam, rng.randint(0, 15), pair=1)
                cases.append(Subcarrier(p=loaded_gram(h, size, lam), tag=tag, order=order, order_ill=0))
    return cases


@cocotb.test(**WATCHDOG)
async def pair_clamped_pivots(dut):
    """Pair subcarriers whose layer-3 pivot of rotation 0 or 1 is clamped to lambda_D and flags them."""
    rng = random.Random(45)
    bench = await started(dut)
    entries = pair_clamped_cases(rng, bench.size)
    await drive(bench, entries, 4, spaced(rng, len(entries), False), 12, "pair clamped pivots")
    for entry in entries:
        want = entry.expected
        assert want["lambda_d"] == entry.tag["lambda"] and want["ill"] == 1
        assert any(d == want["lambda_d"] for rot in want["rot"][:entry.rotations()] for d in rot["d"])


@cocotb.test(**WATCHDOG)
async def pair_floor_binding(dut):
    """The DRSD floor at lambda x 2^ILL_SHIFT or one LSB above it in the pair form, and lambda_D zero."""
    rng = random.Random(46)
    bench = await started(dut)
    entries = [entry for entry in floor_edge_cases(rng, bench.size) + floor_edge_cases(rng, bench.size)
               if entry.tag["num_streams"] >= 2]
    zero = [entry for entry in zero_floor_cases(rng, bench.size) if entry.tag["num_streams"] >= 2]
    as_pair(entries + zero)
    await drive(bench, entries + zero, 4, spaced(rng, len(entries) + len(zero), False), 12, "pair floor binding")
    raised = [entry for entry in entries if entry.expected["lambda_d"] > entry.tag["lambda"]]
    flagged = [entry for entry in entries if entry.expected["ill"]]
    cocotb.log.info(f"pair floor binding: {len(raised)} of {len(entries)} raised, {len(flagged)} flagged")
    assert raised and flagged and len(flagged) < len(entries)
    assert all(entry.expected["lambda_d"] == 0 for entry in zero)


@cocotb.test(**WATCHDOG)
async def mixed_forms(dut):
    """Pair and one-stream subcarriers back to back at one order every 8 cycles, in random turns."""
    rng = random.Random(48)
    bench = await started(dut)
    entries = mixed_subcarriers(rng, 80, bench.size, bench.rx_total, order_of=random_order)
    for entry in entries:
        entry.tag["pair"] = int(entry.tag["num_streams"] >= 2 and rng.random() < 0.5)
    await drive(bench, entries, 4, [SC_PERIOD] * len(entries), 20, "mixed forms")
    turns = sum(a.tag["pair"] != b.tag["pair"] for a, b in zip(entries, entries[1:]))
    assert turns >= 20, f"only {turns} changes of form"


@pytest.mark.parametrize("num_streams", [8, 4])
def test_perm_chol(num_streams):
    sources = SOURCES[:6] + [str(path) for path in lib_files()] + SOURCES[6:]
    run(f"perm_chol_{num_streams}", "gmd_perm_chol_tb", sources, "test_perm_chol", Path(__file__).parent,
        parameters={"NUM_STREAMS": num_streams}, plusargs=(f"+num_streams={num_streams}",))
