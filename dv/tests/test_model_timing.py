# Reference model: cycle costs, planning and release

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.timing import (ADMIT_LEAD, DISPATCH_LEAD, REJECT_LATENCY, RESULT_LATENCY,  # noqa: E402
                            SET_GEN, SET_LOAD, TRIGGER_CHECK, Plan, Release, attempt_count,
                            cached_commit, earliest_decision, earliest_release, expansion_cycles,
                            first_free, lead_cycle, op_cycles, release_cycles, rrec_cycles, settle,
                            trigger_check)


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


def test_deadline_rejection_keeps_state():
    plan = Plan()
    assert plan.admit(0, 5000, [(837, 8, 512, False)], 1).admitted
    saved = (list(plan.core_free), plan.rrec_free, plan.set_free)
    late = plan.admit(10, 1100, [(837, 8, 512, False)], 1)
    assert not late.admitted and late.reason == "DEADLINE"
    assert saved == (list(plan.core_free), plan.rrec_free, plan.set_free)

    # The plan takes no window, so lists with the same window are both admitted
    assert plan.admit(10, 5003, [(100, 1, 128, True)], 1).admitted
    result = plan.admit(10, 9000, [], 2)
    assert result.admitted and result.window == (9000, 9010)
    assert plan.admit(10, 9000, [], 2).admitted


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


def test_first_free_gap():
    windows = [(100, 110), (112, 130)]
    assert first_free(windows, 104) == 130
    assert first_free(windows, 200) == 200
    assert first_free(windows, 107) == 130
    assert first_free(windows, 95) == 95
    assert first_free([((1 << 32) - 3, 4)], (1 << 32) - 6) == 4


def test_earliest_release():
    # D until the check is REJECT_LATENCY before it, then the check plus the latency
    deadline = 5000
    for check, start in ((deadline - 145, deadline), (deadline - 64, deadline),
                         (deadline - 63, deadline + 1), (deadline - 1, deadline + 63),
                         (deadline, deadline + 64), (deadline + 1, deadline + 65)):
        assert earliest_release(check, deadline) == start, check
    assert earliest_release(300) == 364
    assert earliest_release((1 << 32) - 10, 3) == 54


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
    assert trigger_check(lead - 1, deadline, True, False, 5, True) == "WINDOW"
    assert trigger_check(lead - 1, deadline, True, False, 49, True) == "TOO_MANY"
    assert trigger_check(lead, deadline, True, False, 5, True) == "LATE_TRIGGER"


def test_lead_settles_undecided_lists():
    deadline = 10000
    lead = deadline - ADMIT_LEAD
    assert settle(deadline, lead - 1, "DEADLINE") == ("DEADLINE", lead - 1)
    assert settle(deadline, lead, "admitted") == ("admitted", lead)
    assert settle(deadline, lead, "DEADLINE") == ("DEADLINE", lead)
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


def test_checks_at_the_lead():
    deadline = 10000
    release = Release()
    assert release.check(0, deadline - 145, deadline, 2) is None
    assert release.windows == [(deadline, deadline + 10)]
    assert release.check(1, deadline - 144, deadline, 2) == "LATE_TRIGGER"
    assert release.check(2, deadline - 1, deadline, 2) == "LATE_TRIGGER"
    assert release.windows == [(deadline, deadline + 10)]

    # Carrier 1 waits behind the admitted window, carrier 2 for its latency
    made = release.advance(deadline + 100)
    assert [(h.carrier, h.cycle, h.release) for h in made] == [
        (1, deadline + 2, deadline + 10), (2, deadline + 55, deadline + 63)]
    assert [h.entry.reason for h in made] == ["LATE_TRIGGER"] * 2


def test_consecutive_checks():
    release = Release()
    assert release.check(0, 1000, 5000, 4) is None
    assert release.check(1, 1001, 5015, 1) == "WINDOW"
    assert release.check(2, 1002, 5020, 1) is None
    assert release.check(3, 1003, 4995, 1) is None
    assert release.check(3, 1004, 6000, 1) == "IN_FLIGHT"
    assert sorted(release.windows) == [(4995, 5000), (5000, 5020), (5020, 5025)]

    # The WINDOW record goes after both lists, the IN_FLIGHT record at its own D
    made = release.advance(7000)
    assert [(h.carrier, h.cycle, h.release) for h in made] == [(1, 5017, 5025),
                                                               (3, 5992, 6000)]


