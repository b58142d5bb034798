from pathlib import Path

import pytest

from common.runner import run
from top.packets import LARGE, SMALL
from top.test_top import top_model

# Seed 5 made the bound checkers judge the random start values at the first clock edge until they
# were armed by reset, so it stays as the second seed.
SECOND_SEED = 5
TESTCASE = "reset_when_idle"


def run_second_seed(build, name):
    model_name, sources, parameters = top_model(build, name)
    plusargs = [f"+{key}={value}" for key, value in parameters.items()] + ["+GMD_LONG=0"]
    run(model_name, "gmd_top", sources, "test_top", Path(__file__).parent, parameters=parameters,
        seed=SECOND_SEED, plusargs=plusargs, testcase=TESTCASE)


def test_second_seed_large():
    run_second_seed(LARGE, "large")


def test_second_seed_small():
    run_second_seed(SMALL, "small")
