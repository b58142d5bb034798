"""Apply each mutant of the table to a copy of rtl/ and run its test; every CI row must be killed.

Usage: run.py [--jobs N] [--all] [ID ...]
Without IDs, rows marked yes are run against their tests and rows marked equiv are proved equivalent by equiv.py.
A mutant that does not build, or whose line is gone, is reported so that its row can leave the table.
A wall-clock time-out is not a kill, and neither is a test run that pytest ends on an error of its own.
"""

import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WORK = REPO / "build" / "mutants"
TIMEOUT_S = 900
MARKS = ("yes", "equiv", "no")


# Wall seconds of a row by the test it runs or the module it proves, the longest of each in one
# make mutants at 4 workers on the shared machine. Rows start longest first, and a test or module
# that is not listed starts among the long ones.
TEST_SECONDS = {
    "dv/unit/inverter": 139,
    "dv/unit/inv_pack": 112,
    "dv/unit/linear_det": 108,
    "dv/unit/drsd_front": 107,
    "dv/unit/det_seq": 99,
    "dv/unit/ingest": 95,
    "dv/unit/demapper": 92,
    "dv/unit/min_tracker": 92,
    "dv/unit/perm_chol": 88,
    "dv/unit/job_ctrl": 78,
    "dv/unit/cand_gen": 76,
    "dv/unit/soft_sym": 67,
    "dv/unit/state_mem": 57,
    "dv/unit/llr_assembler": 38,
}
PROOF_SECONDS = {
    "gmd_min_tracker": 675,
    "gmd_perm_chol": 362,
    "gmd_soft_sym": 221,
    "gmd_demap_stream": 80,
    "gmd_job_banks": 85,
    "gmd_chan_ingest": 40,
    "gmd_inv_gnorm": 5,
    "gmd_cmat_norm": 5,
    "gmd_sic_coef": 6,
}
NEW_SECONDS = 300


# Peak memory of a row in GB. The harness proofs held 5.5 GB each while Yosys prepared them, a
# plain Yosys proof up to 1.7 GB and a test row well under 1 GB.
HARNESS_GIGABYTES = 6
PROOF_GIGABYTES = 2
TEST_GIGABYTES = 1

# A starting row reaches its peak within this time, so rows that started more recently are
# counted at their peak, not at what the kernel already sees of them.
RAMP_S = 120
MEMORY_POLL_S = 5


def expected_seconds(row):
    if row["ci"] == "equiv":
        return PROOF_SECONDS.get(Path(row["file"]).stem, NEW_SECONDS)
    return TEST_SECONDS.get(row["test"].rstrip("/"), NEW_SECONDS)


def expected_gigabytes(row):
    if row["ci"] != "equiv":
        return TEST_GIGABYTES
    from equiv import HARNESSES
    harnessed = row["id"] in HARNESSES or Path(row["file"]).stem in HARNESSES
    return HARNESS_GIGABYTES if harnessed else PROOF_GIGABYTES


def available_gigabytes():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except OSError:
        pass
    return None


