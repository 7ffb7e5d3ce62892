[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_clock_gate_view.sv tk_psum.sv tk_psum_mutant.sv tk_psum_miter.sv --top tk_psum_miter
prep -top tk_psum_miter

[files]
rtl/pkg/tk_pkg.sv
rtl/core/tk_psum.sv
formal/tk_clock_gate_view.sv
build/formal/mutants/M07/tk_psum_mutant.sv
formal/mutants/tk_psum_miter.sv
