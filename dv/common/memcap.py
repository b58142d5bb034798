import os
import signal
import subprocess
import sys
import time
from pathlib import Path

RESERVE = 1.5 * 2**30  # left to other jobs on a shared machine


def tree(root):
    """The process and all of its descendants."""
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            parent = int((entry / "stat").read_text().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry.name))
    found, todo = [], [root]
    while todo:
        pid = todo.pop()
        found.append(pid)
        todo += children.get(pid, [])
    return found


def resident(pids):
    """Proportional set size of the processes, so pages they share count once."""
    total = 0
    for pid in pids:
        try:
            for line in Path(f"/proc/{pid}/smaps_rollup").read_text().splitlines():
                if line.startswith("Pss:"):
                    total += int(line.split()[1]) * 1024
        except (OSError, IndexError, ValueError):
            pass
    return total


def available():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024
    return 0


def main():
    limit = int(float(sys.argv[1]) * 2**30)
    command = sys.argv[2:]
    # The simulator reserves several GB of address space at start, so a limit on virtual memory
    # (prlimit --as) stops it long before its resident memory is large. The resident memory of
    # the whole process tree is watched instead.
    # The job is also stopped when the machine runs low, so that the kernel's out-of-memory
    # killer does not pick another job.
    process = subprocess.Popen(command, start_new_session=True)

    def stop(*_):
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()

    signal.signal(signal.SIGTERM, lambda *_: (stop(), sys.exit(1)))
    signal.signal(signal.SIGINT, lambda *_: (stop(), sys.exit(1)))
    peak = 0
    while process.poll() is None:
        used = resident(tree(process.pid))
        peak = max(peak, used)
        free = available()
        if used > limit or free < RESERVE:
            stop()
            print(f"memcap: stopped at {used / 2**30:.1f} GB, limit {limit / 2**30:.1f} GB, "
                  f"{free / 2**30:.1f} GB left on the machine", file=sys.stderr)
            return 1
        time.sleep(0.5)
    print(f"memcap: peak resident {peak / 2**30:.2f} GB", file=sys.stderr)
    return process.returncode


if __name__ == "__main__":
    sys.exit(main())
