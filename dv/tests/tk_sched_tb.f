dv/tests/tk_sched_tb.sv
rtl/check/tk_sched_induct_check.sv
