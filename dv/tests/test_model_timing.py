# Reference model: cycle costs, planning and release

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.timing import (Plan, decode_cycles, fast_walk_cycles, release_cycles,  # noqa: E402
                            rrec_cycles, walk_cycles)


def test_costs():
    assert rrec_cycles(1, 128) == 7 + 8 + 4
    assert rrec_cycles(16, 512) == 112 + 32 + 4
    assert decode_cycles(9, 164) == 2410
    assert decode_cycles(5, 25) == 4 + 2 * 31 + 30 + 7 + 75
    code = construct(164, 864)
    assert walk_cycles(code.frozen) == 2410
    assert fast_walk_cycles(code.frozen, 8) < 2410


def test_two_attempts_share_the_cores():
    plan = Plan()
    now, deadline = 1000, 20000
    result = plan.admit(now, deadline, [(2410, 8, 512, False), (2410, 8, 512, True)], 2)
    assert result.admitted and result.window == (deadline, deadline + 10)
    first, second = result.attempts
    assert first.core == 0 and second.core == 1
    assert first.rrec_end == now + 92 and first.set_end == now + 288
    assert first.start == now + 288 and first.end == now + 288 + 2410
    assert second.rrec_end == now + 92 + 92
    assert second.set_end == now + 288 + 32
    assert second.start == now + 320 and second.end == now + 320 + 2410


def test_third_attempt_waits_for_a_core():
    plan = Plan()
    now = 0
    attempts = [(1000, 1, 128, True)] * 3
    result = plan.admit(now, 100000, attempts, 3)
    third = result.attempts[2]
    assert third.core == 0
    first = result.attempts[0]
    assert third.start == first.end + 4
    assert third.rrec_end == max(result.attempts[1].rrec_end, first.start) + 19


def test_deadline_and_window_rejections_keep_state():
    plan = Plan()
    assert plan.admit(0, 5000, [(2410, 8, 512, False)], 1).admitted
    saved = (list(plan.core_free), plan.rrec_free, plan.set_free, list(plan.windows))
    late = plan.admit(10, 2000, [(2410, 8, 512, False)], 1)
    assert not late.admitted and late.reason == "DEADLINE"
    clash = plan.admit(10, 5003, [(100, 1, 128, True)], 1)
    assert not clash.admitted and clash.reason == "WINDOW"
    assert saved == (list(plan.core_free), plan.rrec_free, plan.set_free, list(plan.windows))
    touching = plan.admit(10, 9000, [], 2)
    assert touching.admitted and touching.window == (9000, 9010)
    assert plan.admit(10, 5005, [], 1).admitted


def test_deadline_edge():
    plan = Plan()
    result = plan.admit(0, 10 ** 6, [(600, 1, 128, True)], 1)
    end = result.attempts[0].end
    assert Plan().admit(0, end + 16, [(600, 1, 128, True)], 1).admitted
    assert not Plan().admit(0, end + 15, [(600, 1, 128, True)], 1).admitted


def test_busy_flags_and_wrap():
    plan = Plan()
    now = (1 << 32) - 100
    result = plan.admit(now, 5000, [(600, 1, 128, True)], 1)
    assert result.admitted
    assert result.attempts[0].end == (now + 32 + 600) & 0xFFFFFFFF
    later = plan.admit(4000, 20000, [(600, 1, 128, True)], 1)
    assert later.attempts[0].core == 1 or later.attempts[0].start == 4000 + 32


def test_reject_window_gap():
    plan = Plan()
    plan.windows = [(100, 110), (112, 130)]
    assert plan.reject_window(90, 95) == (130, 135)
    assert plan.reject_window(0, 200) == (200, 205)
    assert plan.reject_window(300) == (316, 321)


def test_release_cycles():
    assert release_cycles(1000, 3) == [1000, 1005, 1010]
