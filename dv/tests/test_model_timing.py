# Reference model: cycle costs, planning and release

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.timing import (ADMIT_LEAD, DISPATCH_LEAD, REJECT_LATENCY, RESULT_LATENCY,  # noqa: E402
                            SET_GEN, SET_LOAD, TRIGGER_CHECK, Plan, attempt_count, cached_commit,
                            earliest_decision, expansion_cycles, lead_cycle, op_cycles,
                            release_cycles, rrec_cycles, settle, trigger_check)


def test_costs():
    assert rrec_cycles(1, 128) == 7 + 8 + 4
    assert rrec_cycles(16, 512) == 112 + 32 + 4
    assert (SET_LOAD, SET_GEN) == (64, 256)
    assert [op_cycles("F", s, 8) for s in range(1, 10)] == [1] * 6 + [2, 4, 8]
    assert [op_cycles("G", s, 1) for s in range(1, 10)] == [1] * 6 + [2, 4, 8]
    assert op_cycles("COMBINE", 8, 8) == op_cycles("LEAF_FROZEN", 0, 8) == 1
    assert op_cycles("LEAF_INFO", 0, 1) == op_cycles("LEAF_INFO", 0, 8, crc=True) == 4
    assert [op_cycles("RATE0", s, 8) for s in range(1, 9)] == [2] * 5 + [3, 5, 9]
    assert {op_cycles("REP", s, L, crc) for s in range(1, 6) for L in (1, 2, 4, 8)
            for crc in (False, True)} == {5}
    assert [op_cycles("RATE1", 3, L) for L in (1, 2, 4, 8)] == [3, 7, 15, 31]
    assert [op_cycles("RATE1", 1, L) for L in (1, 2, 4, 8)] == [3, 7, 11, 11]
    assert {op_cycles("RATE1", s, L, crc=True) for s in range(1, 6) for L in (1, 8)} == {3}
    assert [op_cycles("SPC", 2, L) for L in (1, 2, 4, 8)] == [7, 11, 19, 19]
    assert [op_cycles("SPC", 5, L) for L in (1, 2, 4, 8)] == [7, 11, 19, 35]


def test_list_size_only_lengthens_fast_nodes():
    code = construct(164, 864)
    lengths = [code.cycles(list_log) for list_log in range(4)]
    assert lengths == sorted(lengths) and code.predicted == lengths[3]
    steps = sum(1 for o in code.ops() if o.op in ("RATE1", "SPC"))
    assert steps and lengths[0] < lengths[3]
    plain = construct(164, 864).ops(fast=False)
    assert all(o.op in ("F", "G", "COMBINE", "LEAF_FROZEN", "LEAF_INFO") for o in plain)


def test_two_attempts_share_the_cores():
    plan = Plan()
    now, deadline = 1000, 20000
    result = plan.admit(now, deadline, [(837, 8, 512, False), (837, 8, 512, True)], 2)
    assert result.admitted and result.window == (deadline, deadline + 10)
    first, second = result.attempts
    assert first.core == 0 and second.core == 1
    assert first.rrec_end == now + 92 and first.set_end == now + 320
    assert first.start == now + 320 and first.end == now + 320 + 837
    assert second.rrec_end == now + 92 + 92
    assert second.set_end == now + 320 + 64
    assert second.start == now + 384 and second.end == now + 384 + 837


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
    assert plan.admit(0, 5000, [(837, 8, 512, False)], 1).admitted
    saved = (list(plan.core_free), plan.rrec_free, plan.set_free, list(plan.windows))
    late = plan.admit(10, 1100, [(837, 8, 512, False)], 1)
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
    assert result.attempts[0].end == (now + 64 + 600) & 0xFFFFFFFF
    later = plan.admit(4000, 20000, [(600, 1, 128, True)], 1)
    assert later.attempts[0].core == 1 or later.attempts[0].start == 4000 + 64


def test_reject_window_gap():
    plan = Plan()
    plan.windows = [(100, 110), (112, 130)]
    assert plan.reject_window(40, 95) == (130, 135)
    assert plan.reject_window(0, 200) == (200, 205)
    assert plan.reject_window(300) == (364, 369)


def test_reject_window_from_the_decision():
    # D until the decision is REJECT_LATENCY before it, then the decision plus the latency
    deadline = 5000
    for decided, start in ((deadline - 145, deadline), (deadline - 64, deadline),
                           (deadline - 63, deadline + 1), (deadline - 1, deadline + 63),
                           (deadline, deadline + 64), (deadline + 1, deadline + 65)):
        assert Plan().reject_window(decided, deadline) == (start, start + 5), decided
    assert Plan().reject_window((1 << 32) - 10, 3) == (54, 59)


def test_attempt_count():
    assert attempt_count(0, [(1, 0b1111)] * 12) == 48
    assert attempt_count(0, [(1, 0b1111)] * 13) == 52
    assert attempt_count(0, [(1, 0b0000), (0, 0b1111), (1, 0b0101)]) == 2
    assert attempt_count(3, [(1, 0b0011)]) == 2
    assert attempt_count(0, []) == 0
    for mode in (1, 2):
        assert attempt_count(mode, [(1, 0b1100), (1, 0b1111)]) == 1
        assert attempt_count(mode, [(1, 0b0000), (1, 0b1111)]) == 0
        assert attempt_count(mode, [(0, 0b0001), (1, 0b1111)]) == 0


