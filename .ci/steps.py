import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
LOGS = REPO / "build" / "ci"
IDLE_FILE = LOGS / "test.idle"
MAKE = [os.environ.get("MAKE", "make"), "--no-print-directory"]
POLL_S = 2

TAIL_LINES = 60


def summary(name, lines):
    """Lines of a passing step's log that go to the CI log."""
    if name == "test":
        closing = [line for line in lines if re.match(r"=*\s*\d+ (passed|failed)\b.* in \d", line)]
        return [line for line in lines if line.startswith("built ")] + closing
    return [line for line in lines if line.startswith(f"{name}:")]


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


class Step:
    def __init__(self, name, target, env=None, **variables):
        self.name = name
        self.log = LOGS / f"{name}.log"
        command = MAKE + [target] + [f"{key}={value}" for key, value in variables.items()]
        self.start = time.monotonic()
        with open(self.log, "w") as log:
            self.process = subprocess.Popen(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT,
                                            stdin=subprocess.DEVNULL, env=dict(os.environ, **(env or {})))
        self.status = None

    def poll(self):
        if self.status is None and self.process.poll() is not None:
            self.status = self.process.returncode
            self.report()
        return self.status

    def report(self):
        lines = self.log.read_text(errors="replace").splitlines()
        if self.status == 0:
            for line in summary(self.name, lines):
                print(line)
        else:
            print(f"ci: {self.name} failed (exit {self.status}), last lines of {self.log.relative_to(REPO)}:")
            for line in lines[-TAIL_LINES:]:
                print(f"  {line}")
        took(self.name, self.start)


def took(name, start):
    print(f"ci: {name} took {time.monotonic() - start:.0f} s")


def foreground(name, target):
    start = time.monotonic()
    status = subprocess.run(MAKE + [target], cwd=REPO, stdin=subprocess.DEVNULL).returncode
    if status:
        print(f"ci: {name} failed (exit {status})")
    took(name, start)
    return status


def idle_workers():
    """Idle and all workers of the test run, as its pytest controller last wrote them."""
    try:
        idle, workers = map(int, IDLE_FILE.read_text().split())
        return idle, workers
    except (FileNotFoundError, ValueError):
        return 0, 0


def main():
    # The CI log is a pipe, and the foreground steps write to it directly.
    sys.stdout.reconfigure(line_buffering=True)
    count = cores()
    # Two tasks take three cores, the bank proof's base case and induction step beside the bank cover.
    formal_jobs = max(1, count // 4)
    # A row keeps about one core busy, so five rows fill what the proofs leave once they end.
    mutant_jobs = max(1, 5 * count // 8)
    LOGS.mkdir(parents=True, exist_ok=True)
    IDLE_FILE.unlink(missing_ok=True)
    print(f"ci: {count} cores, proofs {formal_jobs} and mutants {mutant_jobs} at a time")

    # LINT AND ELABORATION
    # A design that does not lint fails every later step, so CI stops here.
    if foreground("lint", "lint"):
        return 1
    failed = ["elab"] if foreground("elab", "elab") else []

    # TEST
    for stale in (REPO / "build" / "cov").glob("*/coverage.*.dat"):
        stale.unlink()
    test = Step("test", "test", env={"GMD_COVERAGE": "1", "GMD_IDLE_FILE": str(IDLE_FILE)})
    print("ci: test started, log in build/ci/test.log")

    # PROOFS AND MUTANTS IN THE TEST'S TAIL
    # They start once half of the test's workers have no item left, so that the cores those
    # workers leave do not stand idle through the tail.
    while test.poll() is None:
        idle, workers = idle_workers()
        if workers and 2 * idle >= workers:
            print(f"ci: {idle} of {workers} test workers idle, proofs and mutants started")
            break
        time.sleep(POLL_S)
    running = [test,
               Step("formal", "formal", FORMAL_JOBS=formal_jobs),
               Step("mutants", "mutants", MUTANT_JOBS=mutant_jobs)]

    # COVERAGE OF THE TEST RUN
    while running:
        time.sleep(POLL_S)
        for step in list(running):
            if step.poll() is None:
                continue
            running.remove(step)
            if step.status:
                failed.append(step.name)
            if step is test and foreground("coverage", "coverage-report"):
                failed.append("coverage")

    if failed:
        print(f"ci: failed: {' '.join(failed)}")
        return 1
    print("ci: every step passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
