dv/tests/tk_core_reg_tb.sv
