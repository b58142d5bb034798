"""Build and run one cocotb test module under Verilator."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD = REPO / "build" / os.environ.get("GMD_BUILD_TAG", "sim")

# A mutant run points the RTL at a mutated copy of rtl/.
RTL_ROOT = Path(os.environ.get("GMD_RTL_ROOT", REPO))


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
]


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


def run(name, toplevel, sources, test_module, test_dir, parameters=None, seed=1,
        build_args=(), plusargs=(), testcase=None):
    """Build sources, run test_module and fail unless every test ran and passed."""
    build_dir = BUILD / name
    args = list(SIM_ARGS) + list(build_args)
    if os.environ.get("GMD_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
    runner = get_runner("verilator")
    runner.build(
        sources=[resolve(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=args,
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=test_dir,
        build_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs)
        + ([f"+verilator+coverage+file+{build_dir / 'coverage.dat'}"]
           if os.environ.get("GMD_COVERAGE") else []),
        testcase=testcase,
        results_xml=str(build_dir / "results.xml"),
        # The test's own folder comes first, because dv/model holds test modules of the same names.
        extra_env={"PYTHONPATH": os.pathsep.join([str(test_dir), str(REPO / "dv"),
                                                  str(REPO / "dv" / "model")])},
    )
    total, failed = get_results(results)
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} cocotb tests failed"
