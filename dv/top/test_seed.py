from pathlib import Path

import pytest

from common.runner import run
from top.packets import LARGE, SMALL
from top.test_top import top_model

# Seeds 2, 5 and 10 made the bound checkers judge the random start values at the first clock edge
# until they were armed by reset, and 2 and 10 still did with an arming on any low sample of rst_n.
OTHER_SEEDS = (2, 5, 10)
TESTCASE = "reset_when_idle"


def run_other_seed(build, name, seed):
    model_name, sources, parameters = top_model(build, name)
    plusargs = [f"+{key}={value}" for key, value in parameters.items()] + ["+GMD_LONG=0"]
    run(model_name, "gmd_top", sources, "test_top", Path(__file__).parent, parameters=parameters,
        seed=seed, plusargs=plusargs, testcase=TESTCASE)


@pytest.mark.parametrize("seed", OTHER_SEEDS)
def test_other_seed_large(seed):
    run_other_seed(LARGE, "large", seed)


@pytest.mark.parametrize("seed", OTHER_SEEDS)
def test_other_seed_small(seed):
    run_other_seed(SMALL, "small", seed)
