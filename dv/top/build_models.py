"""Build the large and small top-level models side by side, before the tests that share them."""

import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parents[1]), str(Path(__file__).resolve().parents[1] / "model")]

from common.runner import build  # noqa: E402
from top.packets import LARGE, SMALL  # noqa: E402
from top.test_top import top_model  # noqa: E402


def build_one(choice):
    name, sources, parameters = top_model(*choice)
    build(name, "gmd_top", sources, parameters)
    return name


if __name__ == "__main__":
    with ProcessPoolExecutor(max_workers=2) as pool:
        for name in pool.map(build_one, [(LARGE, "large"), (SMALL, "small")]):
            print(f"built {name}")