def test_trigger_check_order():
    deadline = 10000
    lead = deadline - ADMIT_LEAD
    assert lead_cycle(deadline) == lead and lead_cycle(100) == (100 - 144) & 0xFFFFFFFF
    assert trigger_check(lead - 1, deadline, True, False, 5) is None
    assert trigger_check(lead - 1, deadline, True, False, 0) == "EMPTY"
    assert trigger_check(lead - 1, deadline, True, False, 49) == "TOO_MANY"
    assert trigger_check(lead - 1, deadline, True, False, 48) is None
    for check in (lead, deadline - 1, deadline, deadline + 1, deadline + 100000):
        assert trigger_check(check, deadline, True, False, 49) == "LATE_TRIGGER"
        assert trigger_check(check, deadline, True, False, 0) == "LATE_TRIGGER"
    assert trigger_check(deadline + 1, deadline, True, True, 5) == "IN_FLIGHT"
    assert trigger_check(deadline + 1, deadline, False, True, 5) == "NO_SLOT"


def test_lead_settles_undecided_lists():
    deadline = 10000
    lead = deadline - ADMIT_LEAD
    assert settle(deadline, lead - 1, "DEADLINE") == ("DEADLINE", lead - 1)
    assert settle(deadline, lead, "admitted") == ("admitted", lead)
    assert settle(deadline, lead, "WINDOW") == ("WINDOW", lead)
    assert settle(deadline, lead + 1, "admitted") == ("UNDECIDED", lead)
    assert settle(deadline, None, "admitted") == ("UNDECIDED", lead)
    assert TRIGGER_CHECK == 8 and REJECT_LATENCY <= ADMIT_LEAD

    # A one-attempt list checked one cycle before the lead cannot be decided by it
    assert settle(deadline, earliest_decision(lead - 1, [(2, 1)]), "DEADLINE")[0] == "UNDECIDED"

    # Behind a blind list of 48 attempts, a blind list of one attempt is decided no earlier
    # than 196 cycles after the first check
    start = 1000
    assert earliest_decision(start, [(0, 48), (0, 1)]) == start + 145 + 51
    held = start + 19 + 175 + ADMIT_LEAD
    assert settle(held, earliest_decision(start, [(0, 48), (0, 1)]), "admitted")[0] == "UNDECIDED"


def test_cached_commit():
    # Twelve cycles, the walk, two cycles per attempt and the plan's four per valid attempt
    assert expansion_cycles(0, 4) == 56 and expansion_cycles(2, 1) == 3
    assert cached_commit(100, 0, 4, 4) == 100 + 12 + 48 + 8 + 16
    assert cached_commit(100, 1, 1, 0) == 100 + 12 + 1 + 2
    assert cached_commit(100, 2, 1, 1) == 119
    assert cached_commit((1 << 32) - 5, 2, 1, 1) == 14


def test_shortest_list_at_the_lead():
    # Broadcast, A = 84, AL 1, L = 1: the shortest decode, cached set, idle cores
    code = construct(84 + 24, 108, bcast=True)
    cycles = code.cycles(0)
    assert code.N == 128 and cycles == 60
    deadline = 20000
    commit = deadline - ADMIT_LEAD
    assert cached_commit(commit - 19, 2, 1, 1) == commit
    result = Plan().admit(commit + DISPATCH_LEAD, deadline, [(cycles, 1, 128, True)], 1)
    assert result.admitted and result.last_end == deadline - RESULT_LATENCY
    late = Plan().admit(commit + 1 + DISPATCH_LEAD, deadline, [(cycles, 1, 128, True)], 1)
    assert not late.admitted and late.reason == "DEADLINE"


def test_allocation_order():
    # Commit first, then rejections by carrier, each seeing the windows before it
    plan = Plan()
    deadline = 1000
    decided = deadline - ADMIT_LEAD
    assert plan.admit(decided + DISPATCH_LEAD, deadline, [], 2).admitted
    windows = plan.allocate([(3, decided, deadline), (0, decided, deadline + 3),
                             (2, decided, deadline), (1, decided, deadline + 30)])
    assert windows == {0: (1010, 1015), 1: (1030, 1035), 2: (1015, 1020), 3: (1020, 1025)}
    assert plan.windows == [(1000, 1010), (1010, 1015), (1030, 1035), (1015, 1020),
                            (1020, 1025)]


def test_release_cycles():
    assert release_cycles(1000, 3) == [1000, 1005, 1010]


def test_fill_waits_for_the_start_of_an_earlier_list():
    # The channel buffer a new attempt fills is free only once the core's last attempt started
    plan = Plan()
    first = plan.admit(0, 100000, [(837, 16, 512, False), (837, 16, 512, False)], 2).attempts
    second = plan.admit(10, 200000, [(837, 1, 128, True)], 1).attempts[0]
    assert second.core == first[0].core
    assert second.rrec_end == first[0].start + rrec_cycles(1, 128)
    assert second.set_end == max(first[1].set_end, first[0].start) + SET_LOAD
    assert second.start == first[0].end + 4
