dv/tests/tk_sched_tb.sv
formal/tk_sched_induct_check.sv
