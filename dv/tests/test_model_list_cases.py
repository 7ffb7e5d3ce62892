# Reference model: saturated ties and several survivors

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from list_cases import RNTIS, SATURATED_CASES, WINNER_CASES  # noqa: E402
from scl_probe import probe_decode  # noqa: E402
from tkmodel.scl import MODE_BLIND, scl_decode  # noqa: E402


@pytest.mark.parametrize("case", SATURATED_CASES, ids=lambda c: c.label)
def test_saturated_tie_reached(case):
    print(case.check())


@pytest.mark.parametrize("case", WINNER_CASES, ids=lambda c: c.label)
def test_two_survivors_reached(case):
    print(case.check())


@pytest.mark.parametrize("case", SATURATED_CASES, ids=lambda c: c.label)
def test_probe_follows_model(case):
    code, _, channel = case.channel()
    result = scl_decode(channel, code, case.list_log, MODE_BLIND, 0xFF, RNTIS)
    outcome, _ = probe_decode(channel, code, case.list_log, MODE_BLIND, 0xFF, RNTIS)
    assert outcome["found"] == result.found and outcome["bits"] == result.bits
    assert outcome["metric"] == result.metric and outcome["slot"] == result.slot
