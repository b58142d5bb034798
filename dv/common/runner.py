"""Build a Verilator model once per configuration and run cocotb tests against it."""

import ast
import fcntl
import hashlib
import os
import re
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
COVERAGE = os.environ.get("GMD_COVERAGE", "0") not in ("", "0")
BUILD = REPO / "build" / os.environ.get("GMD_BUILD_TAG", "cov" if COVERAGE else "sim")

# A mutant run points the RTL at a mutated copy of rtl/.
RTL_ROOT = Path(os.environ.get("GMD_RTL_ROOT", REPO))

# The C++ compile of one model runs on this many jobs, so parallel pytest workers stay within the
# cores they are given.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("GMD_BUILD_JOBS", "2"))

# Seed of the random flop start values and of cocotb
SEED = int(os.environ.get("GMD_SEED", "1"))


def resolve(source):
    """Repository-relative source path, with rtl/ taken from RTL_ROOT."""
    path = Path(source)
    if path.is_absolute():
        return path
    if path.parts[0] == "rtl":
        return RTL_ROOT / path
    return REPO / path

# Simulation builds check assertions and start every flop from a random value.
SIM_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-UNOPTFLAT",
    "--timescale", "1ns/1ps",
    # The compiler takes many minutes on one long function of the large coverage build, so long
    # functions are split.
    "--output-split-cfuncs", "2000",
]

COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def rtl_files(list_file="rtl/gmd.f"):
    """Source files of a .f list, relative paths resolved against the repository."""
    files = []
    for line in resolve(list_file).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("-") or line.startswith("+"):
            continue
        files.append(resolve(line))
    return files


def lib_files():
    """RAM wrappers, their macro tiling and the macro models, in file-list order."""
    return [path for path in rtl_files() if "/rtl/lib/" in path.as_posix()]


def checker_files():
    """Every bound checker module; the top-level simulation binds all of them."""
    return sorted((REPO / "dv" / "checkers").glob("*.sv"))


def cocotb_tests(module_file):
    """Names of the cocotb tests of a module file, in file order."""
    tree = ast.parse(Path(module_file).read_text())
    names = []
    for node in tree.body:
        if isinstance(node, ast.AsyncFunctionDef) and any(
                ast.unparse(decorator).startswith("cocotb.test") for decorator in node.decorator_list):
            names.append(node.name)
    return names


def build(name, toplevel, sources, parameters=None, build_args=()):
    """Build a model unless the same sources, options and parameters are built already.

    Parallel pytest workers share a build under a file lock, and the stamp holds a digest of
    everything that goes into the model.
    """
    build_dir = BUILD / name
    paths = [resolve(s) for s in sources]
    args = list(SIM_ARGS) + list(build_args) + (COVERAGE_ARGS if COVERAGE else [])
    parameters = parameters or {}

    digest = hashlib.sha256()
    for part in [toplevel, *args, *(f"{key}={value}" for key, value in sorted(parameters.items()))]:
        digest.update(part.encode() + b"\0")
    for path in paths:
        digest.update(str(path).encode() + b"\0")
        digest.update(path.read_bytes())
    key = digest.hexdigest()

    build_dir.mkdir(parents=True, exist_ok=True)
    stamp = build_dir / "build.stamp"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key and (build_dir / toplevel).exists():
            return build_dir
        stamp.unlink(missing_ok=True)
        get_runner("verilator").build(
            sources=paths,
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=args,
            build_dir=build_dir,
            always=True,
        )
        stamp.write_text(key)
    return build_dir


def run(name, toplevel, sources, test_module, test_dir, parameters=None, seed=SEED,
        build_args=(), plusargs=(), testcase=None):
    """Run test_module, or only its test named testcase, and fail unless every test ran and passed.

    The model is built on first use and reused by every later run with the same name and inputs.
    """
    build_dir = build(name, toplevel, sources, parameters, build_args)
    run_model(name, build_dir, toplevel, test_module, test_dir, seed, plusargs, testcase)


def run_model(name, build_dir, toplevel, test_module, test_dir, seed=1, plusargs=(),
              testcase=None):
    """Run test_module on a model already built in build_dir, and fail unless every test ran
    and passed."""
    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    # The seed is part of the label, so the same test at two seeds keeps two coverage files.
    label = f"{test_module.rsplit('.', 1)[-1]}.{'+'.join(cases) or 'all'}.seed{seed}"
    coverage_file = build_dir / f"coverage.{label}.dat"
    results_file = build_dir / f"results.{label}.xml"
    if COVERAGE:
        coverage_file.unlink(missing_ok=True)

    results = get_runner("verilator").test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_dir=test_dir,
        build_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs)
        + ([f"+verilator+coverage+file+{coverage_file}"] if COVERAGE else []),
        test_filter=rf"(^|\.)({'|'.join(map(re.escape, cases))})$" if cases else None,
        results_xml=str(results_file),
        # The test's own folder comes first, because dv/model holds test modules of the same names.
        extra_env={"PYTHONPATH": os.pathsep.join([str(test_dir), str(REPO / "dv"),
                                                  str(REPO / "dv" / "model")])},
    )
    total, failed = get_results(results)
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} cocotb tests failed"
    if COVERAGE:
        assert coverage_file.exists(), f"{name}: the simulation wrote no coverage file"
