"""Prove a surviving mutant equivalent to the original module with Yosys's equivalence passes.

Usage: equiv.py [--params NAME=VALUE,...] ID [ID ...]
The module is the one in the mutated file, read with every file of rtl/gmd.f at its default parameters,
flattened, and compared register by register (equiv_struct, equiv_simple, then equiv_induct). A unit with interface
ports is read through the flat wrapper of its unit test.
A unit with a harness in this folder is instead proved only for the traffic that its input rules allow: the harness
drives the original and the mutant from a reset, assumes the rules and asserts that the outputs agree, and SBY
proves the assertions with ABC's PDR.
A unit listed under MERGED is proved by merging: both copies are read without implicit memories into one miter,
every cell of the mutant with the type, parameters and inputs of a cell of the original is merged into it, and the
row holds when the miter's trigger is left as the constant 0.
HARNESSES and SIZES take a row ID as well as a unit, and the row's own entry comes first. A row listed under SIZES
is proved at each parameter set given there, and --params replaces that list by one set.
A harness may name registers at which both copies are cut. The logic in front of them is first proved equal in the
original and the mutant by the register-by-register passes, and the proof then drives each of them in both copies
from one free input of the harness, so only the logic behind them is doubled.
"""

import json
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

# Harnesses of units or rows whose input rules the proof needs: top module, file, the parameters of its
# port shells, which are cleared before the flattened copies replace the shells, and the flattened names of
# the registers at which both copies are cut
HARNESSES = {
    "gmd_min_tracker": ("gmd_min_tracker_legal", "dv/mutants/gmd_min_tracker_legal.sv", (),
                        ("u_min_tracker.slot_llr", "u_min_tracker.rec_llr[0]", "u_min_tracker.rec_llr[1]",
                         "u_min_tracker.rec_llr[2]", "u_min_tracker.rec_llr[3]")),
    "gmd_job_banks": ("gmd_job_banks_legal", "dv/mutants/gmd_job_banks_legal.sv", (), ()),
    "71": ("gmd_det_seq_legal", "dv/mutants/gmd_det_seq_legal.sv",
           ("NUM_RX", "NUM_STREAMS", "MAX_SUBCARRIERS", "WORD_W", "AXIS_W", "HALF"), ()),
}

# Harnesses whose two copies start every register without a reset at 0, because the PDR search would
# otherwise start them apart and compare data that neither copy has written yet
SAME_START = {"gmd_det_seq_legal"}

# Units proved by merging the two copies
MERGED = {"gmd_sic_coef"}

# Parameter sets of units whose rows must hold in both builds
LARGE = {"NUM_RX": 8, "NUM_STREAMS": 8, "MAX_SUBCARRIERS": 1024}
SMALL = {"NUM_RX": 4, "NUM_STREAMS": 4, "MAX_SUBCARRIERS": 256}
SIZES = {"71": (LARGE, SMALL)}


