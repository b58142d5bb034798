"""Prove a surviving mutant equivalent to the original module with Yosys's equivalence passes.

Usage: equiv.py ID [ID ...]
The module is the one in the mutated file, read with every file of rtl/gmd.f at its default parameters,
flattened, and compared register by register (equiv_struct, equiv_simple, then equiv_induct). A unit with interface
ports is read through the flat wrapper of its unit test.
"""

import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run import REPO, apply, load

# Flat wrappers of units whose ports are interfaces
WRAPPERS = {
    "gmd_chan_ingest": ("gmd_chan_ingest_tb", "dv/unit/ingest/gmd_chan_ingest_tb.sv"),
}


def sources(root):
    files = []
    for line in (REPO / "rtl" / "gmd.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(str(root / line))
    return " ".join(files)


def read(top, root, name, extra=""):
    return (f"read_slang --top {top} {sources(root)} {extra}\nhierarchy -top {top}\nproc\nmemory\nopt_clean\n"
            f"flatten\nopt_clean\nrename {top} {name}\ndesign -save {name}_design\n")


def prove(row):
    root = apply(row)
    if root is None:
        return row, "line gone"
    top, extra = WRAPPERS.get(Path(row["file"]).stem, (Path(row["file"]).stem, ""))
    extra = str(REPO / extra) if extra else ""
    script = root / "equiv.ys"
    script.write_text(
        read(top, REPO, "gold", extra) + "design -reset\n" + read(top, root, "gate", extra)
        + "design -load gold_design\ndesign -copy-from gate_design -as gate gate\n"
        "equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_struct\nequiv_simple -seq 2\nequiv_induct\n"
        "equiv_status -assert\n")
    result = subprocess.run(["yosys", "-q", "-l", str(root / "equiv.log"), str(script)],
                            capture_output=True, text=True)
    return row, "proved equivalent" if result.returncode == 0 else "not proved"


def main():
    rows = {row["id"]: row for row in load()}
    with ThreadPoolExecutor(max_workers=4) as pool:
        outcomes = list(pool.map(prove, [rows[identifier] for identifier in sys.argv[1:]]))
    for row, outcome in outcomes:
        print(f"mutant {row['id']} {row['file']}:{row['line']}: {outcome}")
    return 0 if all(outcome == "proved equivalent" for _, outcome in outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
