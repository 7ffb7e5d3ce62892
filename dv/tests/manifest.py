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
A test module named here is not run as a plain pytest module.
"""

SIM = "rtl/tk_sim.f"

COCOTB_TESTS = [
    # tk_ram_sp in each implementation: flip-flops and the three macro sizes.
    dict(name="ram_sp_flops", toplevel="tk_ram_sp", filelist=SIM, module="test_tk_ram_sp",
         parameters={"WIDTH": 24, "DEPTH": 40}, seed=1, timeout=300),
    dict(name="ram_sp_256x128", toplevel="tk_ram_sp", filelist=SIM, module="test_tk_ram_sp",
         parameters={"WIDTH": 128, "DEPTH": 224}, seed=2, timeout=300),
    dict(name="ram_sp_256x256", toplevel="tk_ram_sp", filelist=SIM, module="test_tk_ram_sp",
         parameters={"WIDTH": 256, "DEPTH": 192}, seed=3, timeout=300),
    dict(name="ram_sp_256x64", toplevel="tk_ram_sp", filelist=SIM, module="test_tk_ram_sp",
         parameters={"WIDTH": 64, "DEPTH": 192}, seed=4, timeout=300),
    dict(name="ram_1r1w", toplevel="tk_ram_1r1w", filelist=SIM, module="test_tk_ram_1r1w",
         parameters={"WIDTH": 16, "DEPTH": 48}, seed=5, timeout=300),
    dict(name="rst_sync", toplevel="tk_rst_sync", filelist=SIM, module="test_tk_rst_sync",
         seed=6, timeout=300),
    # Decoder core and frozen-set generator against the reference model.
    dict(name="core", toplevel="tk_core", filelist=SIM, module="test_tk_core",
         seed=21, timeout=900),
    dict(name="fset", toplevel="tk_fset", filelist=SIM, module="test_tk_fset",
         seed=22, timeout=600),
    # Whole block against the reference model, one module per entry to run in parallel.
    dict(name="top", toplevel="tk_top", filelist=SIM, module="test_top", seed=31, timeout=600),
    dict(name="top_errors", toplevel="tk_top", filelist=SIM, module="test_top_errors", seed=32,
         timeout=600),
    dict(name="top_reset", toplevel="tk_top", filelist=SIM, module="test_top_reset", seed=33,
         timeout=600),
    # Design review cases at the top level, one module per entry.
    dict(name="top_review", toplevel="tk_top", filelist=SIM, module="test_top_review", seed=41,
         timeout=600),
    dict(name="top_review_swap", toplevel="tk_top", filelist=SIM, module="test_top_review_swap",
         seed=42, timeout=600),
    dict(name="top_review_reject", toplevel="tk_top", filelist=SIM,
         module="test_top_review_reject", seed=51, timeout=600),
    dict(name="top_review_dup", toplevel="tk_top", filelist=SIM, module="test_top_review_dup",
         seed=61, timeout=600),
    dict(name="top_review_carriers", toplevel="tk_top", filelist=SIM,
         module="test_top_review_carriers", seed=63, timeout=600),
    dict(name="top_idle", toplevel="tk_top", filelist=SIM, module="test_top_idle", seed=71,
         timeout=600),
    # Overrun of the bank still in search while its list's late attempts read it.
    dict(name="top_banks", toplevel="tk_top", filelist=SIM, module="test_top_banks", seed=81,
         timeout=600),
    # Blind search with every flop and memory of tk_top drawn at random before reset.
    dict(name="top_random_state", toplevel="tk_top", filelist=SIM, module="test_top_random",
         seed=72, random_state=72, timeout=600),
    # Lost, partial and split CCEs give INCOMPLETE records.
    dict(name="top_lost_cce", toplevel="tk_top", filelist=SIM, module="test_top_lost_cce",
         seed=91, timeout=600),
    # Window moves between carriers while a list reads its bank, and a disabled carrier's quarter.
    dict(name="top_window_move", toplevel="tk_top", filelist=SIM, module="test_top_window_move",
         seed=92, timeout=600),
    # Regions at a slot start keep the slot and table of their first beat.
    dict(name="top_slot_edge", toplevel="tk_top", filelist=SIM, module="test_top_slot_edge",
         seed=93, timeout=600),
    # Held table swap and shadow writes refused while COMMIT is set, up to the copy.
    dict(name="top_held_swap", toplevel="tk_top", filelist=SIM, module="test_top_held_swap",
         seed=95, timeout=600),
    # A list planned to the last cycle of its deadline.
    dict(name="top_margin", toplevel="tk_top", filelist=SIM, module="test_top_margin",
         seed=96, timeout=600),
    # Broadcast, known-candidate and blind modes against the model.
    dict(name="top_modes", toplevel="tk_top", filelist=SIM, module="test_top_modes",
         seed=97, timeout=600),
    # List sizes one after another and mixed across carriers.
    dict(name="top_list_sizes", toplevel="tk_top", filelist=SIM, module="test_top_list_sizes",
         seed=98, timeout=600),
    # Early termination on and off: the same records on the same cycles.
    dict(name="top_early_term", toplevel="tk_top", filelist=SIM, module="test_top_early_term",
         seed=99, timeout=600),
    # Next region into the other bank while the last attempt reads.
    dict(name="top_bank_overlap", toplevel="tk_top", filelist=SIM, module="test_top_bank_overlap",
         seed=100, timeout=600),
    # Four full lists in one slot, admitted and rejected as planned, then held by the sink.
    dict(name="top_full_lists", toplevel="tk_top", filelist=SIM, module="test_top_full_lists",
         seed=101, timeout=900),
    # Two paths that pass every CRC check to the end, at L = 8 and L = 4.
    dict(name="top_winner", toplevel="tk_top", filelist=SIM, module="test_top_winner",
         seed=102, timeout=600),
    # Scheduler with behavioural neighbours against the planning model.
    dict(name="sched", toplevel="tk_sched_tb", filelist=[SIM, "dv/tests/tk_sched_tb.f"],
         module="test_tk_sched", seed=23, timeout=1800),
    # Scheduler window rules under random triggers, on fixed seeds.
    dict(name="sched_random", toplevel="tk_sched_tb", filelist=[SIM, "dv/tests/tk_sched_tb.f"],
         module="test_tk_sched_random", seed=24, timeout=1800),
    # Scheduler window rules around a plan's commit or DEADLINE decision.
    dict(name="sched_window", toplevel="tk_sched_tb", filelist=[SIM, "dv/tests/tk_sched_tb.f"],
         module="test_tk_sched_window", seed=25, timeout=600),
    # Saturated REJECT_COUNT and plan rejections of lists that pinned no set.
    dict(name="sched_limits", toplevel="tk_sched_tb", filelist=[SIM, "dv/tests/tk_sched_tb.f"],
         module="test_tk_sched_limits", seed=25, timeout=1800),
    # Scheduler across the wrap of the cycle counter, deposited a few thousand cycles before it.
    dict(name="sched_wrap", toplevel="tk_sched_tb", filelist=[SIM, "dv/tests/tk_sched_tb.f"],
         module="test_tk_sched_wrap", seed=27, timeout=600),
    # Output unit's release and late records across the wrap of the cycle counter.
    dict(name="out_wrap", toplevel="tk_out", filelist=SIM, module="test_tk_out_wrap",
         seed=26, timeout=300),
    # Decode lengths against the attempt and carrier budgets, and exact timing in every mode.
    dict(name="top_latency", toplevel="tk_top", filelist=SIM, module="test_top_latency", seed=111,
         timeout=1500),
    # Paths pruned midway, wide repetition, the puncturing boundary and CRC-only fast nodes.
    dict(name="top_corner", toplevel="tk_top", filelist=SIM, module="test_top_corner", seed=112,
         timeout=1200),
    # TOO_MANY rejection, two input errors in one cycle, and both cores starting and ending together.
    dict(name="top_cover", toplevel="tk_top", filelist=SIM, module="test_top_cover", seed=121,
         timeout=900),
    # Rejections at the trigger check and at the admission lead, and the window table's order.
    dict(name="top_admission", toplevel="tk_top", filelist=SIM, module="test_top_admission",
         seed=131, timeout=900),
    # Release windows taken at the check, one entry per test of the module (the module picks
    # its test from the entry's name).
    dict(name="top_window_own_stray_in_flight", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=141, timeout=900),
    dict(name="top_window_own_packed_deadlines", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=142, timeout=900),
    dict(name="top_window_own_checks_at_the_lead", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=143, timeout=900),
    dict(name="top_window_own_result_latency", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=144, timeout=900),
    dict(name="top_window_own_rejected_after_check", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=145, timeout=900),
    dict(name="top_window_own_consecutive_checks", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=146, timeout=900),
    dict(name="top_window_own_meeting_cases", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=147, timeout=900),
    dict(name="top_window_own_rejections_in_one_cycle", toplevel="tk_top", filelist=SIM,
         module="test_top_window_own", seed=148, timeout=900),
    # A window given back at the lead and taken by the next check, and a check at a plan's end.
    dict(name="top_window_cover", toplevel="tk_top", filelist=SIM, module="test_top_window_cover",
         seed=151, timeout=900),
    # EMPTY and TOO_MANY from the attempt count of each mode.
    dict(name="top_attempt_count", toplevel="tk_top", filelist=SIM, module="test_top_attempt_count",
         seed=161, timeout=900),
    # A waiting rejection record that counts 256 and exactly 255 further check rejections.
    dict(name="top_reject_count", toplevel="tk_top", filelist=SIM, module="test_top_reject_count",
         seed=181, timeout=900),
    # Lists, a held swap and late records across the wrap of the cycle counter.
    dict(name="top_wrap", toplevel="tk_top", filelist=SIM, module="test_top_wrap", seed=171,
         timeout=900),
]
