import importlib.util
import os

import numpy as np
import pytest

import cm_layout as lay
import gen_case

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")


def coverage_cases():
    spec = importlib.util.spec_from_file_location("make_cases", os.path.join(ROOT, "cov", "make_cases.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


MAKE_CASES = coverage_cases()


@pytest.mark.parametrize("name", sorted(MAKE_CASES.CASES))
def test_coverage_case_matches_its_generator(name):
    # the committed case must be what the generator writes from the current models
    case = gen_case.Case(MAKE_CASES.SIZES.get(name, lay.SMALL), 1)
    MAKE_CASES.CASES[name](case, np.random.default_rng(1))
    with open(os.path.join(CASE_DIR, f"cov_{name}.txt")) as handle:
        assert handle.read() == MAKE_CASES.generated_header(name) + case.text(), \
            f"cov_{name}.txt is stale; run cov/make_cases.py {name}"