def sources(root):
    files = []
    for line in (REPO / "rtl" / "gmd.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(str(root / line))
    return " ".join(files)


def overrides(params):
    return "".join(f" -G {name}={value}" for name, value in params.items())


def read(top, root, name, extra="", params=None):
    return (f"read_slang --top {top}{overrides(params or {})} {sources(root)} {extra}\nhierarchy -top {top}\n"
            f"proc\nmemory\nopt_clean\nflatten\nopt_clean\nrename {top} {name}\ndesign -save {name}_design\n")


def read_plain(top, root, name, extra="", params=None):
    """The module with every unpacked array as plain registers, so that opt_merge can pair them up."""
    return (f"read_slang --no-implicit-memories --top {top}{overrides(params or {})} {sources(root)} {extra}\n"
            f"hierarchy -top {top}\nproc\nflatten\nopt_clean\nrename {top} {name}\ndesign -save {name}_design\n")


EQUIV_PASSES = ("equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_struct -icells -fwonly $mux -fwonly $pmux\n"
                "equiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n")


def both(top, extra, root, params):
    return (read(top, REPO, "gold", extra, params) + "design -reset\n" + read(top, root, "gate", extra, params)
            + "design -reset\n")


def cone_script(top, extra, root, cuts, params):
    """Yosys script that proves the cut registers and the logic in front of them equal in both copies."""
    script = both(top, extra, root, params) + ("design -copy-from gold_design -as gold gold\n"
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


def harness_script(top, extra, root, harness, params, same_start):
    """Yosys script of the harness with the flattened original as gold and the mutant as gate."""
    harness_top, harness_file, shell, cuts = harness
    script = both(top, extra, root, params)
    if cuts:
        # Each register becomes an input port, which the harness's shells declare.
        for name in ("gold", "gate"):
            script += f"design -load {name}_design\n"
            for cut in cuts:
                script += (f"select -assert-count 1 {name}/w:{cut}\nexpose -input {name}/w:{cut}\n"
                           f"cd {name}\nrename {cut} {port_name(cut)}\ncd ..\n")
            script += f"opt_clean\ndesign -save {name}_design\ndesign -reset\n"
    script += (f"read_slang --top {harness_top}{overrides(params)} {sources(REPO)} {REPO / harness_file}\n"
               f"hierarchy -top {harness_top}\nproc\n"
               + "".join(f"setparam -unset {name} t:gold t:gate\n" for name in shell)
               + "design -copy-from gold_design -as gold gold\ndesign -copy-from gate_design -as gate gate\n"
               f"hierarchy -top {harness_top}\nflatten\nopt_clean\n")

    # Map to single-bit cells before merging, because a multi-bit register that feeds itself (a shift
    # register) is never merged whole, and then the solver would see two copies of the datapath.
    script += "techmap\nopt -fast\n"

    # A read past the end of an array stays free in every cycle, and only the registers' start is fixed.
    if same_start:
        script += "setundef -anyseq\nsetundef -zero -init\n"
    return script


def prove_harness(root, top, extra, harness, params, tag, same_start):
    start = time.monotonic()
    cuts = harness[3]
    if cuts:
        script = root / f"cone{tag}.ys"
        script.write_text(cone_script(top, extra, root, cuts, params))
        try:
            result = bounded(["yosys", "-q", "-l", str(root / f"cone{tag}.log"), str(script)], TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return "not proved (time-out in front of the cut)"
        if result.returncode != 0:
            return f"not proved (the cut or the logic in front of it, cone{tag}.log)"
    work = root / f"proof{tag}"
    shutil.rmtree(work, ignore_errors=True)
    config = root / f"proof{tag}.sby"
    config.write_text("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
                      + harness_script(top, extra, root, harness, params, same_start))
    try:
        result = bounded(["sby", "-f", "-d", str(work), str(config)], max(1, TIMEOUT_S - (time.monotonic() - start)))
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    (root / f"proof{tag}.log").write_text(result.stdout + result.stderr)
    return "proved equivalent" if result.returncode == 0 else "not proved"


def prove_merged(root, top, extra, params, tag):
    # Register pairs merge only when their inputs already have, so the proof holds for the original and
    # the mutant started from the same register values, as equiv_induct assumes too.
    netlist = root / f"miter{tag}.json"
    netlist.unlink(missing_ok=True)
    script = root / f"merge{tag}.ys"
    script.write_text(
        read_plain(top, REPO, "gold", extra, params) + "design -reset\n" + read_plain(top, root, "gate", extra, params)
        + "design -load gold_design\ndesign -copy-from gate_design -as gate gate\n"
        "miter -equiv -flatten -make_outputs gold gate miter\nhierarchy -top miter\nopt -fast\nopt_clean -purge\n"
        f"select -assert-none o:trigger %ci1 c:* %i\nwrite_json {netlist}\n")
    try:
        result = bounded(["yosys", "-q", "-l", str(root / f"merge{tag}.log"), str(script)], TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    if result.returncode != 0 or not netlist.exists():
        return "not proved"
    ports = json.loads(netlist.read_text())["modules"]["miter"]["ports"]
    return "proved equivalent" if ports["trigger"]["bits"] == ["0"] else "not proved"


def prove_plain(root, top, extra, params, tag):
    script = root / f"equiv{tag}.ys"
    script.write_text(
        read(top, REPO, "gold", extra, params) + "design -reset\n" + read(top, root, "gate", extra, params)
        + "design -load gold_design\ndesign -copy-from gate_design -as gate gate\n" + EQUIV_PASSES)
    try:
        result = bounded(["yosys", "-q", "-l", str(root / f"equiv{tag}.log"), str(script)], TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    return "proved equivalent" if result.returncode == 0 else "not proved"


def prove(row, sizes=None):
    """Prove the row at every parameter set of its unit, or at the sets given."""
    root = apply(row)
    if root is None:
        return row, "line gone"
    stem = Path(row["file"]).stem
    top, extra = WRAPPERS.get(stem, (stem, ""))
    extra = str(REPO / extra) if extra else ""
    harness = HARNESSES.get(row["id"], HARNESSES.get(stem))
    for params in sizes or SIZES.get(row["id"], SIZES.get(stem, ({},))):
        tag = "".join(f"_{value}" for value in params.values())
        if harness:
            outcome = prove_harness(root, top, extra, harness, params, tag, harness[0] in SAME_START)
        elif stem in MERGED:
            outcome = prove_merged(root, top, extra, params, tag)
        else:
            outcome = prove_plain(root, top, extra, params, tag)
        if outcome != "proved equivalent":
            return row, outcome + (f" at {', '.join(f'{k}={v}' for k, v in params.items())}" if params else "")
    return row, "proved equivalent"


def main():
    args = sys.argv[1:]
    sizes = None
    if "--params" in args:
        index = args.index("--params")
        sizes = (dict(item.split("=", 1) for item in args[index + 1].split(",")),)
        del args[index:index + 2]
    rows = {row["id"]: row for row in load()}
    with ThreadPoolExecutor(max_workers=4) as pool:
        outcomes = list(pool.map(lambda row: prove(row, sizes), [rows[identifier] for identifier in args]))
    for row, outcome in outcomes:
        print(f"mutant {row['id']} {row['file']}:{row['line']}: {outcome}")
    return 0 if all(outcome == "proved equivalent" for _, outcome in outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
