"""tk_out records across the wrap of the cycle counter"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 10
WRAP = 1 << 32
OUT_PREP = 8
RECORD_BEATS = 5
STATUS_REJECTED = 5
REASON_IN_FLIGHT = 4
IDLE_INPUTS = (
    "flush", "regs_all_hold", "core_out_done_valid", "core_out_result", "sched_out_ctx_valid",
    "sched_out_ctx_carrier", "sched_out_ctx", "sched_out_reject_valid", "sched_out_reject_carrier",
    "sched_out_reject_reason", "sched_out_reject_timestamp", "sched_out_reject_list_log",
    "sched_out_list_reject_valid", "sched_out_list_reject_carrier", "sched_out_list_reject_reason",
    "sched_out_list_reject_timestamp", "sched_out_list_reject_list_log", "sched_out_release_valid",
    "sched_out_release_carrier", "sched_out_release_attempt", "sched_out_release_fields",
    "sched_out_release_last", "sched_out_release_reject", "sched_out_release_list_reject",
    "sched_out_release_cycle", "sched_all_now")


class Bench:
    """Counter, scheduler stand-in and results sink, all stepped on the falling edge"""

    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        self.load = None
        self.copies = False
        self.ready_low = set()
        self.actions = {}
        self.starts = []
        self.lates = []
        self.beat = 0
        self.shown = False

    def at(self, counter, action):
        self.actions.setdefault(counter % WRAP, []).append(action)

    def record(self, carrier, cycle):
        """Open a rejection entry and release its record on cycle, as the scheduler would"""
        dut = self.dut

        def open_entry():
            dut.sched_out_reject_valid.value = 1
            dut.sched_out_reject_carrier.value = carrier
            dut.sched_out_reject_reason.value = REASON_IN_FLIGHT
            dut.sched_out_reject_timestamp.value = 0x100 + carrier
            dut.sched_out_reject_list_log.value = 1

        def release():
            assert int(dut.out_sched_release_ready.value), f"no room for the record of {cycle:#x}"
            dut.sched_out_release_valid.value = 1
            dut.sched_out_release_carrier.value = carrier
            dut.sched_out_release_attempt.value = 0
            dut.sched_out_release_fields.value = 0
            dut.sched_out_release_last.value = 1
            dut.sched_out_release_reject.value = 1
            dut.sched_out_release_list_reject.value = 0
            dut.sched_out_release_cycle.value = cycle % WRAP

        self.at(cycle - OUT_PREP - 4, open_entry)
        self.at(cycle - OUT_PREP, release)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)

            # Step or load the counter
            if self.load is None:
                self.now = (self.now + 1) % WRAP
            else:
                self.now, self.load = self.load, None
                dut._log.info(f"counter loaded with {self.now:#010x}")
                if self.copies:
                    dut.u_stream.now_q.value = (self.now - 1) % WRAP
                    dut.u_stream.now_ahead_q.value = (self.now + 2) % WRAP
                    dut.u_stream.now_lead_q.value = (self.now + 3) % WRAP
            dut.sched_all_now.value = self.now

            # Drive this cycle's requests and sink
            dut.sched_out_reject_valid.value = 0
            dut.sched_out_release_valid.value = 0
            ready = self.now not in self.ready_low
            dut.res_tready.value = int(ready)
            for action in self.actions.pop(self.now, []):
                action()

            # Watch the stream
            await ReadOnly()
            valid = int(dut.res_tvalid.value)
            if valid and self.beat == 0 and not self.shown:
                word = int(dut.res_tdata.value)
                self.shown = True
                self.starts.append((self.now, (word >> 8) & 3, word & 0xF))
                dut._log.info(f"record of carrier {(word >> 8) & 3} shown at {self.now:#010x}")
            if valid and ready:
                self.beat = (self.beat + 1) % RECORD_BEATS
                self.shown = self.shown and self.beat != 0
            if int(dut.out_regs_late.value):
                self.lates.append(self.now)
                dut._log.info(f"late record accepted at {self.now:#010x}")


async def start(dut):
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.res_tready.value = 1
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = Bench(dut)
    cocotb.start_soon(bench.run())
    return bench


async def cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


async def back_to_back(dut, copies):
    bench = await start(dut)
    bench.copies = copies
    await cycles(dut, 20)
    bench.load = WRAP - 200
    releases = [WRAP - 20 + 5 * k for k in range(8)]
    for k, cycle in enumerate(releases):
        bench.record(k % 4, cycle)
    await cycles(dut, 260)

    # Check every record on its own release cycle
    want = [(cycle % WRAP, k % 4) for k, cycle in enumerate(releases)]
    seen = [(counter, carrier) for counter, carrier, _ in bench.starts]
    assert seen == want, f"records shown at {seen}, want {want}"
    assert all(status == STATUS_REJECTED for _, _, status in bench.starts), bench.starts
    assert not bench.lates, f"late records at {bench.lates}"


@cocotb.test()
async def records_across_wrap(dut):
    """Back-to-back records whose release cycles cross 2^32 leave on their cycles"""
    await back_to_back(dut, copies=False)


@cocotb.test()
async def records_with_copies_loaded(dut):
    """The same with the stream's copies of the counter loaded along with it"""
    await back_to_back(dut, copies=True)


@cocotb.test()
async def stall_across_wrap(dut):
    """A sink stall over the wrap makes exactly the waiting records late"""
    bench = await start(dut)
    await cycles(dut, 20)
    bench.load = WRAP - 300
    await cycles(dut, 5)
    bench.load = WRAP - 100
    releases = [WRAP - 3, WRAP + 2, WRAP + 30]
    for k, cycle in enumerate(releases):
        bench.record(k, cycle)
    bench.ready_low = {(WRAP - 3 + d) % WRAP for d in range(-2, 4)}
    await cycles(dut, 160)

    # The stall holds the first record to 1 and the second to 6, and the third is on time
    shown = [(counter, carrier) for counter, carrier, _ in bench.starts]
    assert shown == [(WRAP - 3, 0), (6, 1), (30, 2)], f"records shown at {shown}"
    assert bench.lates == [1, 6], f"late records at {bench.lates}, want 0x1 and 0x6"
