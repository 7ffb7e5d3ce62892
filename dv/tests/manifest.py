"""The cocotb tests that dv/run_tests.py runs.

Each entry of COCOTB_TESTS is one simulation: one toplevel, one test module
(all its @cocotb.test functions), in its own folder build/tests/<name>/.
Keys:
  name        unique name of the run (what -k and dv/known_issues.txt match)
  toplevel    the top module
  filelist    file list (or list of file lists) from the repository root
  module      the cocotb test module in dv/tests (without .py)
  parameters  optional {NAME: value} parameters of the toplevel
  defines     optional {NAME: value or None} preprocessor defines
  timeout     optional wall-clock limit in seconds (default 600)
  seed        optional cocotb random seed (default: fixed by the test or random)
  sim_args    optional list of further simulator arguments
  coverage    optional reason why make coverage does not run the entry
  env         optional {NAME: value} environment variables of the run
  compare     optional name of an entry whose results trace must match this one's
A test module named here is not run as a plain pytest module.

unit(), sched() and top() build the entries of the unit testbenches, the
scheduler testbench and tk_top, with the file lists and module from the name.
"""

SIM = "rtl/tk_sim.f"
SCHED_TB = "dv/tests/tk_sched_tb.f"
CORE_REG_TB = "dv/tests/tk_core_reg_tb.f"


def unit(name, toplevel, seed, timeout, module=None, **keys):
    """Entry of a unit testbench, whose module is test_tk_<name> unless given."""
    return dict(name=name, toplevel=toplevel, filelist=SIM, module=module or f"test_tk_{name}",
                seed=seed, timeout=timeout, **keys)


def sched(name, seed, timeout):
    """Entry of the scheduler testbench, module test_tk_<name>."""
    return dict(name=name, toplevel="tk_sched_tb", filelist=[SIM, SCHED_TB],
                module=f"test_tk_{name}", seed=seed, timeout=timeout)


def top(name, seed, timeout=600, module=None, **keys):
    """Entry on tk_top, whose module is test_<name> unless given."""
    return dict(name=name, toplevel="tk_top", filelist=SIM, module=module or f"test_{name}",
                seed=seed, timeout=timeout, **keys)


# Gate runs: TK_GATES=working or open has the testbench write CTRL.GATES_OPEN before traffic and
# trace the results stream, and an entry run with the gates open compares its trace with the
# entry it names.
WORKING = {"TK_GATES": "working"}


def gates_open(entry):
    """The entry run again with every clock gate held open, compared with it."""
    env = dict(entry.get("env") or {}, TK_GATES="open")
    return dict(entry, name=f"{entry['name']}_gates_open", env=env, compare=entry["name"],
                coverage=f"it repeats {entry['name']} with the gates held open")


GATING_TESTS = ["registers", "in_traffic", "idle", "path_gates", "toggled_slots"]
GATING_RESET_TESTS = ["soft_reset", "rst_n"]

# Tests of test_top_window_own, one entry each (the module picks its test from the entry's name)
WINDOW_OWN_TESTS = ["stray_in_flight", "packed_deadlines", "checks_at_the_lead",
                    "result_latency", "rejected_after_check", "consecutive_checks",
                    "meeting_cases", "rejections_in_one_cycle"]

