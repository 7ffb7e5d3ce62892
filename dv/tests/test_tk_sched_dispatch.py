"""Scheduler dispatch against the planning model"""

import cocotb

from test_tk_sched import cand, slot, start
from tkmodel.timing import MASK32, RECORD_BEATS, before

# Eight attempts of two sets, whose last fetch waits for staging room behind the core starts
LONG = [cand(first_cce=4 * i, al_code=2, size_mask=0b0011) for i in range(4)]

# Three attempts, one of them invalid (AL code 5)
GAP_VALID = [cand(first_cce=0, al_code=2, size_mask=0b0001),
             cand(first_cce=8, al_code=1, size_mask=0b0001)]
GAP_INVALID = cand(first_cce=4, al_code=5, size_mask=0b0001)

# Rounds allowed for the second admission to meet the last fetch
ROUNDS = 6


def gapped(position):
    table = list(GAP_VALID)
    table.insert(position, GAP_INVALID)
    return table


def probe_dispatch(bench):
    """Note, each cycle, the last fetches of a head list and the admissions into dispatch.

    The probe only aims the stimulus. Every expected value comes from the bench's model.
    """
    unit = bench.dut.dut.u_dispatch
    seen = dict(last=[], admit=[], met=[])
    monitor = bench.monitor

    def watch(now):
        monitor(now)
        last = int(unit.fetch_grant.value) and int(unit.fetch_last.value)
        admit = int(unit.list_dispatch_admit.value)
        if last:
            seen["last"].append(now)
        if admit:
            seen["admit"].append((now, int(unit.list_dispatch_carrier.value)))
        if last and admit and int(unit.head_next_new.value):
            seen["met"].append(now)

    bench.monitor = watch
    return seen


def check_list(bench, lst, label):
    """Starts, records and list-done of one admitted list, from the model's plan."""
    if lst.resolved != "admitted":
        bench.error(f"{label} {lst.name()} resolved {lst.resolved}, expected admission")
        return
    for item in lst.items:
        number = item.attempt["number"]
        if item.start is None or before(item.planned.start, item.start):
            bench.error(f"{label} attempt {number}: started at {item.start}, planned "
                        f"{item.planned.start} on core {item.planned.core}")
    records = sorted(r["cycle"] for r in bench.release_log if r["list"] is lst)
    want = [(lst.deadline + RECORD_BEATS * j) & MASK32 for j in range(len(lst.attempts))]
    if records != want:
        bench.error(f"{label} {lst.name()}: records for {records}, expected {want}")
    if len(lst.done) != 1:
        bench.error(f"{label} {lst.name()}: {len(lst.done)} list-done events, expected one")


@cocotb.test()
async def test_admit_on_last_fetch(dut):
    """A list admitted in the cycle of the last fetch of the only list ahead of it"""
    bench = await start(dut, "meet", 401, 200000)
    bench.load_table(0, LONG)
    bench.set_cfg(0, deadline_offset=4200)
    bench.set_cfg(1, deadline_offset=4400)
    await bench.settle_tables()
    bench.pred_latency = lambda pinned: 6
    seen = probe_dispatch(bench)

    # Move the second trigger by the gap seen between the last fetch and the admission
    offset = 100
    for count in range(ROUNDS):
        # Rotate the invalid attempt, because the list queue entry that the second list
        # takes still holds the map of two rounds before
        bench.load_table(1, gapped(count % 3))
        await bench.settle_tables()
        await slot(bench, 0x1600 + count)
        first = await bench.trigger(0)
        await bench.run_until(lambda: first.resolved, 4000, "admission of the long list")
        if first.resolved != "admitted":
            bench.error(f"{first.name()} resolved {first.resolved}, expected admission")
            break
        admitted = (first.event - 1) & MASK32
        mark = len(seen["last"]), len(seen["admit"]), len(seen["met"])
        second = await bench.trigger(1, at=(admitted + offset) & MASK32)
        await bench.run_until(lambda: second.resolved, 4000, "admission of the gapped list")
        await bench.drain(20000)
        check_list(bench, first, f"round {count}")
        check_list(bench, second, f"round {count}")

        lasts = [c for c in seen["last"][mark[0]:] if not before(c, admitted)]
        admits = [c for c, carrier in seen["admit"][mark[1]:] if carrier == 1]
        if seen["met"][mark[2]:]:
            bench.log(f"round {count}: admission on the last fetch at {seen['met'][mark[2]]}, "
                      f"trigger {offset} cycles after the first admission")
            break
        if not lasts or not admits:
            bench.error(f"round {count}: no last fetch or no admission seen")
            break
        shift = (lasts[0] - admits[0]) & MASK32
        shift = shift - (1 << 32) if shift >> 31 else shift
        bench.log(f"round {count}: last fetch at {lasts[0]}, admission at {admits[0]}, "
                  f"moving the trigger by {shift or 1}")
        offset += shift or 1
    else:
        bench.error(f"scenario needs an admission in the cycle of the last fetch, none in "
                    f"{ROUNDS} rounds")
    bench.finish()