class MemoryGate:
    """Hold a row back while the available memory does not cover it and the rows still ramping up.

    The first row always starts, so a small machine runs the rows one at a time instead of stopping.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.running = 0
        self.ramping = []

    def enter(self, gigabytes):
        while True:
            with self.lock:
                now = time.monotonic()
                self.ramping = [(start, size) for start, size in self.ramping if now - start < RAMP_S]
                available = available_gigabytes()
                reserved = sum(size for _, size in self.ramping)
                if not self.running or available is None or available - reserved >= gigabytes:
                    self.running += 1
                    self.ramping.append((now, gigabytes))
                    return
            time.sleep(MEMORY_POLL_S)

    def leave(self):
        with self.lock:
            self.running -= 1


GATE = MemoryGate()


def available_cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def load():
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def apply(row):
    root = WORK / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(REPO / "rtl", root / "rtl")
    target = root / row["file"]
    text = target.read_text().splitlines()
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].strip() != row["old"]:
        # The line moved: take the single line that still holds the old text.
        matches = [index for index, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    indent = text[number][: len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + row["new"]
    target.write_text("\n".join(text) + "\n")
    return root


def bounded(command, timeout, **options):
    """subprocess.run in a session of its own, so that a time-out also ends the simulator or solver
    that the command started."""
    with subprocess.Popen(command, start_new_session=True, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                          text=True, **options) as process:
        try:
            stdout, stderr = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            raise
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def builds(root):
    """The mutated copy passes both front ends of make lint, errors only."""
    commands = (
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "gmd_top",
         "-f", "rtl/gmd_large.f"],
        ["slang", "--quiet", "--top", "gmd_top", "-f", "rtl/gmd_large.f"],
    )
    return all(subprocess.run(command, cwd=root, capture_output=True, text=True).returncode == 0
               for command in commands)


def run(row):
    root = apply(row)
    if root is None:
        return row, "line gone"
    if not builds(root):
        return row, "does not build"
    if not row["test"]:
        return row, "no test named"
    env = dict(os.environ, GMD_RTL_ROOT=str(root), GMD_BUILD_TAG=f"mutants/{row['id']}/sim")
    try:
        result = bounded([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
                         TIMEOUT_S, cwd=REPO, env=env)
    except subprocess.TimeoutExpired:
        return row, "survived (time-out)"
    log = result.stdout + result.stderr
    (root / "pytest.log").write_text(log)
    if result.returncode == 0:
        return row, "survived"
    # A test bench that does not compile proves nothing about the mutant.
    if "%Error: Exiting due to" in log or "No tests were discovered" in log:
        return row, "test does not build"
    # Only failed tests kill. pytest exits 2 to 5 on an interrupt, an internal or usage error or
    # an empty collection, none of which ran the test.
    if result.returncode != 1:
        return row, f"test did not run (pytest exit {result.returncode})"
    return row, "killed"


def settle(row):
    """Kill a test row, or prove an equiv row equivalent, and time it."""
    GATE.enter(expected_gigabytes(row))
    try:
        start = time.monotonic()
        if row["ci"] == "equiv":
            from equiv import prove
            row, outcome = prove(row)
        else:
            row, outcome = run(row)
        return row, outcome, time.monotonic() - start
    finally:
        GATE.leave()


def main():
    args = sys.argv[1:]
    # Each worker runs one row, whose model compile takes two cores (GMD_BUILD_JOBS).
    workers = max(1, available_cores() // 2)
    if "--jobs" in args:
        index = args.index("--jobs")
        workers = int(args[index + 1])
        del args[index:index + 2]
    rows = load()
    unknown = [row for row in rows if row.get("ci") not in MARKS]
    if unknown:
        for row in unknown:
            print(f"mutant {row['id']:>3}: ci column is {row.get('ci')!r}, not one of {', '.join(MARKS)}")
        return 1
    if "--all" in args:
        chosen = rows
    elif args:
        chosen = [row for row in rows if row["id"] in args]
    else:
        chosen = [row for row in rows if row["ci"] in ("yes", "equiv")]
    if not chosen:
        print("mutants: no row selected")
        return 1
    print(f"mutants: {len(chosen)} rows, {workers} at a time", flush=True)
    with ThreadPoolExecutor(max_workers=workers) as pool:
        ordered = sorted(chosen, key=expected_seconds, reverse=True)
        outcomes = list(pool.map(settle, ordered))
    bad = 0
    for row, outcome, seconds in sorted(outcomes, key=lambda triple: int(triple[0]["id"])):
        print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {row['operator']}: {outcome} ({seconds:.0f} s)")
        if outcome not in ("killed", "proved equivalent"):
            bad += 1
    killed = sum(1 for _, outcome, _ in outcomes if outcome == "killed")
    proved = sum(1 for _, outcome, _ in outcomes if outcome == "proved equivalent")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {bad} neither, of {len(outcomes)} run")
    if not args:
        for row in rows:
            if row not in chosen:
                print(f"mutant {row['id']:>3} not run: {row.get('note', '')}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