def test_shrink_and_reuse():
    release = Release()
    deadline = 5000
    assert release.check(0, 1000, deadline, 4) is None
    lead = deadline - ADMIT_LEAD
    assert release.reject_after_check(0, lead) == deadline
    assert release.check(0, lead, 6000, 1) == "IN_FLIGHT"
    assert release.check(1, lead, deadline + 5, 1) == "WINDOW"

    # The rest is free from the next cycle, the kept record's window is not
    assert release.check(2, lead + 1, deadline + 5, 3) is None
    assert release.check(3, lead + 2, deadline + 3, 1) == "WINDOW"
    assert sorted(release.windows) == [(deadline, deadline + 5), (deadline + 5, deadline + 20)]
    assert release.entries[0].count == 0 and release.entries[0].reason == "IN_FLIGHT"

    # The list's own record is not an entry and takes nothing more
    made = release.advance(7000)
    assert [(h.carrier, h.cycle, h.release, h.entry.count) for h in made] == [
        (1, deadline + 12, deadline + 20, 0), (3, deadline + 17, deadline + 25, 0),
        (0, 5992, 6000, 0)]


def test_deadline_gives_back_at_its_plan():
    # A blind list of four attempts, one valid, rejected by its plan in its commit cycle
    check, deadline = 1000, 1000 + 72 + ADMIT_LEAD + 2
    commit = cached_commit(check, 0, 4, 1)
    assert commit == check + 72
    plan = Plan().admit(commit + DISPATCH_LEAD, deadline, [(300, 8, 512, True)], 4)
    assert settle(deadline, commit, plan.reason or "admitted") == ("DEADLINE", commit)

    release = Release()
    assert release.check(0, check, deadline, 4) is None
    assert release.reject_after_check(0, commit) == deadline
    assert release.check(1, commit, deadline + 5, 1) == "WINDOW"
    assert release.check(2, commit + 1, deadline + 5, 1) is None
    assert release.check(3, commit + 2, deadline + 2, 1) == "WINDOW"


def test_list_and_check_rejection_before_a_handover():
    release = Release()
    assert release.check(2, 1000, 3000, 3) is None
    assert release.check(2, 1100, 1200, 1) == "IN_FLIGHT"
    assert release.advance(1190) == []
    assert release.reject_after_check(2, 1191) == 3000
    assert release.check(2, 1191, 1300, 2) == "IN_FLIGHT"
    made = release.advance(1192)
    assert [(h.carrier, h.cycle, h.release, h.entry.count) for h in made] == [(2, 1192, 1200, 1)]
    assert sorted(release.windows) == [(1200, 1205), (3000, 3005)]
    assert release.check(0, 1193, 3005, 2) is None


def test_handover_order():
    release = Release()
    assert release.check(0, 990, 5012, 1) is None
    for carrier, check in ((3, 1000), (0, 1001), (2, 1002), (1, 1003)):
        assert release.check(carrier, check, 5000, 0) in ("EMPTY", "IN_FLIGHT")

    # One a cycle, lowest carrier first, each around the windows taken before it
    made = release.advance(6000)
    assert [(h.carrier, h.cycle, h.release) for h in made] == [
        (0, 4992, 5000), (1, 4997, 5005), (2, 5009, 5017), (3, 5014, 5022)]
    assert release.entries == [None] * 4


def test_counting_into_a_waiting_entry():
    release = Release()
    deadline = 2000
    release.check(1, 1000, deadline, 0)
    release.check(1, 1500, deadline, 60)
    release.check(1, 1991, deadline, 0)
    assert release.entries[1].count == 2 and release.entries[1].reason == "EMPTY"
    made = release.advance(1992)
    assert [(h.cycle, h.release, h.entry.count) for h in made] == [(1992, 2000, 2)]

    # A rejection after the hand-over opens a new entry
    assert release.check(1, 1993, deadline, 1) == "LATE_TRIGGER"
    assert release.entries[1].count == 0 and release.entries[1].earliest == 1993 + 64
    made = release.advance(2400)
    assert [(h.cycle, h.release, h.entry.reason) for h in made] == [(2049, 2057, "LATE_TRIGGER")]

    # The count saturates
    for check in range(2500, 2800):
        release.check(2, check, 10000, 0)
    assert release.entries[2].count == 255 and release.entries[2].check == 2500

    # So does a rejection in the cycle of the hand-over
    release.check(3, 3000, 4000, 0)
    assert release.check(3, 3992, 4000, 0) == "LATE_TRIGGER"
    assert release.entries[3].check == 3992 and release.entries[3].count == 0
    last = release.handovers[-1]
    assert (last.carrier, last.cycle, last.release, last.entry.count) == (3, 3992, 4000, 0)
