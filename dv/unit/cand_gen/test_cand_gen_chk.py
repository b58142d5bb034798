import fcntl
import subprocess

import pytest

from common.runner import BUILD, REPO, resolve

SOURCES = [
    "rtl/gmd_pkg.sv",
    "rtl/units/drsd/gmd_drsd_pkg.sv",
    "dv/checkers/gmd_cand_gen_chk.sv",
    "dv/unit/cand_gen/gmd_cand_gen_chk_tb.sv",
]

# (case number of the harness, assertion that must fire or None)
CASES = {
    "right_edge": (0, None),
    "staircase": (1, None),
    "qpsk": (2, None),
    "16qam": (3, None),
    "repeated_counter_hyp": (4, "out_counter_hyp_new"),
    "member_as_counter_hyp": (5, "out_counter_hyp_new"),
    "shared_bit_unopposed": (6, "out_counter_hyp_covers"),
    "repeated_member": (7, "out_nearest_distinct"),
    "counter_hyp_shares_the_bit": (8, "out_counter_hyp_opposes"),
    "qpsk_out_of_order": (9, "out_full_set_in_index_order"),
    "level_outside_16qam": (10, "out_levels_legal"),
    "pair_qpsk": (11, None),
    "pair_counter_hyp_of_b": (12, None),
    "pair_repeated": (13, "out_pair_distinct"),
    "pair_level_outside_qpsk": (14, "out_pair_levels_legal"),
    "pair_slot_unopposed": (15, "out_pair_counter_hyp_covers"),
    "pair_extra_without_counter_hyp": (16, "out_pair_count"),
    "pair_slice_early": (17, "out_pair_timing"),
}


@pytest.fixture(scope="module")
def harness():
    build_dir = BUILD / "cand_gen_chk"
    build_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--top-module", "gmd_cand_gen_chk_tb", "--Mdir", str(build_dir),
               "-o", "harness"] + [str(resolve(source)) for source in SOURCES]
    # Parallel workers share one build, so the first one builds it under the lock.
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        harness = build_dir / "harness"
        stale = not harness.exists() or any(resolve(source).stat().st_mtime > harness.stat().st_mtime
                                            for source in SOURCES)
        if stale:
            subprocess.run(command, cwd=REPO, check=True, capture_output=True, text=True)
    return harness


@pytest.mark.parametrize("name", list(CASES))
def test_checker_on_candidate_list(harness, name):
    case_id, assertion = CASES[name]
    result = subprocess.run([str(harness), f"+CASE={case_id}"], capture_output=True, text=True,
                            timeout=60)
    output = result.stdout + result.stderr
    fired = [line for line in output.splitlines() if "Assertion failed" in line]
    if assertion is None:
        assert result.returncode == 0 and not fired and f"case {case_id} done" in output, output
    else:
        assert fired and f"u_chk.{assertion}" in fired[0], output
