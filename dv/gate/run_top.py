import sys
import time
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
sys.path[:0] = [str(DV), str(DV / "model")]

from common.runner import REPO, run_model  # noqa: E402
from top.packets import SMALL  # noqa: E402

# MMSE, DRSD and pair-mode DRSD tests of dv/top, each checking every record bit for bit against the
# model. The three IDD tests run a first pass and a pass with priors in each mode, and the pair-mode
# test sends first passes and repasses with priors of 2 to 4 streams.
TESTS = [
    ("test_top", "streams_and_constellations"),
    ("top.test_drsd", "drsd_streams_and_constellations"),
    ("top.test_idd", "idd_mmse"),
    ("top.test_idd", "idd_drsd"),
    ("top.test_pair", "pair_bit_exact"),
    ("top.test_idd", "idd_pair"),
]


def main():
    build_dir = Path(sys.argv[1]).resolve()
    parameters = {"NUM_RX": SMALL.num_rx, "NUM_STREAMS": SMALL.num_streams,
                  "MAX_SUBCARRIERS": SMALL.max_sc}
    plusargs = [f"+{name}={value}" for name, value in parameters.items()] + ["+GMD_LONG=0"]
    failed = []
    for module, testcase in TESTS:
        start = time.monotonic()
        try:
            run_model(f"gate {testcase}", build_dir, "gmd_top", module, REPO / "dv" / "top",
                      plusargs=plusargs, testcase=testcase)
            outcome = "passed"
        except Exception as error:
            outcome = f"FAILED ({error})"
            failed.append(testcase)
        print(f"gate-level {testcase}: {outcome}, {time.monotonic() - start:.0f} s", flush=True)
    print(f"gate-level top-level tests: {len(TESTS) - len(failed)} of {len(TESTS)} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
