"""Prove a surviving mutant equivalent to the original module with Yosys's equivalence passes.

Usage: equiv.py ID [ID ...]
The module is the one in the mutated file, read with every file of rtl/gmd.f at its default parameters,
flattened, and compared register by register (equiv_struct, equiv_simple, then equiv_induct). A unit with interface
ports is read through the flat wrapper of its unit test.
A unit with a harness in this folder is instead proved only for the traffic that its input rules allow: the harness
drives the original and the mutant from a reset, assumes the rules and asserts that the outputs agree, and SBY
proves the assertions with ABC's PDR.
A harness may name registers at which both copies are cut. The logic in front of them is first proved equal in the
original and the mutant by the register-by-register passes, and the proof then drives each of them in both copies
from one free input of the harness, so only the logic behind them is doubled.
"""

import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run import REPO, apply, bounded, load

TIMEOUT_S = 1800

# Flat wrappers of units whose ports are interfaces
WRAPPERS = {
    "gmd_chan_ingest": ("gmd_chan_ingest_tb", "dv/unit/ingest/gmd_chan_ingest_tb.sv"),
    "gmd_perm_chol": ("gmd_perm_chol_tb", "dv/unit/perm_chol/gmd_perm_chol_tb.sv"),
    "gmd_min_tracker": ("gmd_min_tracker_tb", "dv/unit/min_tracker/gmd_min_tracker_tb.sv"),
    "gmd_soft_sym": ("gmd_soft_sym_tb", "dv/unit/soft_sym/gmd_soft_sym_tb.sv"),
    "gmd_det_seq": ("gmd_det_seq_flat", "dv/mutants/gmd_det_seq_flat.sv"),
}

# Harnesses of units whose input rules the proof needs: top module, file and, optionally, the flattened
# names of the registers at which both copies are cut
HARNESSES = {
    "gmd_min_tracker": ("gmd_min_tracker_legal", "dv/mutants/gmd_min_tracker_legal.sv",
                        ("u_min_tracker.slot_llr", "u_min_tracker.rec_llr[0]", "u_min_tracker.rec_llr[1]",
                         "u_min_tracker.rec_llr[2]", "u_min_tracker.rec_llr[3]")),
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


EQUIV_PASSES = ("equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_struct -icells -fwonly $mux -fwonly $pmux\n"
                "equiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n")


def both(top, extra, root):
    return read(top, REPO, "gold", extra) + "design -reset\n" + read(top, root, "gate", extra) + "design -reset\n"


def cone_script(top, extra, root, cuts):
    """Yosys script that proves the cut registers and the logic in front of them equal in both copies."""
    script = both(top, extra, root) + ("design -copy-from gold_design -as gold gold\n"
                                       "design -copy-from gate_design -as gate gate\n")
    for cut in cuts:
        script += f"select -assert-count 1 gold/w:{cut}\nselect -assert-count 1 gate/w:{cut}\n"
    script += "delete -output gold/o:* gate/o:*\n"
    for cut in cuts:
        script += f"expose gold/w:{cut} gate/w:{cut}\n"
    return script + "opt_clean\n" + EQUIV_PASSES


def port_name(cut):
    """Port of a cut register in the harness's shells: its name in the unit, with an index as a suffix."""
    return cut.rsplit(".", 1)[-1].replace("[", "_").replace("]", "")


def harness_script(top, extra, root, harness):
    """Yosys script of the harness with the flattened original as gold and the mutant as gate."""
    harness_top, harness_file = harness[:2]
    cuts = harness[2] if len(harness) > 2 else ()
    script = both(top, extra, root)
    if cuts:
        # Each register becomes an input port, which the harness's shells declare.
        for name in ("gold", "gate"):
            script += f"design -load {name}_design\n"
            for cut in cuts:
                script += (f"select -assert-count 1 {name}/w:{cut}\nexpose -input {name}/w:{cut}\n"
                           f"cd {name}\nrename {cut} {port_name(cut)}\ncd ..\n")
            script += f"opt_clean\ndesign -save {name}_design\ndesign -reset\n"
    script += (f"read_slang --top {harness_top} {sources(REPO)} {REPO / harness_file}\n"
               f"hierarchy -top {harness_top}\nproc\n"
               "design -copy-from gold_design -as gold gold\ndesign -copy-from gate_design -as gate gate\n"
               f"hierarchy -top {harness_top}\nflatten\nopt_clean\n")

    # Map to single-bit cells before merging, because a multi-bit register that feeds itself (a shift
    # register) is never merged whole, and then the solver would see two copies of the datapath.
    return script + "techmap\nopt -fast\n"


def prove_harness(row, root, top, extra, harness):
    start = time.monotonic()
    if len(harness) > 2 and harness[2]:
        script = root / "cone.ys"
        script.write_text(cone_script(top, extra, root, harness[2]))
        try:
            result = bounded(["yosys", "-q", "-l", str(root / "cone.log"), str(script)], TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return row, "not proved (time-out in front of the cut)"
        if result.returncode != 0:
            return row, "not proved (the cut or the logic in front of it, cone.log)"
    work = root / "proof"
    shutil.rmtree(work, ignore_errors=True)
    config = root / "proof.sby"
    config.write_text("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
                      + harness_script(top, extra, root, harness))
    try:
        result = bounded(["sby", "-f", "-d", str(work), str(config)], max(1, TIMEOUT_S - (time.monotonic() - start)))
    except subprocess.TimeoutExpired:
        return row, "not proved (time-out)"
    (root / "proof.log").write_text(result.stdout + result.stderr)
    return row, "proved equivalent" if result.returncode == 0 else "not proved"


def prove(row):
    root = apply(row)
    if root is None:
        return row, "line gone"
    stem = Path(row["file"]).stem
    top, extra = WRAPPERS.get(stem, (stem, ""))
    extra = str(REPO / extra) if extra else ""
    if stem in HARNESSES:
        return prove_harness(row, root, top, extra, HARNESSES[stem])
    script = root / "equiv.ys"
    script.write_text(
        read(top, REPO, "gold", extra) + "design -reset\n" + read(top, root, "gate", extra)
        + "design -load gold_design\ndesign -copy-from gate_design -as gate gate\n" + EQUIV_PASSES)
    try:
        result = bounded(["yosys", "-q", "-l", str(root / "equiv.log"), str(script)], TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "not proved (time-out)"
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