COCOTB_TESTS = [
    # tk_ram_sp in each implementation: flip-flops and the three macro sizes.
    unit("ram_sp_flops", "tk_ram_sp", 1, 300, module="test_tk_ram_sp",
         parameters={"WIDTH": 24, "DEPTH": 40}),
    unit("ram_sp_256x128", "tk_ram_sp", 2, 300, module="test_tk_ram_sp",
         parameters={"WIDTH": 128, "DEPTH": 224}),
    unit("ram_sp_256x256", "tk_ram_sp", 3, 300, module="test_tk_ram_sp",
         parameters={"WIDTH": 256, "DEPTH": 192}),
    unit("ram_sp_256x64", "tk_ram_sp", 4, 300, module="test_tk_ram_sp",
         parameters={"WIDTH": 64, "DEPTH": 192}),
    unit("ram_1r1w", "tk_ram_1r1w", 5, 300, parameters={"WIDTH": 16, "DEPTH": 48}),
    unit("rst_sync", "tk_rst_sync", 6, 300),
    # Decoder core and frozen-set generator against the reference model, the core's entries
    # again with every clock gate held open.
    *[entry for core in (unit("core", "tk_core", 21, 900),
                         unit("core_start", "tk_core", 22, 600),
                         unit("core_small_start", "tk_core", 23, 600),
                         unit("core_gating", "tk_core", 24, 900,
                              coverage="it reads the clock gates inside tk_core, which the "
                                       "coverage build does not make visible"))
      for entry in (core, gates_open(core))],
    # Channel rows among random data on the write bus that both cores share.
    unit("core_writes", "tk_core", 29, 600),
    # Random attempts on one core with random gaps, flushes and pending leads.
    *[entry for stress in (unit("core_gating_random", "tk_core", 25, 600,
                                module="test_tk_core_gating",
                                env={"TK_CORE_STRESS": "100",
                                     "COCOTB_TEST_FILTER": r"\.random_stress$"},
                                coverage="it is written for the clock gates, which the "
                                         "coverage build passes the clock through"),)
      for entry in (stress, gates_open(stress))],
    unit("fset", "tk_fset", 22, 600),
    # Whole block against the reference model, one module per entry to run in parallel.
    top("top", 31),
    top("top_errors", 32),
    top("top_reset", 33, env=WORKING),
    # Design review cases at the top level, one module per entry.
    top("top_review", 41),
    top("top_review_swap", 42),
    top("top_review_reject", 51),
    top("top_review_dup", 61),
    top("top_review_carriers", 63),
    top("top_idle", 71),
    # Overrun of the bank still in search while its list's late attempts read it.
    top("top_banks", 81),
    # Blind search with every flop and memory of tk_top drawn at random before reset.
    top("top_random_state", 72, module="test_top_random", random_state=72),
    # Lost, partial and split CCEs give INCOMPLETE records.
    top("top_lost_cce", 91),
    # Window moves between carriers while a list reads its bank, and a disabled carrier's quarter.
    top("top_window_move", 92),
    # Regions at a slot start keep the slot and table of their first beat.
    top("top_slot_edge", 93),
    # Held table swap and shadow writes refused while COMMIT is set, up to the copy.
    top("top_held_swap", 95),
    # Carrier disabled while its region waits for its last beat: swap taken and bank freed.
    top("top_cut_region", 107),
    # A list planned to the last cycle of its deadline.
    top("top_margin", 96),
    # Broadcast, known-candidate and blind modes against the model.
    top("top_modes", 97, env=WORKING),
    # List sizes one after another and mixed across carriers.
    top("top_list_sizes", 98, env=WORKING),
    # Early termination on and off: the same records on the same cycles.
    top("top_early_term", 99, env=WORKING),
    # Next region into the other bank while the last attempt reads.
    top("top_bank_overlap", 100),
    # Four full lists in one slot, admitted and rejected as planned, then held by the sink.
    top("top_full_lists", 101, 900),
    # Two paths that pass every CRC check to the end, at L = 8 and L = 4.
    top("top_winner", 102),
    # Noisy blocks whose REP right child hands its pointers to a COMBINE, at L = 8 and L = 4.
    top("top_path_copy", 103),
    # The same decodes on one core between registers. Verilator then evaluates the core only at the
    # clock edge, so a block that reads lookups left from its evaluation before is seen.
    dict(name="core_path_copy", toplevel="tk_core_reg_tb", filelist=[SIM, CORE_REG_TB],
         module="test_tk_core_path_copy", seed=26, timeout=600),
    # Scheduler with behavioural neighbours against the planning model.
    sched("sched", 23, 1800),
    # Scheduler window rules under random triggers, on fixed seeds.
    sched("sched_random", 24, 1800),
    # Scheduler window rules around a plan's commit or DEADLINE decision.
    sched("sched_window", 25, 600),
    # Saturated REJECT_COUNT and plan rejections of lists that pinned no set.
    sched("sched_limits", 25, 1800),
    # Scheduler across the wrap of the cycle counter, deposited a few thousand cycles before it.
    sched("sched_wrap", 27, 600),
    sched("sched_dispatch", 28, 600),
    # Output unit's release and late records across the wrap of the cycle counter.
    unit("out_wrap", "tk_out", 26, 300),
    # Decode lengths against the attempt and carrier budgets, and exact timing in every mode.
    top("top_latency", 111, 1500, env=WORKING),
    # Paths pruned midway, wide repetition, the puncturing boundary and CRC-only fast nodes.
    top("top_corner", 112, 1200),
    # TOO_MANY rejection, two input errors in one cycle, and both cores starting and ending together.
    top("top_cover", 121, 900),
    # Rejections at the trigger check and at the admission lead, and the window table's order.
    top("top_admission", 131, 900),
    # Release windows taken at the check.
    *[top(f"top_window_own_{test}", seed, 900, module="test_top_window_own")
      for seed, test in enumerate(WINDOW_OWN_TESTS, 141)],
    # A window given back at the lead and taken by the next check, and a check at a plan's end.
    top("top_window_cover", 151, 900),
    # EMPTY and TOO_MANY from the attempt count of each mode.
    top("top_attempt_count", 161, 900),
    # REJECT_COUNT of 256 and 255 waiting rejections, read cycle by cycle around each kind of
    # rejection, and a list rejection just before a soft reset.
    top("top_reject_count", 181, 900),
    # IRQ_STATUS and irq around an admitted list, a check rejection and a DEADLINE record.
    top("top_irq", 191, 900),
    # Lists, a held swap and late records across the wrap of the cycle counter.
    top("top_wrap", 171, 900),
    top("top_counters", 211, 900),
    top("top_region_edge", 223, 900),
    # Blind search at L = 8 alone, as the first of a gate pair.
    top("top_blind", 31, module="test_top",
        env=dict(WORKING, COCOTB_TEST_FILTER=r"\.blind_search$")),
    # Gate register, gate bit toggled in traffic, idle cores and unused paths, one entry each.
    *[top(f"top_gating_{test}", seed, 900, module="test_top_gating",
          coverage="it reads the clock gates inside the cores, which the coverage build "
                   "keeps private")
      for seed, test in enumerate(GATING_TESTS, 401)],
    # Soft reset and rst_n at points of a decode with the gates working, paired below.
    *[top(f"top_gating_{test}", seed, 1500, module="test_top_gating", env=WORKING,
          coverage="it reads the clock gates inside the cores, which the coverage build "
                   "keeps private")
      for seed, test in enumerate(GATING_RESET_TESTS, 406)],
]

# Repeat every gates-working run with the gates held open
COCOTB_TESTS += [gates_open(entry) for entry in COCOTB_TESTS
                 if (entry.get("env") or {}).get("TK_GATES") == "working"]
