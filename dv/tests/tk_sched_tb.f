dv/tests/tk_sched_tb.sv
